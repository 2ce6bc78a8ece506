#include "cmb_test_common.h"
#include "../campaign/cmb_transparent.h"

using namespace cmb;
using namespace cmb::test;

namespace {

constexpr uint32_t kTransMarch = trans_march_mode();
constexpr uint32_t kTransUcode = kSrcUcode | kModeTransparent;
constexpr uint32_t kRunMask = kStBusy | kStDone | kStFail | kStError | kStAborted | 0xF00u;

// Two small instances of the default build, one per group with a budget of 4
constexpr int kFirst = 3;
constexpr int kSecond = 6;
constexpr uint32_t kPair = (1u << kFirst) | (1u << kSecond);
constexpr uint32_t kSplitBudget = 4;

uint32_t turnaround(const Harness& h) {
  uint32_t read_lat = 1;
  for (int i = 0; i < h.num_inst(); ++i) read_lat = std::max(read_lat, h.shape(i).read_lat);
  return read_lat + 1;
}

// Cycles from a slot leaving the sequencer to its access on the instance's port
uint64_t slot_lag(const Harness& h, int inst) { return h.fabric_lat() + 6 - h.shape(inst).read_lat; }

// ACCESS TRACE
struct Access {
  uint64_t cycle;
  bool write;
};

struct Trace {
  std::vector<std::vector<Access>> accesses;
  std::vector<uint64_t> busy_rises;
  std::vector<uint64_t> done_rises;
  bool busy = false;
  bool done = false;

  void clear(int insts) {
    accesses.assign(insts, {});
    busy_rises.clear();
    done_rises.clear();
  }

  uint32_t count(int inst, bool writes) const {
    return static_cast<uint32_t>(std::count_if(accesses[inst].begin(), accesses[inst].end(),
                                               [&](const Access& a) { return a.write == writes; }));
  }
};

std::shared_ptr<Trace> trace_accesses(Harness& h) {
  auto trace = std::make_shared<Trace>();
  trace->clear(h.num_inst());
  h.add_monitor([trace](Harness& edge) {
    Vcmb_tb_top& dut = edge.dut();
    const bool busy = dut.o_busy;
    const bool done = dut.o_done;
    if (busy && !trace->busy) trace->busy_rises.push_back(edge.cycle());
    if (done && !trace->done) trace->done_rises.push_back(edge.cycle());
    trace->busy = busy;
    trace->done = done;
    for (int i = 0; i < edge.num_inst(); ++i) {
      if (pin(dut.o_mem_ce, i, 1)) trace->accesses[i].push_back({edge.cycle(), pin(dut.o_mem_we, i, 1) != 0});
    }
  });
  return trace;
}

// RUN SET-UP
struct Setup {
  std::string name;
  uint32_t sel = 0;
  uint32_t budget = 0xFFFF;
  std::vector<uint32_t> groups;
  std::vector<uint32_t> length;  // largest depth of each group
  std::vector<int> deepest;      // its instance
};

Setup make_setup(Harness& h, const std::string& name, uint32_t sel, uint32_t budget) {
  Setup s;
  s.name = name;
  s.sel = sel;
  s.budget = budget;
  std::vector<InstShape> shapes;
  for (int i = 0; i < h.num_inst(); ++i) shapes.push_back(h.shape(i));
  uint32_t overweight = 0;
  s.groups = RefModel::form_groups(shapes, sel, budget, &overweight);
  for (const uint32_t group : s.groups) {
    uint32_t depth = 0;
    int deepest = 0;
    for (int i = 0; i < h.num_inst(); ++i) {
      if (((group >> i) & 1u) && h.shape(i).depth > depth) {
        depth = h.shape(i).depth;
        deepest = i;
      }
    }
    s.length.push_back(depth);
    s.deepest.push_back(deepest);
  }
  return s;
}

std::vector<int> members(const Setup& s) {
  std::vector<int> insts;
  for (int i = 0; i < 32; ++i) {
    if ((s.sel >> i) & 1u) insts.push_back(i);
  }
  return insts;
}

// BENCH
// APB transfers are posted so that a write is accepted in a chosen cycle. The TAP
// ABORT waits in Pause-DR and is released so that it lands near a chosen cycle.
// The TAP's acceptance follows the release by a delay that depends on the TCK
// phase, so it is known to a window only.
class Bench {
 public:
  explicit Bench(uint64_t seed) : h_(make_harness(seed, case_bound(0))), trace_(trace_accesses(*h_)), seed_(seed) {
    R = reg_lat(*h_);
    h_->apb().wait_idle();
    const uint64_t posted = h_->cycle();
    const size_t index = h_->apb().post(apb_transfer(false, kId));
    h_->apb().wait_idle();
    lead_ = h_->apb().results()[index].end_cycle - posted;
    G = turnaround(*h_);
  }

  Harness& h() { return *h_; }
  Trace& trace() { return *trace_; }
  uint64_t R = 0;
  uint32_t G = 0;
  uint64_t tap_min = 0;
  uint64_t tap_max = 0;

  uint64_t random() { return splitmix(seed_); }

  void configure(const Setup& s, uint32_t mode) {
    write_ok(*h_, Master::kApb, kInstSel, s.sel);
    write_ok(*h_, Master::kApb, kToggleBudget, s.budget);
    write_ok(*h_, Master::kApb, kMode, mode);
    h_->clock(40);
  }

  // START over APB, the cycle of acceptance from its PREADY
  uint64_t start(const std::string& label) {
    h_->apb().wait_idle();
    trace_->clear(h_->num_inst());
    const size_t index = h_->apb().post(apb_transfer(true, kCtrl, kStart));
    h_->apb().wait_idle();
    const ApbBfm::Transfer t = h_->apb().results()[index];
    check(t.done && !t.slverr && !t.timeout, "%s: START refused", label.c_str());
    const uint64_t accepted = t.end_cycle - R + kAcceptLat;
    check(trace_->busy_rises.size() == 1, "%s: o_busy did not rise", label.c_str());
    if (trace_->busy_rises.size() != 1) return accepted;
    pin_lag_ = static_cast<int64_t>(trace_->busy_rises[0]) - static_cast<int64_t>(accepted);
    return trace_->busy_rises[0];
  }

  // APB write accepted in the given cycle, or as soon after it as the bus allows.
  // Returns the cycle of acceptance, counted like o_busy after START.
  uint64_t apb_write_at(uint64_t cycle, uint32_t addr, uint32_t data, const std::string& label) {
    h_->apb().wait_idle();
    const uint64_t end = static_cast<uint64_t>(static_cast<int64_t>(cycle + R - kAcceptLat) - pin_lag_);
    if (h_->cycle() + lead_ < end) h_->clock(end - lead_ - h_->cycle());
    const size_t index = h_->apb().post(apb_transfer(true, addr, data));
    h_->apb().wait_idle();
    const ApbBfm::Transfer t = h_->apb().results()[index];
    check(t.done && !t.slverr && !t.timeout, "%s: APB write to 0x%03x refused", label.c_str(), addr);
    return static_cast<uint64_t>(static_cast<int64_t>(t.end_cycle - R + kAcceptLat) + pin_lag_);
  }

  void tap_park(uint32_t addr, uint32_t data) { h_->tap().launch_parked(true, addr, data); }

  // Releases the parked command so that it is accepted near the given cycle, and
  // returns the window of its acceptance
  std::pair<uint64_t, uint64_t> tap_fire(uint64_t cycle) {
    const uint64_t middle = (tap_min + tap_max) / 2;
    if (cycle > h_->cycle() + middle) h_->clock(cycle - middle - h_->cycle());
    const uint64_t release = h_->cycle();
    h_->tap().unpark();
    return {release + tap_min, release + tap_max};
  }

  // Delay from the release of a parked TAP START to o_busy, over several TCK phases
  void calibrate_tap(const Setup& s) {
    configure(s, kTransMarch);
    tap_min = UINT64_MAX;
    tap_max = 0;
    for (int k = 0; k < 9; ++k) {
      tap_park(kCtrl, kStart);
      h_->clock(1 + k);
      trace_->clear(h_->num_inst());
      const uint64_t release = h_->cycle();
      h_->tap().unpark();
      const RegResult response = TapBfm::decode(poll_response(*h_));
      check(response.ok() && trace_->busy_rises.size() == 1, "TAP calibration START: %s",
            response_text(response).c_str());
      if (trace_->busy_rises.size() != 1) return;
      tap_min = std::min(tap_min, trace_->busy_rises[0] - release);
      tap_max = std::max(tap_max, trace_->busy_rises[0] - release);
      write_ok(*h_, Master::kApb, kCtrl, kAbort);
      check(wait_run_end(*h_, 100000), "TAP calibration: run did not end after ABORT");
    }
    note("TAP START accepted %llu to %llu cycles after the release", static_cast<unsigned long long>(tap_min),
         static_cast<unsigned long long>(tap_max));
  }

  // A core reset with nothing else going on, then the power-on load if one runs
  void core_reset(int cycles = 4) {
    h_->apb().flush();
    h_->set_rst_n(false);
    h_->clock(cycles);
    h_->set_rst_n(true);
    h_->clock(4);
    h_->tap().forget_ir();
    h_->wait_repair_load();
  }

  void por_reset(int cycles = 4) {
    h_->apb().flush();
    h_->set_por_n(false);
    h_->clock(cycles);
    h_->set_por_n(true);
    h_->clock(4);
    h_->tap().forget_ir();
    h_->wait_repair_load();
  }

  // New random contents in every instance, with a copy kept
  std::vector<MemModel> refill() {
    for (int i = 0; i < h_->num_inst(); ++i) h_->mem(i).fill_random(random() | 1u);
    return snapshot(*h_);
  }

 private:
  std::unique_ptr<Harness> h_;
  std::shared_ptr<Trace> trace_;
  uint64_t seed_;
  uint64_t lead_ = 0;
  int64_t pin_lag_ = 0;  // o_busy rise after the cycle of acceptance from PREADY
};

// Memory of the given instances against the copy taken at the start
void check_restored(Harness& h, const std::vector<MemModel>& start, const std::vector<int>& insts,
                    const std::string& label) {
  for (const int i : insts) {
    std::string difference;
    const bool same = same_contents(start[i], h.mem(i), &difference);
    check(same, "%s: instance %d not restored, %s", label.c_str(), i, difference.c_str());
  }
}

// ELEMENT MAP
// Slot cycles of the ten elements of each group, from START accepted, taken from
// the accesses of the group's deepest instance in a clean run. Elements 0 to 4
// are the prediction pass with one read per address, 5 to 9 the test pass with
// (r, w), (r, w), (r, w), (r, w) and (r).
struct GroupMap {
  std::array<uint64_t, 10> first{};
  std::array<uint64_t, 10> last{};
};

struct Reference {
  uint64_t run_cycles = 0;
  std::vector<GroupMap> groups;
  std::vector<std::vector<uint64_t>> slots;  // per instance, slot cycle of every access from START accepted
};

Reference reference_run(Bench& bench, const Setup& s) {
  Harness& h = bench.h();
  const std::string label = s.name + " clean run";
  const std::vector<MemModel> start = bench.refill();
  bench.configure(s, kTransMarch);
  const uint64_t accepted = bench.start(label);
  check(wait_run_end(h, 400000), "%s: no done", label.c_str());
  h.clock(20);
  Reference ref;
  const Trace& t = bench.trace();
  ref.run_cycles = t.done_rises.empty() ? 0 : t.done_rises[0] - accepted;

  const uint32_t status = read_ok(h, Master::kApb, kStatus);
  check((status & kRunMask) == kStDone, "%s: STATUS 0x%08x", label.c_str(), status);
  check(read_ok(h, Master::kApb, kInstFail) == 0, "%s: INST_FAIL set", label.c_str());
  const uint32_t steps = read_ok(h, Master::kApb, kSteps);
  check(steps == 12 * s.groups.size(), "%s: STEPS %u, expected %zu", label.c_str(), steps, 12 * s.groups.size());
  uint64_t budget = 0;
  for (const uint32_t length : s.length) budget += (14ull + 4 * bench.G) * length + 128;
  const uint32_t run_cycles = read_ok(h, Master::kApb, kRunCycles);
  check(run_cycles <= budget, "%s: RUN_CYCLES %u past the cycle budget %llu", label.c_str(), run_cycles,
        static_cast<unsigned long long>(budget));
  check_restored(h, start, members(s), label);

  ref.slots.assign(h.num_inst(), {});
  for (const int i : members(s)) {
    const uint32_t depth = h.shape(i).depth;
    check(t.count(i, false) == 10 * depth && t.count(i, true) == 4 * depth,
          "%s: instance %d made %u reads and %u writes, expected %u and %u", label.c_str(), i, t.count(i, false),
          t.count(i, true), 10 * depth, 4 * depth);
    for (const Access& a : t.accesses[i]) ref.slots[i].push_back(a.cycle - slot_lag(h, i) - accepted);
  }
  for (size_t g = 0; g < s.groups.size(); ++g) {
    const int deep = s.deepest[g];
    const uint64_t depth = s.length[g];
    const std::vector<uint64_t>& slots = ref.slots[deep];
    GroupMap map;
    if (slots.size() != 14 * depth) return ref;
    const std::array<uint64_t, 11> begin = {0,           depth,       2 * depth,   3 * depth,   4 * depth,  5 * depth,
                                            7 * depth,   9 * depth,   11 * depth,  13 * depth,  14 * depth};
    for (int k = 0; k < 10; ++k) {
      map.first[k] = slots[begin[k]];
      map.last[k] = slots[begin[k + 1] - 1];
    }
    ref.groups.push_back(map);
  }
  return ref;
}

// EXPECTED COUNTS
// Reads and writes of each member when the first slot not issued would leave the
// sequencer in a given cycle. Before the test pass of a group issue stops at
// once, so the slots issued before that cycle complete. In the test pass the ABORT waits for the end of the second or
// fourth element, where s is back to 0, or for the end of the final read.
using Counts = std::vector<std::pair<uint32_t, uint32_t>>;

Counts counts_at(const Harness& h, const Setup& s, const Reference& ref, uint64_t cycle) {
  Counts counts(h.num_inst(), {0, 0});
  for (size_t g = 0; g < s.groups.size(); ++g) {
    const GroupMap& map = ref.groups[g];
    for (int i = 0; i < h.num_inst(); ++i) {
      if (!((s.groups[g] >> i) & 1u)) continue;
      const uint32_t depth = h.shape(i).depth;
      if (cycle < map.first[0]) {
        counts[i] = {0, 0};
      } else if (cycle < map.first[5]) {
        const std::vector<uint64_t>& slots = ref.slots[i];
        const uint32_t issued =
            static_cast<uint32_t>(std::count_if(slots.begin(), slots.end(), [&](uint64_t slot) { return slot < cycle; }));
        counts[i] = {std::min(issued, 5 * depth), 0};
      } else if (cycle < map.first[7]) {
        counts[i] = {7 * depth, 2 * depth};
      } else if (cycle < map.first[9]) {
        counts[i] = {9 * depth, 4 * depth};
      } else {
        counts[i] = {10 * depth, 4 * depth};
      }
    }
  }
  return counts;
}

// Group running at a cycle, the last one past its end
size_t group_at(const Setup& s, const Reference& ref, uint64_t cycle) {
  for (size_t g = 1; g < s.groups.size(); ++g) {
    if (cycle < ref.groups[g].first[0]) return g - 1;
  }
  return s.groups.size() - 1;
}

const char* place_of(const Reference& ref, size_t group, uint64_t cycle) {
  const GroupMap& map = ref.groups[group];
  if (cycle < map.first[0]) return "before the group";
  if (cycle <= map.last[4]) return "prediction pass";
  if (cycle < map.first[5]) return "between the passes";
  if (cycle <= map.last[9]) return "test pass";
  return "after the test pass";
}

// ABORT SWEEP
// Each case starts a clean transparent March C- from new random contents and
// aborts it from one host at one cycle.
struct AbortCase {
  uint64_t target;  // from START accepted
  std::string what;
};

void abort_case(Bench& bench, const Setup& s, const Reference& ref, Master via, const AbortCase& c) {
  Harness& h = bench.h();
  arm(h, case_bound(4 * ref.run_cycles + 20000));
  const std::vector<MemModel> start = bench.refill();
  std::vector<MemModel> predicted = start;
  std::string label = s.name + " " + master_name(via) + " ABORT at START + " + std::to_string(c.target) + " (" +
                      c.what + ")";
  bench.configure(s, kTransMarch);
  if (via == Master::kTap) bench.tap_park(kCtrl, kAbort);
  const uint64_t accepted = bench.start(label);
  uint64_t earliest = 0;
  uint64_t latest = 0;
  if (via == Master::kApb) {
    earliest = latest = bench.apb_write_at(accepted + c.target, kCtrl, kAbort, label) - accepted;
  } else {
    const auto window = bench.tap_fire(accepted + c.target);
    earliest = window.first - accepted;
    latest = window.second - accepted;
    const RegResult response = TapBfm::decode(poll_response(h));
    check(response.ok(), "%s: TAP ABORT %s", label.c_str(), response_text(response).c_str());
  }
  label += ", accepted at " + std::to_string(earliest) + (latest != earliest ? "-" + std::to_string(latest) : "");
  if (latest >= ref.run_cycles) {
    note("%s: accepted after the clean run's done, skipped", label.c_str());
    wait_run_end(h, 400000);
    return;
  }
  const size_t group = group_at(s, ref, earliest);
  label += std::string(", ") + place_of(ref, group, earliest);

  const uint64_t bound = 2ull * (2 + bench.G) * s.length[group] + 64;
  check(wait_run_end(h, bound + 4000), "%s: no done", label.c_str());
  h.clock(20);
  const Trace& t = bench.trace();
  const uint64_t done = t.done_rises.empty() ? UINT64_MAX : t.done_rises[0] - accepted;
  check(done != UINT64_MAX && done <= earliest + bound, "%s: done at START + %lld, bound %llu after the ABORT",
        label.c_str(), done == UINT64_MAX ? -1ll : static_cast<long long>(done), static_cast<unsigned long long>(bound));

  // Results
  const uint32_t status = read_ok(h, Master::kApb, kStatus);
  check((status & kRunMask) == (kStDone | kStAborted), "%s: STATUS 0x%08x, expected done and aborted", label.c_str(),
        status);
  const uint32_t inst_fail = read_ok(h, Master::kApb, kInstFail);
  check(inst_fail == 0, "%s: INST_FAIL 0x%x", label.c_str(), inst_fail);
  for (const int i : members(s)) {
    const uint32_t count = read_ok(h, Master::kApb, kFailCount + i);
    check(count == 0, "%s: FAIL_COUNT[%d] %u", label.c_str(), i, count);
  }
  check_restored(h, start, members(s), label);

  // Accesses against the ABORT's cycle. The slot leaving the sequencer in the
  // accepted cycle is still issued.
  bool matched = false;
  const uint64_t from = via == Master::kApb ? earliest + 1 : earliest;
  const Counts low = counts_at(h, s, ref, from);
  const Counts high = counts_at(h, s, ref, latest + 1);
  for (uint64_t cycle = from; cycle <= latest + 1 && !matched; ++cycle) {
    const Counts want = counts_at(h, s, ref, cycle);
    matched = true;
    for (const int i : members(s)) matched = matched && t.count(i, false) == want[i].first && t.count(i, true) == want[i].second;
  }
  for (const int i : members(s)) {
    check(matched, "%s: instance %d made %u reads and %u writes, expected %u/%u to %u/%u", label.c_str(), i,
          t.count(i, false), t.count(i, true), low[i].first, low[i].second, high[i].first, high[i].second);
  }

  // Signatures: earlier groups complete, the aborted group's prediction complete
  // once its test pass has begun, later groups at the seed of the clear slot
  for (size_t g = 0; g < s.groups.size(); ++g) {
    const bool complete = g < group;
    const bool predicted_only = g == group && earliest > ref.groups[g].first[5] + 1;
    const bool seed = g > group;
    if (!complete && !predicted_only && !seed) continue;
    for (int i = 0; i < h.num_inst(); ++i) {
      if (!((s.groups[g] >> i) & 1u)) continue;
      TransSignatures want = transparent_march(predicted[i]);
      if (seed) want.pred.assign(want.pred.size(), kTransSeed);
      if (seed) want.test.assign(want.test.size(), kTransSeed);
      for (uint32_t lane = 0; lane < want.pred.size(); ++lane) {
        const uint32_t pred = read_ok(h, Master::kApb, sig_pred_addr(i, lane));
        check(pred == want.pred[lane], "%s: SIG_PRED[%d][%u] 0x%08x, expected 0x%08x", label.c_str(), i, lane, pred,
              want.pred[lane]);
        if (predicted_only) continue;
        const uint32_t test = read_ok(h, Master::kApb, sig_test_addr(i, lane));
        check(test == want.test[lane], "%s: SIG_TEST[%d][%u] 0x%08x, expected 0x%08x", label.c_str(), i, lane, test,
              want.test[lane]);
      }
    }
  }
}

void abort_sweep(const Setup& wanted, Master via, uint64_t seed) {
  Bench bench(seed);
  Harness& h = bench.h();
  const Setup s = make_setup(h, wanted.name, wanted.sel, wanted.budget);
  if (via == Master::kTap) bench.calibrate_tap(s);
  const Reference ref = reference_run(bench, s);
  check(ref.groups.size() == s.groups.size(), "%s: clean run gave no element map", s.name.c_str());
  if (ref.groups.size() != s.groups.size()) return;

  std::vector<AbortCase> cases;
  const std::vector<int> offsets = via == Master::kApb ? std::vector<int>{-1, 0, 1} : std::vector<int>{0};
  for (size_t g = 0; g < s.groups.size(); ++g) {
    const GroupMap& map = ref.groups[g];
    for (int k = 0; k < 10; ++k) {
      for (const int offset : offsets) {
        cases.push_back({map.first[k] + offset, "group " + std::to_string(g) + " element " + std::to_string(k) +
                                                    (offset ? (offset < 0 ? " minus 1" : " plus 1") : "")});
      }
    }
    cases.push_back({(map.last[4] + map.first[5]) / 2, "between the passes of group " + std::to_string(g)});
    cases.push_back({map.last[9] + 1, "after the last element of group " + std::to_string(g)});
    if (g + 1 < s.groups.size()) {
      cases.push_back({(map.last[9] + ref.groups[g + 1].first[0]) / 2, "between groups " + std::to_string(g) + " and " +
                                                                           std::to_string(g + 1)});
    }
  }
  const uint64_t end = ref.groups.back().last[9];
  for (int k = 0; k < 6; ++k) cases.push_back({5 + bench.random() % end, "random"});
  for (const AbortCase& c : cases) abort_case(bench, s, ref, via, c);

  // A clean run after the sweep
  const Reference again = reference_run(bench, s);
  check(again.run_cycles == ref.run_cycles, "%s: clean run after the sweep took %llu cycles, first %llu",
        s.name.c_str(), static_cast<unsigned long long>(again.run_cycles),
        static_cast<unsigned long long>(ref.run_cycles));
  case_cycles = h.cycle();
}

// ABORT AROUND THE END OF A TEST PASS
// A stuck-at cell in instance 3 makes its signatures differ. An ABORT accepted
// before the last slot of the last element, or after it but before the pass's
// END, closes the pass without a compare. Once END has executed the check slot
// still goes out, so INST_FAIL[3] is set and the run ends aborted. From done on
// the ABORT has no effect. Swept cycle by cycle, the outcomes must follow that
// order. The cycle of the last slot itself may fall either way, because the
// slot leaving in the accepted cycle is issued.
void abort_end_sweep(uint64_t seed) {
  Bench bench(seed);
  Harness& h = bench.h();
  const Setup s = make_setup(h, "one group {3, 6}", kPair, 0xFFFF);
  const Reference ref = reference_run(bench, s);
  if (ref.groups.size() != 1) return;
  h.mem(kFirst).add_fault(saf(100, 2, true));
  h.mem(kFirst).add_fault(saf(101, 2, false));

  enum Outcome { kClosed, kCompared, kNoEffect, kOther };
  const char* const names[] = {"aborted without compare", "aborted with compare", "no effect", "other"};
  int order = kClosed;
  bool compared_seen = false;
  std::string trail;
  const uint64_t last = ref.groups[0].last[9];
  for (uint64_t target = last - 1; target <= ref.run_cycles + 2; ++target) {
    arm(h, case_bound(4 * ref.run_cycles + 20000));
    const std::vector<MemModel> start = bench.refill();
    bench.configure(s, kTransMarch);
    const std::string label = "ABORT at START + " + std::to_string(target);
    const uint64_t accepted = bench.start(label);
    const uint64_t at = bench.apb_write_at(accepted + target, kCtrl, kAbort, label) - accepted;
    check(wait_run_end(h, 4000), "%s: no done", label.c_str());
    h.clock(20);
    const uint32_t status = read_ok(h, Master::kApb, kStatus);
    const uint32_t inst_fail = read_ok(h, Master::kApb, kInstFail);
    check_restored(h, start, {kSecond}, label);

    Outcome outcome = kOther;
    if ((status & kRunMask) == (kStDone | kStAborted) && inst_fail == 0) outcome = kClosed;
    if ((status & kRunMask) == (kStDone | kStFail | kStAborted) && inst_fail == 1u << kFirst) outcome = kCompared;
    if ((status & kRunMask) == (kStDone | kStFail) && inst_fail == 1u << kFirst) outcome = kNoEffect;
    trail += " " + std::to_string(at) + ":" + std::to_string(static_cast<int>(outcome));
    check(outcome != kOther, "%s, accepted at %llu: STATUS 0x%08x INST_FAIL 0x%x", label.c_str(),
          static_cast<unsigned long long>(at), status, inst_fail);
    check(at >= last || outcome == kClosed, "%s, accepted at %llu before the last slot at %llu: %s", label.c_str(),
          static_cast<unsigned long long>(at), static_cast<unsigned long long>(last), names[outcome]);
    check(at < ref.run_cycles + 2 || outcome == kNoEffect, "%s, accepted at %llu after done at %llu: %s",
          label.c_str(), static_cast<unsigned long long>(at), static_cast<unsigned long long>(ref.run_cycles),
          names[outcome]);
    check(outcome == kOther || outcome >= order, "%s, accepted at %llu: %s after %s", label.c_str(),
          static_cast<unsigned long long>(at), names[outcome], names[order]);
    if (outcome != kOther) order = std::max<int>(order, outcome);
    compared_seen = compared_seen || outcome == kCompared;
  }
  check(compared_seen, "no ABORT between END and done ended with a compare, outcomes by cycle:%s", trail.c_str());
  note("outcomes by accepted cycle (0 closed, 1 compared, 2 no effect):%s", trail.c_str());
  case_cycles = h.cycle();
}

Setup one_group() {
  Setup s;
  s.name = "one group {3, 6}";
  s.sel = kPair;
  return s;
}

Setup two_groups() {
  Setup s;
  s.name = "groups {3}, {6}";
  s.sel = kPair;
  s.budget = kSplitBudget;
  return s;
}

// TR-3: ABORT HELD OVER A PAUSE
// REP { up(r c, w ~c); PAUSE; up(r ~c, w c) } with the ABORT in the test pass's
// first pause. The pause ends at once, the second element runs, the run ends
// aborted without the loop's second pass, and the memory is back.
constexpr uint32_t kLongPause = 2000000;

std::vector<uint64_t> pause_loop() {
  return {rep_begin(1),
          element(false, false, kLinear, 0, {kR0, kW1}),
          pause(kLongPause),
          element(false, false, kLinear, 0, {kR1, kW0}),
          rep_end(),
          end()};
}

void tr3(Master via, bool second_abort, uint64_t seed) {
  Bench bench(seed);
  Harness& h = bench.h();
  const Setup s = make_setup(h, "TR-3", kPair, 0xFFFF);
  if (via == Master::kTap) bench.calibrate_tap(s);
  check(!h.load_ucode(pause_loop()), "microcode load refused");
  const std::vector<MemModel> start = bench.refill();
  bench.configure(s, kTransUcode);
  const std::string label = std::string("TR-3 ") + master_name(via) + (second_abort ? " with a second ABORT" : "");
  if (via == Master::kTap) bench.tap_park(kCtrl, kAbort);
  const uint64_t accepted = bench.start(label);

  // The pause: the prediction pass of both loop passes and the first test element are done
  const Trace& t = bench.trace();
  const uint32_t depth = s.length[0];
  const int deep = s.deepest[0];
  const bool in_pause = h.run_until([&] { return t.accesses[deep].size() >= 6 * depth; }, 200000);
  check(in_pause, "%s: first test element not seen", label.c_str());
  if (!in_pause) return;
  h.clock(200);
  check(t.accesses[deep].size() == 6 * depth, "%s: %zu accesses before the ABORT, expected %u in the pause",
        label.c_str(), t.accesses[deep].size(), 6 * depth);

  uint64_t abort_at = 0;
  if (via == Master::kApb) {
    abort_at = bench.apb_write_at(h.cycle() + 20, kCtrl, kAbort, label);
  } else {
    abort_at = bench.tap_fire(h.cycle() + 200).first;
    const RegResult response = TapBfm::decode(poll_response(h));
    check(response.ok(), "%s: TAP ABORT %s", label.c_str(), response_text(response).c_str());
  }
  if (second_abort) {
    h.run_until([&] { return t.accesses[deep].size() >= 7 * depth; }, 20000);
    write_ok(h, Master::kApb, kCtrl, kAbort);
  }

  const uint64_t bound = 2ull * (2 + bench.G) * depth + 64;
  check(wait_run_end(h, bound + 4000), "%s: no done within %llu cycles of the ABORT", label.c_str(),
        static_cast<unsigned long long>(bound + 4000));
  h.clock(20);
  const uint64_t done = t.done_rises.empty() ? UINT64_MAX : t.done_rises[0];
  check(done != UINT64_MAX && done <= abort_at + bound, "%s: done %lld cycles after the ABORT, bound %llu",
        label.c_str(), done == UINT64_MAX ? -1ll : static_cast<long long>(done - abort_at),
        static_cast<unsigned long long>(bound));
  check(done != UINT64_MAX && done < accepted + kLongPause / 4, "%s: done not well ahead of the pause's end",
        label.c_str());

  // The second element follows the ABORT without the rest of the pause
  const std::vector<Access>& deep_accesses = t.accesses[deep];
  const auto next = std::find_if(deep_accesses.begin(), deep_accesses.end(),
                                 [&](const Access& a) { return a.cycle > abort_at; });
  const uint64_t resume_limit = abort_at + slot_lag(h, deep) + 16;
  check(next != deep_accesses.end() && next->cycle <= resume_limit,
        "%s: first access after the ABORT at %lld cycles, expected within %llu", label.c_str(),
        next == deep_accesses.end() ? -1ll : static_cast<long long>(next->cycle - abort_at),
        static_cast<unsigned long long>(resume_limit - abort_at));

  const uint32_t status = read_ok(h, Master::kApb, kStatus);
  check((status & kRunMask) == (kStDone | kStAborted), "%s: STATUS 0x%08x, expected done and aborted", label.c_str(),
        status);
  check(read_ok(h, Master::kApb, kInstFail) == 0, "%s: INST_FAIL set", label.c_str());
  for (const int i : members(s)) {
    const uint32_t d = h.shape(i).depth;
    check(t.count(i, false) == 6 * d && t.count(i, true) == 2 * d,
          "%s: instance %d made %u reads and %u writes, expected %u and %u", label.c_str(), i, t.count(i, false),
          t.count(i, true), 6 * d, 2 * d);
  }
  check_restored(h, start, members(s), label);
  case_cycles = h.cycle();
}

// CORE RESET AND THE CONTENT-LOST BIT
uint32_t content_lost(Harness& h, Master via) {
  uint32_t bits = 0;
  for (int i = 0; i < h.num_inst(); ++i) {
    if (read_ok(h, via, tstate_addr(i)) & kContentLost) bits |= 1u << i;
  }
  return bits;
}

void expect_lost(Harness& h, Master via, uint32_t want, const std::string& label) {
  const uint32_t seen = content_lost(h, via);
  check(seen == want, "%s: content-lost bits 0x%02x, expected 0x%02x", label.c_str(), seen, want);
}

// Core reset (or i_por_n) at a cycle from START accepted of a transparent run. An
// APB read of TSTATE[first] waits through the reset and is served in the first
// cycle after it.
uint32_t reset_run_at(Bench& bench, const Setup& s, uint32_t mode, uint64_t cycle, int first, const std::string& label,
                      bool por = false) {
  Harness& h = bench.h();
  bench.refill();
  bench.configure(s, mode);
  const uint64_t accepted = bench.start(label);
  h.clock(accepted + cycle - h.cycle());
  check(h.busy(), "%s: run not busy at the reset", label.c_str());
  if (por) h.set_por_n(false);
  else h.set_rst_n(false);
  h.clock(4);
  const size_t index = h.apb().post(apb_transfer(false, tstate_addr(first)));
  h.clock(2);
  h.set_rst_n(true);
  h.set_por_n(true);
  h.apb().wait_idle();
  const ApbBfm::Transfer read = h.apb().results()[index];
  check(read.done && !read.slverr && !read.timeout, "%s: TSTATE read after the reset failed", label.c_str());
  h.tap().forget_ir();
  h.wait_repair_load();
  check(!h.busy() && !h.done(), "%s: busy or done after the core reset", label.c_str());
  return read.rdata;
}

void content_lost_test_pass() {
  Bench bench(401);
  Harness& h = bench.h();
  const Setup s = make_setup(h, "groups {3}, {6}", kPair, kSplitBudget);
  const Reference ref = reference_run(bench, s);
  if (ref.groups.size() != 2) return;
  expect_lost(h, Master::kApb, 0, "after reset");

  // Second group's test pass
  const GroupMap& second = ref.groups[1];
  std::string label = "reset in the test pass of group {6}";
  uint32_t first = reset_run_at(bench, s, kTransMarch, (second.first[7] + second.last[7]) / 2, kSecond, label);
  check(first == kContentLost, "%s: first TSTATE[6] read after the reset 0x%x", label.c_str(), first);
  expect_lost(h, Master::kApb, 1u << kSecond, label);
  bench.core_reset();
  expect_lost(h, Master::kTap, 1u << kSecond, "second core reset");
  write_ok(h, Master::kApb, tstate_addr(kSecond), 0);
  expect_lost(h, Master::kApb, 1u << kSecond, "write of 0");
  write_ok(h, Master::kTap, tstate_addr(kSecond), kContentLost);
  expect_lost(h, Master::kApb, 0, "TAP write of 1");

  // First group's test pass, then i_por_n alone
  const GroupMap& first_group = ref.groups[0];
  label = "reset in the test pass of group {3}";
  first = reset_run_at(bench, s, kTransMarch, (first_group.first[5] + first_group.last[5]) / 2, kFirst, label);
  check(first == kContentLost, "%s: first TSTATE[3] read after the reset 0x%x", label.c_str(), first);
  expect_lost(h, Master::kApb, 1u << kFirst, label);
  bench.por_reset();
  expect_lost(h, Master::kApb, 0, "i_por_n");

  // i_por_n falling in a test pass clears a bit set earlier and sets none
  label = "reset in the test pass of group {6}, again";
  reset_run_at(bench, s, kTransMarch, (second.first[8] + second.last[8]) / 2, kSecond, label);
  expect_lost(h, Master::kApb, 1u << kSecond, label);
  label = "i_por_n in the test pass of group {3}";
  first = reset_run_at(bench, s, kTransMarch, (first_group.first[6] + first_group.last[6]) / 2, kFirst, label, true);
  check(first == 0, "%s: first TSTATE[3] read after the reset 0x%x", label.c_str(), first);
  expect_lost(h, Master::kApb, 0, label);
  case_cycles = h.cycle();
}

// Retention pause in the test pass, in one group of two instances of different depths
std::vector<uint64_t> pause_program() {
  return {element(false, false, kLinear, 0, {kR0, kW1}), pause(100000),
          element(true, false, kLinear, 0, {kR1, kW0}), element(false, false, kLinear, 0, {kR0}), end()};
}

void content_lost_pause() {
  Bench bench(402);
  Harness& h = bench.h();
  const Setup s = make_setup(h, "one group {3, 6}", kPair, 0xFFFF);
  check(!h.load_ucode(pause_program()), "microcode load refused");
  const uint32_t depth = s.length[0];

  // Prediction pass: three reads per address, then the first test element
  bench.refill();
  bench.configure(s, kTransUcode);
  const std::string label = "reset in the test pass's retention pause";
  bench.start(label);
  const Trace& t = bench.trace();
  const bool in_pause = h.run_until([&] { return t.accesses[s.deepest[0]].size() >= 5 * depth; }, 100000);
  check(in_pause, "%s: first test element not seen", label.c_str());
  h.clock(1000);
  check(h.busy() && t.accesses[s.deepest[0]].size() == 5 * depth, "%s: not in the pause", label.c_str());
  bench.core_reset();
  expect_lost(h, Master::kApb, kPair, label);
  bench.core_reset(40);
  expect_lost(h, Master::kApb, kPair, "second core reset");

  // Cleared one at a time by APB writes of 1
  write_ok(h, Master::kApb, tstate_addr(kFirst), kContentLost);
  expect_lost(h, Master::kApb, 1u << kSecond, "APB write of 1 to TSTATE[3]");
  write_ok(h, Master::kApb, tstate_addr(kSecond), 0xFFFFFFFFu);
  expect_lost(h, Master::kApb, 0, "APB write of 1 to TSTATE[6]");
  case_cycles = h.cycle();
}

// Resets that must leave the bit as it is
void content_lost_unchanged() {
  Bench bench(403);
  Harness& h = bench.h();
  const Setup s = make_setup(h, "groups {3}, {6}", kPair, kSplitBudget);
  const Reference ref = reference_run(bench, s);
  if (ref.groups.size() != 2) return;

  // Prediction pass of each group
  for (size_t g = 0; g < 2; ++g) {
    const GroupMap& map = ref.groups[g];
    const std::string label = "reset in the prediction pass of group " + std::to_string(g);
    reset_run_at(bench, s, kTransMarch, (map.first[2] + map.last[2]) / 2, kFirst, label);
    expect_lost(h, Master::kApb, 0, label);
  }

  // After done, after an ABORT and in a run that is not transparent
  bench.refill();
  bench.configure(s, kTransMarch);
  bench.start("complete run");
  check(wait_run_end(h, 400000), "complete run: no done");
  bench.core_reset();
  expect_lost(h, Master::kApb, 0, "reset after done");
  bench.configure(s, kMarchCm);
  bench.start("March C-");
  h.clock(2000);
  check(h.busy(), "March C- ended before the reset");
  bench.core_reset();
  expect_lost(h, Master::kApb, 0, "reset in March C-");

  // A bit already set stays set through a reset in a later prediction pass
  const GroupMap& first = ref.groups[0];
  reset_run_at(bench, s, kTransMarch, (first.first[7] + first.last[7]) / 2, kFirst, "reset in the test pass");
  expect_lost(h, Master::kApb, 1u << kFirst, "reset in the test pass of group {3}");
  const GroupMap& second = ref.groups[1];
  reset_run_at(bench, s, kTransMarch, (second.first[1] + second.last[1]) / 2, kFirst, "reset in the prediction pass");
  expect_lost(h, Master::kApb, 1u << kFirst, "reset in the prediction pass of group {6}");
  case_cycles = h.cycle();
}

}  // namespace

int main(int argc, char** argv) {
  Arguments arguments(argc, argv);
  const std::vector<CaseGroup> groups = {
      {"abort",
       {{"abort_one_group_apb", [] { abort_sweep(one_group(), Master::kApb, 301); }},
        {"abort_one_group_tap", [] { abort_sweep(one_group(), Master::kTap, 302); }},
        {"abort_two_groups_apb", [] { abort_sweep(two_groups(), Master::kApb, 303); }},
        {"abort_two_groups_tap", [] { abort_sweep(two_groups(), Master::kTap, 304); }},
        {"abort_test_pass_end", [] { abort_end_sweep(305); }},
        {"tr3_pause_abort_apb", [] { tr3(Master::kApb, false, 311); }},
        {"tr3_pause_abort_tap", [] { tr3(Master::kTap, false, 312); }},
        {"tr3_second_abort", [] { tr3(Master::kApb, true, 313); }}}},
      {"reset",
       {{"content_lost_test_pass", content_lost_test_pass},
        {"content_lost_pause", content_lost_pause},
        {"content_lost_unchanged", content_lost_unchanged}}},
  };
  CaseHooks hooks;
  hooks.before = [] { harness_assertions = 0; };
  hooks.after = [] {
    check(harness_assertions == 0, "%llu assertion errors", static_cast<unsigned long long>(harness_assertions));
  };
  return run_selected(arguments.names(), cases_of(groups), groups, hooks);
}

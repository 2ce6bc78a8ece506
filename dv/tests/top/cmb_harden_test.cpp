#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <type_traits>
#include <vector>

#include "cmb_fuse_image.h"
#include "cmb_harness.h"
#include "cmb_ref_model.h"
#include "cmb_test_common.h"

using namespace cmb;
using namespace cmb::test;

namespace {

// ACCESS TIMING
// Cycles from an access being served to its response, R in the specification
uint32_t access_cycles(const Harness& h) { return 3 + 2 * static_cast<uint32_t>(h.fabric_lat()); }

int64_t diff(uint64_t a, uint64_t b) { return static_cast<int64_t>(a) - static_cast<int64_t>(b); }

// PIN WATCH
// Rising edges of o_busy, o_done and o_fuse_sense and every change of o_mem_repair,
// each by the i_clk edge after which it was seen. A change of the applied repair
// that shows in a cycle with o_busy high is kept apart.
struct PinWatch {
  std::vector<uint64_t> busy_rises;
  std::vector<uint64_t> done_rises;
  std::vector<uint64_t> sense_rises;
  std::vector<uint64_t> repair_changes;
  std::vector<uint64_t> repair_under_busy;
  bool primed = false;
  bool busy = false;
  bool done = false;
  bool sense = false;
  std::remove_reference_t<decltype(Vcmb_tb_top::o_mem_repair)> repair{};

  static uint64_t first_after(const std::vector<uint64_t>& edges, uint64_t cycle) {
    const auto at = std::upper_bound(edges.begin(), edges.end(), cycle);
    return at == edges.end() ? 0 : *at;
  }
};

std::shared_ptr<PinWatch> watch_pins(Harness& h) {
  auto watch = std::make_shared<PinWatch>();
  h.add_monitor([watch](Harness& edge) {
    Vcmb_tb_top& dut = edge.dut();
    const bool busy = dut.o_busy;
    const bool done = dut.o_done;
    const bool sense = dut.o_fuse_sense;
    if (watch->primed) {
      if (busy && !watch->busy) watch->busy_rises.push_back(edge.cycle());
      if (done && !watch->done) watch->done_rises.push_back(edge.cycle());
      if (sense && !watch->sense) watch->sense_rises.push_back(edge.cycle());
      if (!wide_equal(dut.o_mem_repair, watch->repair)) {
        watch->repair_changes.push_back(edge.cycle());
        if (busy) watch->repair_under_busy.push_back(edge.cycle());
      }
    }
    watch->primed = true;
    watch->busy = busy;
    watch->done = done;
    watch->sense = sense;
    watch->repair = dut.o_mem_repair;
  });
  return watch;
}

// APB AIMING
// A transfer posted right after edge p ends with PREADY at edge p + lead when it
// waits the usual number of cycles, so a transfer can be aimed at its end edge.
struct ApbAim {
  uint64_t lead = 0;
  uint32_t waits = 0;

  explicit ApbAim(Harness& h) {
    h.apb().wait_idle();
    const uint64_t posted = h.cycle();
    const size_t index = h.apb().post(apb_transfer(false, kId));
    h.apb().wait_idle();
    lead = h.apb().results()[index].end_cycle - posted;
    waits = h.apb().results()[index].waits;
  }

  // Index of the posted transfer, or SIZE_MAX when the edge has passed
  size_t post_at(Harness& h, uint64_t end, const ApbBfm::Transfer& item) const {
    h.apb().wait_idle();
    if (h.cycle() + lead > end) return SIZE_MAX;
    if (h.cycle() + lead < end) h.clock(end - lead - h.cycle());
    return h.apb().post(item);
  }

  ApbBfm::Transfer now(Harness& h, const ApbBfm::Transfer& item) const {
    h.apb().wait_idle();
    const size_t index = h.apb().post(item);
    h.apb().wait_idle();
    return h.apb().results()[index];
  }
};

bool apb_ok(const ApbBfm::Transfer& t) { return t.done && !t.timeout && !t.slverr; }
bool apb_refused(const ApbBfm::Transfer& t) { return t.done && !t.timeout && t.slverr && t.rdata == 0; }

// IDLE WAITS
void abort_run(Harness& h) {
  if (!h.busy()) return;
  write_ok(h, Master::kApb, kCtrl, kAbort);
  check(wait_run_end(h, 20000), "run did not end after ABORT");
}

void wait_fuse_idle(Harness& h) {
  for (int k = 0; k < 400; ++k) {
    if (!(read_ok(h, Master::kApb, kStatus) & kStFuseBusy)) return;
    h.clock(100);
  }
  check(false, "STATUS.fuse_busy still set");
}

void wait_chain_idle(Harness& h) {
  for (int k = 0; k < 400; ++k) {
    if (!(read_ok(h, Master::kApb, kChainStatus) & kChainBusy)) return;
    h.clock(20);
  }
  check(false, "CHAIN_STATUS.busy still set");
}

void wait_all_idle(Harness& h) {
  abort_run(h);
  wait_fuse_idle(h);
  wait_chain_idle(h);
}

// TAP LAUNCH IN APB TERMS
// The TAP command is parked in Pause-DR and launched by unpark(), which returns at
// the edge that leaves Update-DR. A START served by the TAP shows on o_busy, and so
// does one served by APB, so the TAP's serve cycle is known as the end edge that an
// APB transfer served in the same cycle would have had, counted from that return.
struct TapCentre {
  int64_t busy_lag = 0;  // o_busy rise after the PREADY edge of an APB START
  int64_t centre = 0;    // TAP START, APB end edge from the unpark return
};

TapCentre tap_centre(Harness& h, const ApbAim& apb, PinWatch& pins) {
  TapCentre result;
  const uint64_t before = h.cycle();
  const ApbBfm::Transfer start = apb.now(h, apb_transfer(true, kCtrl, kStart));
  h.clock(12);
  const uint64_t rise = PinWatch::first_after(pins.busy_rises, before);
  check(apb_ok(start) && rise != 0, "APB START refused or no o_busy rise");
  result.busy_lag = diff(rise, start.end_cycle);
  abort_run(h);

  int64_t sum = 0;
  const int kTries = 4;
  for (int k = 0; k < kTries; ++k) {
    h.tap().launch_parked(true, kCtrl, kStart);
    const uint64_t from = h.cycle();
    h.tap().unpark();
    const uint64_t launched = h.cycle();
    const RegResult tap = TapBfm::decode(poll_response(h));
    const uint64_t tap_rise = PinWatch::first_after(pins.busy_rises, from);
    check(tap.ok() && tap_rise != 0, "TAP START alone: %s, no o_busy rise", response_text(tap).c_str());
    sum += diff(tap_rise, launched) - result.busy_lag;
    abort_run(h);
  }
  result.centre = sum / kTries;
  note("o_busy follows an APB START's PREADY by %lld edges, TAP START served as an APB end %lld edges after "
       "Update-DR",
       static_cast<long long>(result.busy_lag), static_cast<long long>(result.centre));
  return result;
}

// RESULT REGISTERS
struct Results {
  uint32_t status = 0;
  uint32_t inst_fail = 0;
  uint32_t steps = 0;
  uint32_t log_count = 0;
  uint32_t log_total = 0;
  uint32_t log_overflow = 0;
  std::vector<uint32_t> fail_count;
};

Results read_results(Harness& h, Master via) {
  Results r;
  r.status = read_ok(h, via, kStatus);
  r.inst_fail = read_ok(h, via, kInstFail);
  r.steps = read_ok(h, via, kSteps);
  r.log_count = read_ok(h, via, kLogCount);
  r.log_total = read_ok(h, via, kLogTotal);
  r.log_overflow = read_ok(h, via, kLogOverflow);
  for (int i = 0; i < h.num_inst(); ++i) r.fail_count.push_back(read_ok(h, via, kFailCount + i));
  return r;
}

std::vector<FailRecord> read_held(Harness& h, Master via, uint32_t count) {
  std::vector<FailRecord> records;
  for (uint32_t r = 0; r < count && r < kLogRecords; ++r) {
    bool error = false;
    const std::array<uint32_t, 8> words = h.read_log_record(via, r, 8, &error);
    check(!error, "log record %u read refused", r);
    LogWords log{};
    std::copy(words.begin(), words.end(), log.begin());
    records.push_back(FailRecord::from_words(log));
  }
  return records;
}

void compare_held(const std::vector<FailRecord>& seen, const std::vector<FailRecord>& want, const char* label) {
  check(seen.size() == want.size(), "%s: %zu log records, model %zu", label, seen.size(), want.size());
  for (size_t k = 0; k < std::min(seen.size(), want.size()); ++k) {
    if (!seen[k].same_fields(want[k])) {
      check(false, "%s: log record %zu differs from the model", label, k);
      note("  seen  %s", seen[k].text().c_str());
      note("  model %s", want[k].text().c_str());
      return;
    }
  }
}

// GARBAGE MEMORY UNDER MARCH C-

// Instance 0 of the default build (4,096 x 32) returns garbage on every read. March
// C- in count mode must keep its budget of 10N + 64 cycles, because every fail FIFO
// holds the hold window plus the push-to-pop latency, and every failing read must be
// logged once or counted once.
void test_garbage_march_timing() {
  const uint32_t kInst = 0;
  auto h = make_harness(6101, case_bound(10 * 4096 + 64));
  check(h->shape(kInst).depth == 4096, "instance %u has %u words, not 4,096", kInst, h->shape(kInst).depth);
  const uint64_t budget = 10ull * h->shape(kInst).depth + 64;
  h->mem(kInst).add_fault("GARBAGE");

  RunSpec spec;
  spec.mode = kMarchCm;
  spec.inst_sel = 1u << kInst;
  spec.timeout_cycles = 4 * budget;
  const RunOutcome want = predict(*h, spec);
  const RunResult result = h->run(spec);
  case_cycles = result.run_cycles;
  check(!result.timeout && !result.start_refused, "March C- did not end");
  check(result.run_cycles <= budget, "RUN_CYCLES %u, budget 10N + 64 = %llu", result.run_cycles,
        static_cast<unsigned long long>(budget));
  check((result.status & (kStBusy | kStDone | kStFail | kStError | kStAborted)) == (kStDone | kStFail),
        "STATUS 0x%08x after the run", result.status);
  compare_fail_counts(*h, result, want, "garbage March C-");

  const uint32_t fails = static_cast<uint32_t>(want.fails.size());
  const uint32_t count = read_ok(*h, Master::kApb, kLogCount);
  const uint32_t total = read_ok(*h, Master::kApb, kLogTotal);
  const uint32_t overflow = read_ok(*h, Master::kApb, kLogOverflow);
  check(count == 16, "LOG_COUNT %u, expected 16", count);
  check(total == want.log.log_total && overflow == want.log.log_overflow,
        "LOG_TOTAL %u and LOG_OVERFLOW %u, model %u and %u", total, overflow, want.log.log_total,
        want.log.log_overflow);
  check(total + overflow == result.fail_count[kInst] && total + overflow == fails,
        "LOG_TOTAL + LOG_OVERFLOW = %u, FAIL_COUNT[%u] %u, failing reads in the model %u", total + overflow, kInst,
        result.fail_count[kInst], fails);
  compare_held(read_held(*h, Master::kApb, count), want.log.held, "garbage March C-");
  note("RUN_CYCLES %u of %llu, %u failing reads", result.run_cycles, static_cast<unsigned long long>(budget), fails);
}

// FAIL_COUNT READS DURING POPS

// Instance 0 fails on every read of an element of eight reads, so the collector pops
// its FIFO every cycle, while APB and the TAP read FAIL_COUNT of it, of an instance
// with a few stuck cells, of a clean member and of an instance outside the run. Every
// read is served while busy or after, so each address reads a count that never falls
// and never passes the final count, which the model gives. The log equals the model's.
void test_count_read_during_pops() {
  const uint32_t kGarbage = 0;
  const uint32_t kStuck = 5;
  const uint32_t kClean = 2;
  const uint32_t kOutside = 7;
  auto h = make_harness(6102, case_bound(100000));
  h->mem(kGarbage).add_fault("GARBAGE");
  const InstShape& stuck = h->shape(kStuck);
  for (const uint32_t row : {3u, 200u, 383u}) h->mem(kStuck).add_fault(saf(stuck.pack(0, row, 1), 17 + row % 100));

  const std::vector<uint64_t> program = {element(false, false, kLinear, 0, {kW0}),
                                         element(false, false, kLinear, 0, {kR0, kR0, kR0, kR0, kR0, kR0, kR0, kR0}),
                                         end()};
  const uint32_t sel = (1u << kGarbage) | (1u << kStuck) | (1u << kClean);
  const RunConfig config = make_config(*h, kSrcUcode, sel, program);
  load_program(*h, config);
  const RunOutcome want = predict(*h, config);
  check(want.fail_count[kGarbage] > 30000 && want.fail_count[kGarbage] < 0xFFFF,
        "model FAIL_COUNT[%u] %u, expected a failing read in nearly every slot", kGarbage, want.fail_count[kGarbage]);

  // APB keeps two reads queued at every edge, so they run back to back
  const std::vector<uint32_t> apb_addrs = {kFailCount + kStuck, kFailCount + kGarbage, kFailCount + kClean,
                                           kFailCount + kOutside};
  bool streaming = false;
  size_t next_addr = 0;
  size_t first = 0;
  h->add_monitor([&](Harness& edge) {
    if (!streaming) return;
    std::vector<ApbBfm::Transfer>& results = edge.apb().results();
    const size_t open = static_cast<size_t>(
        std::count_if(results.begin() + static_cast<long>(first), results.end(),
                      [](const ApbBfm::Transfer& t) { return !t.done; }));
    for (size_t k = open; k < 2; ++k) {
      edge.apb().post(apb_transfer(false, apb_addrs[next_addr % apb_addrs.size()]));
      ++next_addr;
    }
    while (first < results.size() && results[first].done) ++first;
  });

  check(!h->start(spec_of(config)), "set-up or START refused");
  h->apb().wait_idle();
  h->apb().clear_results();
  streaming = true;
  std::vector<std::pair<uint32_t, uint32_t>> tap_reads;  // instance, value
  const std::vector<uint32_t> tap_insts = {kStuck, kGarbage};
  for (size_t k = 0; !(h->done() && !h->busy()) && k < 2000; ++k) {
    const uint32_t inst = tap_insts[k % tap_insts.size()];
    const RegResult read = h->reg(Master::kTap, false, kFailCount + inst);
    check(read.ok(), "TAP read of FAIL_COUNT[%u]: %s", inst, response_text(read).c_str());
    tap_reads.emplace_back(inst, read.rdata);
  }
  check(h->done() && !h->busy(), "run did not end");
  streaming = false;
  h->apb().wait_idle();
  const std::vector<ApbBfm::Transfer> apb_reads = h->apb().results();
  h->apb().clear_results();

  const RunResult result = h->collect();
  compare_fail_counts(*h, result, want, "FAIL_COUNT reads during pops");
  auto final_of = [&](uint32_t addr) { return result.fail_count.at(addr - kFailCount); };

  // Reads in the order served, which is the order of their PREADY
  std::vector<uint32_t> last(h->num_inst(), 0);
  size_t during = 0;
  int reported = 0;
  for (const ApbBfm::Transfer& t : apb_reads) {
    const uint32_t inst = t.addr - kFailCount;
    if (!apb_ok(t)) {
      check(false, "APB read of FAIL_COUNT[%u] refused or timed out", inst);
      continue;
    }
    const bool fell = t.rdata < last[inst];
    const bool past = t.rdata > final_of(t.addr);
    if ((fell || past) && reported++ < 8) {
      check(false, "APB FAIL_COUNT[%u] read 0x%x at edge %llu, previous read 0x%x, final 0x%x", inst, t.rdata,
            static_cast<unsigned long long>(t.end_cycle), last[inst], final_of(t.addr));
    }
    last[inst] = std::max(last[inst], t.rdata);
    if (t.rdata != final_of(t.addr) || inst == kClean || inst == kOutside) ++during;
  }
  std::vector<uint32_t> tap_last(h->num_inst(), 0);
  for (const auto& [inst, value] : tap_reads) {
    check(value >= tap_last[inst] && value <= result.fail_count[inst],
          "TAP FAIL_COUNT[%u] read 0x%x, previous 0x%x, final 0x%x", inst, value, tap_last[inst],
          result.fail_count[inst]);
    tap_last[inst] = std::max(tap_last[inst], value);
  }
  check(apb_reads.size() > 2000, "only %zu APB reads during the run", apb_reads.size());

  const uint32_t count = read_ok(*h, Master::kApb, kLogCount);
  const uint32_t total = read_ok(*h, Master::kApb, kLogTotal);
  const uint32_t overflow = read_ok(*h, Master::kApb, kLogOverflow);
  check(count == want.log.log_count && total == want.log.log_total && overflow == want.log.log_overflow,
        "LOG_COUNT %u, LOG_TOTAL %u, LOG_OVERFLOW %u, model %u, %u, %u", count, total, overflow, want.log.log_count,
        want.log.log_total, want.log.log_overflow);
  check(sum_of(result.fail_count) == total + overflow, "sum of FAIL_COUNT %u, LOG_TOTAL + LOG_OVERFLOW %u",
        sum_of(result.fail_count), total + overflow);
  compare_held(read_held(*h, Master::kApb, count), want.log.held, "FAIL_COUNT reads during pops");
  case_cycles = result.run_cycles;
  note("%zu APB and %zu TAP reads, %zu APB reads before the counts were final, FAIL_COUNT[%u] %u, "
       "FAIL_COUNT[%u] %u",
       apb_reads.size(), tap_reads.size(), during, kGarbage, result.fail_count[kGarbage], kStuck,
       result.fail_count[kStuck]);
}

// COMMANDS FROM TWO HOSTS

enum class Command { kStart, kLoad, kCapture, kUpdate };

struct CommandWrite {
  uint32_t addr;
  uint32_t data;
  const char* name;
};

CommandWrite write_of(Command command) {
  switch (command) {
    case Command::kStart: return {kCtrl, kStart, "START"};
    case Command::kLoad: return {kFuseCmd, kCmdLoad, "LOAD"};
    case Command::kCapture: return {kChainCtrl, kCapture, "CAPTURE"};
    default: return {kChainCtrl, kChainUpdate, "UPDATE"};
  }
}

bool chain_command(Command command) { return command == Command::kCapture || command == Command::kUpdate; }

// Repair words of instance 0 (two spare rows, one spare column): A is applied
// before each meeting, B waits in the chain for an UPDATE, and the fuse image
// holds F.
RepairWord word_with_row(uint32_t row, bool column) {
  RepairWord word;
  word.rows[0] = {true, row};
  if (column) word.cols[0] = {true, 3};
  return word;
}

const RepairWord kWordA = word_with_row(17, false);
const RepairWord kWordB = word_with_row(523, true);
const RepairWord kWordF = word_with_row(1000, true);

struct Meeting {
  bool valid = false;
  RegResult tap;
  ApbBfm::Transfer apb;
  int64_t apb_end = 0;  // from the unpark return
  uint32_t extra_waits = 0;
  uint64_t busy_rise = 0;
  uint64_t sense_rise = 0;
  uint64_t repair_change = 0;
  RepairWord applied;  // instance 0 once everything is idle again
  uint32_t chain_status = 0;
  uint32_t fuse_status = 0;
};

// TAP FUSE_CMD LOAD, CTRL.START and CHAIN_CTRL from one host and another of them from
// the other host, the APB write swept in single edges around the TAP's serve cycle.
// The first served takes effect. START and LOAD keep their unit busy far longer than
// one access, so the second is refused. CAPTURE and UPDATE end within 4 cycles of
// acceptance (bound 8), so a START or LOAD served R cycles after one of them can be
// accepted, and then only after the chain command's effect. The applied repair never
// changes while STATUS.busy is 1.
void test_tap_load_apb_start() {
  auto h = make_harness(6103, case_bound(0));
  auto pins = watch_pins(*h);
  const ApbAim apb(*h);
  const uint32_t R = access_cycles(*h);
  check(apb.waits == R, "APB read with %u wait states, R = %u", apb.waits, R);

  check(!h->load_ucode({pause(20000), end()}), "microcode load refused");
  write_ok(*h, Master::kApb, kInstSel, 1u << 3);
  write_ok(*h, Master::kApb, kMode, kSrcUcode);
  const TapCentre centre = tap_centre(*h, apb, *pins);

  fuse::Image image;
  image.append({{0, kWordF}});
  h->fuse().array = image.raw;
  const fuse::InstSpares spares0{h->shape(0).spare_rows, h->shape(0).spare_cols};
  const RepairWord loaded = fuse::chain_word(kWordF, spares0);

  auto meet = [&](Command tap_command, Command apb_command, int64_t aim) {
    arm(*h, case_bound(200000));
    Meeting m;
    wait_all_idle(*h);
    chain_run(*h, kCapture, "CAPTURE before a meeting");
    chain_replace(*h, 0, kWordA);
    chain_run(*h, kChainUpdate, "UPDATE before a meeting");
    chain_replace(*h, 0, kWordB);
    check(h->mem_port(0).repair == kWordA, "instance 0 does not hold word A before the meeting");
    h->apb().clear_results();

    const CommandWrite tap_write = write_of(tap_command);
    const CommandWrite apb_write = write_of(apb_command);
    h->tap().launch_parked(true, tap_write.addr, tap_write.data);
    const uint64_t from = h->cycle();
    h->tap().unpark();
    const uint64_t launched = h->cycle();
    const size_t index = apb.post_at(*h, launched + static_cast<uint64_t>(aim),
                                     apb_transfer(true, apb_write.addr, apb_write.data));
    h->apb().wait_idle();
    m.tap = TapBfm::decode(poll_response(*h));
    if (index == SIZE_MAX) {
      wait_all_idle(*h);
      return m;
    }
    m.valid = true;
    m.apb = h->apb().results()[index];
    m.apb_end = diff(m.apb.end_cycle, launched);
    m.extra_waits = m.apb.waits > apb.waits ? m.apb.waits - apb.waits : 0;
    h->clock(20);
    m.busy_rise = PinWatch::first_after(pins->busy_rises, from);
    m.sense_rise = PinWatch::first_after(pins->sense_rises, from);
    m.repair_change = PinWatch::first_after(pins->repair_changes, from);
    wait_all_idle(*h);
    h->clock(4);
    m.applied = h->mem_port(0).repair;
    m.chain_status = read_ok(*h, Master::kApb, kChainStatus);
    m.fuse_status = read_ok(*h, Master::kApb, kFuseStatus);
    return m;
  };

  const std::vector<std::pair<Command, Command>> pairs = {
      {Command::kLoad, Command::kStart},    {Command::kStart, Command::kLoad},
      {Command::kUpdate, Command::kStart},  {Command::kStart, Command::kCapture},
      {Command::kLoad, Command::kCapture},  {Command::kUpdate, Command::kLoad}};
  for (const auto& [tap_command, apb_command] : pairs) {
    const std::string name =
        std::string("TAP ") + write_of(tap_command).name + " and APB " + write_of(apb_command).name;
    std::string trail;
    bool tap_first_seen = false;
    bool apb_first_seen = false;
    bool switched = false;
    int behind = 0;  // APB transfers that waited for the TAP access and were served right after it
    int64_t first_tap_aim = 0;
    for (int64_t aim = centre.centre - 7; aim <= centre.centre + 7; ++aim) {
      const Meeting m = meet(tap_command, apb_command, aim);
      if (!m.valid) continue;
      const long long at = static_cast<long long>(m.apb_end);
      const bool tap_ok = m.tap.ok();
      const bool tap_no = refused(m.tap) && m.tap.rdata == 0;
      const bool apb_yes = apb_ok(m.apb);
      const bool apb_no = apb_refused(m.apb);
      check(tap_ok || tap_no, "%s, APB end %lld: TAP response %s", name.c_str(), at, response_text(m.tap).c_str());
      check(apb_yes || apb_no, "%s, APB end %lld: APB transfer not completed", name.c_str(), at);
      check(tap_ok || apb_yes, "%s, APB end %lld: both refused", name.c_str(), at);

      // Effects against the responses
      const bool start_ok = (tap_command == Command::kStart && tap_ok) || (apb_command == Command::kStart && apb_yes);
      const bool load_ok = (tap_command == Command::kLoad && tap_ok) || (apb_command == Command::kLoad && apb_yes);
      const bool update_ok = (tap_command == Command::kUpdate && tap_ok) || (apb_command == Command::kUpdate && apb_yes);
      check(start_ok == (m.busy_rise != 0), "%s, APB end %lld: START %s, o_busy %s", name.c_str(), at,
            start_ok ? "accepted" : "refused", m.busy_rise ? "rose" : "stayed low");
      check(load_ok == (m.sense_rise != 0), "%s, APB end %lld: LOAD %s, o_fuse_sense %s", name.c_str(), at,
            load_ok ? "accepted" : "refused", m.sense_rise ? "pulsed" : "stayed low");
      const RepairWord want = load_ok ? loaded : (update_ok ? kWordB : kWordA);
      check(m.applied == want, "%s, APB end %lld: instance 0 holds another repair word than %s", name.c_str(), at,
            load_ok ? "the fuse image" : (update_ok ? "the updated chain" : "the one applied before"));
      if (load_ok) {
        check(((m.fuse_status >> 12) & 7u) == 1u && (m.fuse_status & kFsApplied),
              "%s, APB end %lld: FUSE_STATUS 0x%x after LOAD", name.c_str(), at, m.fuse_status);
      }

      // Order of service
      bool tap_first = tap_ok && !apb_yes;
      if (tap_ok && apb_yes) {
        const Command first = chain_command(tap_command) ? tap_command : apb_command;
        tap_first = first == tap_command;
        check(chain_command(tap_command) || chain_command(apb_command),
              "%s, APB end %lld: both commands took effect", name.c_str(), at);
        if (first == Command::kUpdate) {
          const uint64_t second = start_ok ? m.busy_rise : m.sense_rise;
          check(m.repair_change != 0 && second > m.repair_change,
                "%s, APB end %lld: UPDATE and %s both accepted, the second before the UPDATE's change", name.c_str(),
                at, start_ok ? "START" : "LOAD");
        }
      }
      if (m.extra_waits) {
        ++behind;
        check(tap_first, "%s, APB end %lld: APB waited %u cycles for the TAP access, yet was served first",
              name.c_str(), at, m.extra_waits);
      }
      if (tap_first && !tap_first_seen && apb_first_seen) switched = true;
      if (tap_first && !tap_first_seen) first_tap_aim = aim;

      // TCK and i_clk drift, so the TAP's serve cycle moves by one between meetings
      check(tap_first || !tap_first_seen || aim <= first_tap_aim + 1,
            "%s, APB end %lld: APB served first, two aims after a TAP-first meeting", name.c_str(), at);
      tap_first_seen |= tap_first;
      apb_first_seen |= !tap_first;
      trail += tap_ok && apb_yes ? (tap_first ? 'T' : 'A') : (tap_first ? 't' : 'a');
    }
    note("%s by APB aim %lld to %lld: %s (a APB first, t TAP first, upper case both accepted), %d APB writes "
         "served right behind the TAP's",
         name.c_str(), static_cast<long long>(centre.centre - 7), static_cast<long long>(centre.centre + 7),
         trail.c_str(), behind);
    check(behind > 0, "%s: no APB write was held behind the TAP access", name.c_str());
    check(apb_first_seen && tap_first_seen && switched, "%s: the sweep did not see both orders: %s", name.c_str(),
          trail.c_str());
  }
  check(pins->repair_under_busy.empty(), "o_mem_repair changed %zu times while o_busy was high, first at edge %llu",
        pins->repair_under_busy.size(),
        static_cast<unsigned long long>(pins->repair_under_busy.empty() ? 0 : pins->repair_under_busy[0]));
}

// ABORT RIGHT AFTER START

// A run with fails, then START from one host and ABORT from the other, swept so that
// the ABORT is served before the START (no effect, the run completes as the model
// says) or right after it (the run ends aborted). The accepted START clears every
// result register, so the aborted run reads 0 in FAIL_COUNT, INST_FAIL, LOG_COUNT,
// LOG_TOTAL and LOG_OVERFLOW. Its first element writes only, so no read can fail
// before the ABORT, and STEPS holds at most that element.
void test_abort_after_start_counts() {
  const uint32_t kInst = 3;
  auto h = make_harness(6104, case_bound(0));
  auto pins = watch_pins(*h);
  const ApbAim apb(*h);
  const uint32_t R = access_cycles(*h);
  const InstShape& shape = h->shape(kInst);
  for (uint32_t word = 0; word < 20; ++word) h->mem(kInst).add_fault(saf(word * 25, word % shape.width));

  const RunConfig config = make_config(*h, kSrcUcode, 1u << kInst, write_read());
  load_program(*h, config);
  write_ok(*h, Master::kApb, kInstSel, 1u << kInst);
  write_ok(*h, Master::kApb, kMode, kSrcUcode);
  const TapCentre centre = tap_centre(*h, apb, *pins);
  const RunOutcome want = predict(*h, config);
  check(want.fail_count[kInst] == 20 && want.log.log_overflow == 4, "model FAIL_COUNT %u, LOG_OVERFLOW %u",
        want.fail_count[kInst], want.log.log_overflow);

  auto first_run = [&](const char* when) {
    const RunResult result = h->run(spec_of(config, 100000));
    compare_fail_counts(*h, result, want, when);
    check(result.steps != 0, "%s: STEPS 0", when);
    return result;
  };

  auto compare_run = [&](const Results& r, const char* label, long long at) {
    check((r.status & (kStBusy | kStDone | kStFail | kStAborted | kStError)) == (kStDone | kStFail),
          "%s, APB end %lld: STATUS 0x%08x after a complete run", label, at, r.status);
    for (int i = 0; i < h->num_inst(); ++i) {
      check(r.fail_count[i] == want.fail_count[i], "%s, APB end %lld: FAIL_COUNT[%d] %u, model %u", label, at, i,
            r.fail_count[i], want.fail_count[i]);
    }
    check(r.log_count == want.log.log_count && r.log_total == want.log.log_total &&
              r.log_overflow == want.log.log_overflow && r.inst_fail == want.inst_fail,
          "%s, APB end %lld: log %u, %u, %u and INST_FAIL 0x%x against the model", label, at, r.log_count, r.log_total,
          r.log_overflow, r.inst_fail);
  };

  auto compare_aborted = [&](const Results& r, const char* label, long long at) {
    check((r.status & (kStBusy | kStDone | kStFail | kStAborted | kStError)) == (kStDone | kStAborted),
          "%s, APB end %lld: STATUS 0x%08x, expected done and aborted", label, at, r.status);
    for (int i = 0; i < h->num_inst(); ++i) {
      check(r.fail_count[i] == 0, "%s, APB end %lld: FAIL_COUNT[%d] %u after the aborted run", label, at, i,
            r.fail_count[i]);
    }
    check(r.inst_fail == 0 && r.log_count == 0 && r.log_total == 0 && r.log_overflow == 0,
          "%s, APB end %lld: INST_FAIL 0x%x, LOG_COUNT %u, LOG_TOTAL %u, LOG_OVERFLOW %u after the aborted run", label,
          at, r.inst_fail, r.log_count, r.log_total, r.log_overflow);
    check(r.steps <= 1, "%s, APB end %lld: STEPS %u after the aborted run", label, at, r.steps);
  };

  for (const bool tap_starts : {true, false}) {
    const char* label = tap_starts ? "TAP START, APB ABORT" : "APB START, TAP ABORT";
    std::string trail;
    int64_t closest = INT64_MAX;  // APB ABORT end after the TAP START, in aborted meetings
    bool aborted_seen = false;
    bool complete_seen = false;
    for (int64_t aim = centre.centre - R - 4; aim <= centre.centre + R + 4; ++aim) {
      arm(*h, case_bound(200000));
      first_run(label);
      h->apb().clear_results();
      const CommandWrite tap_write = tap_starts ? CommandWrite{kCtrl, kStart, ""} : CommandWrite{kCtrl, kAbort, ""};
      h->tap().launch_parked(true, tap_write.addr, tap_write.data);
      const uint64_t from = h->cycle();
      h->tap().unpark();
      const uint64_t launched = h->cycle();
      const size_t index =
          apb.post_at(*h, launched + static_cast<uint64_t>(aim), apb_transfer(true, kCtrl, tap_starts ? kAbort : kStart));
      h->apb().wait_idle();
      const RegResult tap = TapBfm::decode(poll_response(*h));
      check(wait_run_end(*h, 100000), "%s: run did not end", label);
      if (index == SIZE_MAX) continue;
      const ApbBfm::Transfer t = h->apb().results()[index];
      const long long at = static_cast<long long>(diff(t.end_cycle, launched));
      check(tap.ok() && apb_ok(t), "%s, APB end %lld: TAP %s, APB %s", label, at, response_text(tap).c_str(),
            t.slverr ? "PSLVERR" : "ok");
      const Results r = read_results(*h, Master::kApb);
      const bool aborted = r.status & kStAborted;
      if (aborted) {
        compare_aborted(r, label, at);
        if (tap_starts) {
          const uint64_t rise = PinWatch::first_after(pins->busy_rises, from);
          const int64_t tap_end = diff(rise, launched) - centre.busy_lag;
          closest = std::min(closest, diff(t.end_cycle, launched) - tap_end);
        }
      } else {
        compare_run(r, label, at);
      }
      aborted_seen |= aborted;
      complete_seen |= !aborted;
      trail += aborted ? 'x' : 'c';
    }
    note("%s by APB aim %lld to %lld: %s (x aborted, c complete)", label,
         static_cast<long long>(centre.centre - R - 4), static_cast<long long>(centre.centre + R + 4), trail.c_str());
    check(aborted_seen && complete_seen, "%s: the sweep did not reach both outcomes: %s", label, trail.c_str());
    if (tap_starts) {
      check(closest <= static_cast<int64_t>(R), "%s: the closest ABORT was served %lld cycles after the START, R = %u",
            label, static_cast<long long>(closest), R);
    }
  }
}

// TCK STILL THROUGH A CORE RESET

// Writable registers and their reset values in the default build, after the power-on
// load of a blank array
struct ResetValue {
  uint32_t addr;
  uint32_t value;
  const char* name;
};

std::vector<ResetValue> reset_values(Harness& h) {
  return {{kMode, 0, "MODE"},
          {kInstSel, h.all_inst_mask(), "INST_SEL"},
          {kToggleBudget, 0xFFFF, "TOGGLE_BUDGET"},
          {kStepBudget, 0x00100000, "STEP_BUDGET"},
          {kUcodeAddr, 0, "UCODE_ADDR"},
          {kUcodeLo, 0, "UCODE_LO"},
          {kUcodeHi, 0, "UCODE_HI"},
          {kIrqEn, 0, "IRQ_EN"},
          {kIrqStatus, kIrqFuse, "IRQ_STATUS"},
          {kByteMask, 0x3FFFF, "BYTE_MASK"},
          {kRunCycles, 0, "RUN_CYCLES"},
          {kSteps, 0, "STEPS"},
          {kChainStatus, 0, "CHAIN_STATUS"},
          {kChainInst, 0, "CHAIN_INST"},
          {kChainWord, 0, "CHAIN_WORD0"},
          {kChainWord + 1, 0, "CHAIN_WORD1"},
          {kChainWord + 2, 0, "CHAIN_WORD2"},
          {kFuseRetry, 0x0303, "FUSE_RETRY"},
          {kFuseSense, kFuseSenseReset, "FUSE_SENSE"},
          {kFusePulse, kFusePulseReset, "FUSE_PULSE"},
          {kFuseAddr, 0, "FUSE_ADDR"},
          {kMisrPoly, 0x04C11DB7, "MISR_POLY"},
          {kRomSel, (1u << h.num_rom()) - 1, "ROM_SEL"},
          {kRomExp, 0, "ROM_EXP[0]"},
          {kStatus, kStReady | kStRepairValid, "STATUS"}};
}

// Queues APB reads of ID while a core reset pin is low, releases it and returns the
// edges from the release to the end of the first read. A TAP access served out of
// reset would delay that read by R and show as extra wait states.
uint64_t reads_across_release(Harness& h, void (Harness::*pin)(bool), bool por_too, const char* label,
                              uint32_t* waits) {
  h.apb().wait_idle();
  (h.*pin)(false);
  if (por_too) h.set_por_n(false);
  h.clock(10);
  h.apb().clear_results();
  for (int k = 0; k < 40; ++k) h.apb().post(apb_transfer(false, kId));
  h.clock(3);
  (h.*pin)(true);
  if (por_too) h.set_por_n(true);
  const uint64_t released = h.cycle();
  h.apb().wait_idle();
  const std::vector<ApbBfm::Transfer>& reads = h.apb().results();
  uint32_t most = 0;
  for (size_t k = 0; k < reads.size(); ++k) {
    check(apb_ok(reads[k]) && reads[k].rdata == kIdValue, "%s: ID read %zu returned 0x%08x%s", label, k,
          reads[k].rdata, reads[k].slverr ? " with PSLVERR" : "");
    if (k > 0) most = std::max(most, reads[k].waits);
  }
  *waits = most;
  return reads.empty() ? 0 : reads[0].end_cycle - released;
}

// TCK has no edge from power-up, with i_trst_n low, through i_rst_n and i_por_n pulses.
// No register access may be performed meanwhile: APB reads queued across every
// release are served without a TAP access in front, and every writable register
// keeps its reset value. Then i_trst_n rises, TCK starts, and the first REGACC read of
// ID works.
void tck_still_core_reset(uint64_t seed) {
  auto h = std::make_unique<Harness>(seed);
  h->hold_tck(true);

  // Verilator applies an asynchronous reset only at its falling edge, so the pin
  // falls once at time 0 to stand for a level that is low from power-up.
  h->set_trst_n(true);
  h->set_trst_n(false);
  add_watchdog(*h, &watchdog_limit);
  arm(*h, case_bound(200000));
  uint64_t tdo_en_cycles = 0;
  h->add_monitor([&tdo_en_cycles](Harness& edge) {
    if (edge.dut().o_tdo_en) ++tdo_en_cycles;
  });

  const uint64_t tck_before = h->tck_cycle();
  h->clock(60);
  h->set_rst_n(true);
  h->set_por_n(true);
  h->clock(4);
  const uint64_t from_reset = note_reset_assertions(*h);
  h->wait_repair_load();

  struct Window {
    const char* label;
    uint64_t delay;
    uint32_t waits;
  };
  std::vector<Window> windows;
  uint32_t waits = 0;
  uint64_t delay = reads_across_release(*h, &Harness::set_rst_n, false, "i_rst_n pulse, TCK still", &waits);
  windows.push_back({"i_rst_n pulse, TCK still", delay, waits});
  delay = reads_across_release(*h, &Harness::set_por_n, false, "i_por_n pulse, TCK still", &waits);
  windows.push_back({"i_por_n pulse, TCK still", delay, waits});
  h->wait_repair_load();
  delay = reads_across_release(*h, &Harness::set_rst_n, true, "both core resets, TCK still", &waits);
  windows.push_back({"both core resets, TCK still", delay, waits});
  h->wait_repair_load();

  for (const ResetValue& item : reset_values(*h)) {
    const uint32_t value = read_ok(*h, Master::kApb, item.addr);
    check(value == item.value, "seed %llu: %s reads 0x%08x with TCK still, reset value 0x%08x",
          static_cast<unsigned long long>(seed), item.name, value, item.value);
  }
  check(h->tck_cycle() == tck_before, "TCK edges while held");
  check(tdo_en_cycles == 0, "o_tdo_en high in %llu cycles with i_trst_n low",
        static_cast<unsigned long long>(tdo_en_cycles));

  // TRST released with TCK still, then TCK starts with TMS 0 into Run-Test/Idle
  h->set_trst_n(true);
  h->clock(20);
  h->hold_tck(false);
  h->tap().idle(2);
  const RegResult first = TapBfm::decode(h->tap().launch(false, kId, 0));
  check(!first.done && first.met_reset && !first.error && !first.pending && first.rdata == 0,
        "seed %llu: first REGACC capture after TRST: %s, expected done 0 and met_reset 1",
        static_cast<unsigned long long>(seed), response_text(first).c_str());
  const RegResult id = TapBfm::decode(poll_response(*h));
  check(id.ok() && id.rdata == kIdValue && !id.pending, "seed %llu: first REGACC read of ID: %s",
        static_cast<unsigned long long>(seed), response_text(id).c_str());
  const uint32_t status = read_ok(*h, Master::kTap, kStatus);
  check(status == (kStReady | kStRepairValid), "STATUS over the TAP 0x%08x, reset value 0x%08x", status,
        kStReady | kStRepairValid);

  // The same releases with the TAP idle give the reference timing
  delay = reads_across_release(*h, &Harness::set_rst_n, false, "i_rst_n pulse, TAP idle", &waits);
  const Window reference{"i_rst_n pulse, TAP idle", delay, waits};
  for (const Window& window : windows) {
    check(window.delay == reference.delay && window.waits == reference.waits,
          "seed %llu, %s: first ID read %llu edges after the release and at most %u wait states after it, with "
          "the TAP idle %llu and %u",
          static_cast<unsigned long long>(seed), window.label, static_cast<unsigned long long>(window.delay), window.waits,
          static_cast<unsigned long long>(reference.delay), reference.waits);
  }
  check(reference.waits == access_cycles(*h), "APB reads with %u wait states, R = %u", reference.waits,
        access_cycles(*h));
  harness_assertions += h->assertion_errors() - from_reset;
}

// Four random start states
void test_tck_still_core_reset() {
  for (uint64_t seed = 6105; seed < 6109; ++seed) tck_still_core_reset(seed);
}

// TRST WITH TCK STOPPED

enum class TapState { kShiftDr, kPauseDr, kIdleRegacc, kShiftIr };
const char* const kTapStateNames[] = {"Shift-DR", "Pause-DR", "Run-Test/Idle with REGACC", "Shift-IR"};

// TCK stops low or high in each state, TRST pulses while it is stopped, and TMS 0, 1,
// 0, 0 from the first edge after it reaches Shift-DR with IDCODE selected.
void test_trst_tck_still_shift_dr() {
  auto h = make_harness(6106, case_bound(0));
  TapBfm& tap = h->tap();
  Vcmb_tb_top& dut = h->dut();
  for (const TapState state : {TapState::kShiftDr, TapState::kPauseDr, TapState::kIdleRegacc, TapState::kShiftIr}) {
    for (const bool high : {false, true}) {
      const std::string label =
          std::string(kTapStateNames[static_cast<int>(state)]) + (high ? ", TCK stopped high" : ", TCK stopped low");
      arm(*h, case_bound(100000));
      tap.forget_ir();
      tap.reset_tms();
      switch (state) {
        case TapState::kShiftDr:
          tap.ir_scan(0x8);
          for (const bool tms : {true, false, false, false, false}) tap.push(tms, true);
          tap.wait_queue();
          break;
        case TapState::kPauseDr: tap.launch_parked(false, kId, 0); break;
        case TapState::kIdleRegacc: tap.ir_scan(0x8); break;
        case TapState::kShiftIr:
          for (const bool tms : {true, true, false, false, false}) tap.push(tms, true);
          tap.wait_queue();
          break;
      }
      h->run_until([&] { return (dut.i_tck != 0) == high; }, 100);
      h->hold_tck(true);
      const uint64_t edges = h->tck_cycle();
      h->clock(60);
      const bool tdo_before = dut.o_tdo_en;
      h->set_trst_n(false);
      check(!dut.o_tdo_en, "%s: o_tdo_en high with i_trst_n low", label.c_str());
      h->clock(10);
      h->set_trst_n(true);
      h->clock(60);
      check(h->tck_cycle() == edges, "%s: TCK edges while stopped", label.c_str());
      check(!dut.o_tdo_en, "%s: o_tdo_en high after TRST with TCK stopped", label.c_str());
      check(!dut.i_tms, "%s: TMS not 0 for the first edge", label.c_str());
      if (state == TapState::kShiftDr || state == TapState::kShiftIr) {
        check(tdo_before, "%s: o_tdo_en low before TRST", label.c_str());
      }

      // Stopped high, the next edge falls and TMS for the first rising edge comes from the queue
      if (high) tap.push(false, false);
      h->hold_tck(false);
      const uint32_t idcode = static_cast<uint32_t>(tap.dr_scan(0, 32));
      check(idcode == kIdcode, "%s: TMS 0, 1, 0, 0 after TRST shifted 0x%08x, expected IDCODE 0x%08x", label.c_str(),
            idcode, kIdcode);
    }
  }
  tap.forget_ir();
  tap.reset_tms();
  check(read_ok(*h, Master::kTap, kId) == kIdValue, "REGACC read of ID after the TRST pulses");
}


// RUN CONTROL AT GROUP ENDS AND DONE

// Pins of the runs since the last clear, each by the i_clk edge after which it was
// seen. Every cycle below is counted in these edges.
struct RunTrace {
  std::vector<uint64_t> busy_rises;
  std::vector<uint64_t> done_rises;
  std::vector<uint64_t> rom_mode_rises;
  std::vector<uint64_t> rom_mode_falls;
  std::vector<std::vector<uint64_t>> accesses;  // per instance, cycles with o_mem_ce high
  std::vector<uint32_t> last_addr;
  std::vector<std::pair<uint64_t, uint32_t>> rom_reads;  // ROM 0, cycle and address
  uint32_t test_mode = 0;                               // instances seen in test mode
  bool busy = false;
  bool done = false;
  bool rom_mode = false;

  void clear(int insts) {
    busy_rises.clear();
    done_rises.clear();
    rom_mode_rises.clear();
    rom_mode_falls.clear();
    accesses.assign(insts, {});
    last_addr.assign(insts, 0);
    rom_reads.clear();
    test_mode = 0;
  }
};

std::shared_ptr<RunTrace> trace_runs(Harness& h) {
  auto trace = std::make_shared<RunTrace>();
  trace->clear(h.num_inst());
  h.add_monitor([trace](Harness& edge) {
    Vcmb_tb_top& dut = edge.dut();
    const uint64_t cycle = edge.cycle();
    const bool busy = dut.o_busy;
    const bool done = dut.o_done;
    const bool rom_mode = edge.num_rom() > 0 && pin(dut.o_rom_test_mode, 0, 1);
    if (busy && !trace->busy) trace->busy_rises.push_back(cycle);
    if (done && !trace->done) trace->done_rises.push_back(cycle);
    if (rom_mode && !trace->rom_mode) trace->rom_mode_rises.push_back(cycle);
    if (!rom_mode && trace->rom_mode) trace->rom_mode_falls.push_back(cycle);
    trace->busy = busy;
    trace->done = done;
    trace->rom_mode = rom_mode;
    for (int i = 0; i < edge.num_inst(); ++i) {
      if (pin(dut.o_test_mode, i, 1)) trace->test_mode |= 1u << i;
      if (!pin(dut.o_mem_ce, i, 1)) continue;
      trace->accesses[i].push_back(cycle);
      trace->last_addr[i] = static_cast<uint32_t>(pin(dut.o_mem_addr, i * kPortAddrW, kPortAddrW));
    }
    if (edge.num_rom() > 0 && pin(dut.o_rom_ce, 0, 1)) {
      trace->rom_reads.emplace_back(cycle, static_cast<uint32_t>(pin(dut.o_rom_addr, 0, kPortAddrW)));
    }
  });
  return trace;
}

uint32_t verdict_of(uint32_t reg, int inst) { return (reg >> (2 * (inst % 16))) & 3u; }

constexpr uint32_t kVerdictRepairable = 1;
constexpr uint32_t kVerdictNotRun = 3;

// Accesses of an instance whose slot left the sequencer before the given cycle
uint32_t accesses_before(const std::vector<uint64_t>& cycles, uint64_t slot_lag, uint64_t cycle) {
  return static_cast<uint32_t>(std::count_if(cycles.begin(), cycles.end(),
                                             [&](uint64_t access) { return access < cycle + slot_lag; }));
}

// Registers read after a run
struct RunEnd {
  uint32_t status = 0;
  uint32_t group = 0;
  uint32_t inst_fail = 0;
  uint32_t run_cycles = 0;
  uint32_t ra_status = 0;
  uint32_t verdicts = 0;
  uint32_t irq = 0;
  std::vector<uint32_t> fail_count;
};

// A host command or read aimed at one cycle. APB transfers are posted so that
// PREADY comes R - 3 cycles after the cycle of acceptance. A TAP command waits in
// Pause-DR, TCK is held and released at a fixed distance before the aim, so its
// edges keep one phase to i_clk from there on.
class RunBench {
 public:
  explicit RunBench(uint64_t seed)
      : h_(make_harness(seed, case_bound(0))), trace_(trace_runs(*h_)), apb_(*h_) {
    R = access_cycles(*h_);
    fabric = h_->fabric_lat();
  }

  Harness& h() { return *h_; }
  RunTrace& trace() { return *trace_; }
  uint32_t R = 0;
  uint32_t fabric = 0;
  int64_t pin_lag = 0;  // o_busy rise after the accepted cycle that an APB START's PREADY gives
  std::array<int64_t, 2> tap_delay{};  // acceptance after the TCK release, by the TCK level held

  // Cycle from which an APB write with this PREADY edge is seen
  uint64_t apb_accepted_at(const ApbBfm::Transfer& t) const {
    return static_cast<uint64_t>(static_cast<int64_t>(t.end_cycle) - R + kAcceptLat + pin_lag);
  }

  // Posts an APB transfer accepted (writes) or performed (reads) in the given cycle,
  // SIZE_MAX when that cycle is too close
  size_t apb_at(uint64_t cycle, const ApbBfm::Transfer& item) {
    const int64_t lag = item.write ? static_cast<int64_t>(kAcceptLat) : static_cast<int64_t>(kPerformLat);
    const int64_t end = static_cast<int64_t>(cycle) - pin_lag + R - lag;
    return apb_.post_at(*h_, static_cast<uint64_t>(end), item);
  }

  ApbBfm::Transfer apb_result(size_t index) {
    h_->apb().wait_idle();
    return h_->apb().results()[index];
  }

  // START over APB with nothing in the way, the accepted cycle from its PREADY
  uint64_t start_apb(const char* label) {
    trace_->clear(h_->num_inst());
    const ApbBfm::Transfer t = apb_.now(*h_, apb_transfer(true, kCtrl, kStart));
    check(apb_ok(t), "%s: START refused", label);
    const uint64_t accepted = apb_accepted_at(t);
    check(trace_->busy_rises.size() == 1 && trace_->busy_rises[0] == accepted,
          "%s: o_busy rose at %lld, START accepted at %llu", label,
          trace_->busy_rises.empty() ? -1ll : static_cast<long long>(trace_->busy_rises[0]),
          static_cast<unsigned long long>(accepted));
    return accepted;
  }

  void tap_park(uint32_t addr, uint32_t data) { h_->tap().launch_parked(true, addr, data); }

  // Launches the parked command so that it is accepted in the given cycle
  bool tap_fire(uint64_t cycle) {
    const int64_t most = std::max(tap_delay[0], tap_delay[1]);
    const int64_t hold_at = static_cast<int64_t>(cycle) - most - 4;
    if (hold_at < static_cast<int64_t>(h_->cycle())) return false;
    h_->clock(static_cast<uint64_t>(hold_at) - h_->cycle());
    h_->hold_tck(true);
    const int level = h_->dut().i_tck ? 1 : 0;
    h_->clock(static_cast<uint64_t>(static_cast<int64_t>(cycle) - tap_delay[level]) - h_->cycle());
    h_->hold_tck(false);
    h_->tap().unpark();
    return true;
  }

  RegResult tap_response() { return TapBfm::decode(poll_response(*h_)); }

  // o_busy against an APB START, then the TAP's acceptance after a TCK release at
  // each level, twice each. The run is set up by the caller and aborted after each START.
  void calibrate() {
    trace_->clear(h_->num_inst());
    const ApbBfm::Transfer t = apb_.now(*h_, apb_transfer(true, kCtrl, kStart));
    check(apb_ok(t) && trace_->busy_rises.size() == 1, "calibration: APB START refused or no o_busy rise");
    if (trace_->busy_rises.size() != 1) return;
    pin_lag = static_cast<int64_t>(trace_->busy_rises[0]) -
              (static_cast<int64_t>(t.end_cycle) - R + static_cast<int64_t>(kAcceptLat));
    abort_run(*h_);
    for (const int level : {0, 1}) {
      int64_t seen = -1;
      for (int k = 0; k < 2; ++k) {
        tap_park(kCtrl, kStart);
        h_->run_until([&] { return (h_->dut().i_tck ? 1 : 0) == level; }, 100);
        h_->hold_tck(true);
        h_->clock(20);
        const uint64_t release = h_->cycle();
        trace_->clear(h_->num_inst());
        h_->hold_tck(false);
        h_->tap().unpark();
        const RegResult response = tap_response();
        check(response.ok() && trace_->busy_rises.size() == 1, "calibration: TAP START %s",
              response_text(response).c_str());
        if (trace_->busy_rises.size() != 1) return;
        const int64_t delay = static_cast<int64_t>(trace_->busy_rises[0] - release);
        check(seen < 0 || seen == delay, "calibration: TAP START accepted %lld and %lld cycles after the release",
              static_cast<long long>(seen), static_cast<long long>(delay));
        seen = delay;
        abort_run(*h_);
      }
      tap_delay[level] = seen;
    }
    note("o_busy %lld cycles after the accepted cycle of an APB START, TAP accepted %lld or %lld cycles after "
         "TCK is released low or high",
         static_cast<long long>(pin_lag), static_cast<long long>(tap_delay[0]), static_cast<long long>(tap_delay[1]));
  }

  bool wait_end(uint64_t cycles = 100000) { return wait_run_end(*h_, cycles); }

  RunEnd read_end(const std::vector<int>& insts) {
    RunEnd end;
    end.status = read_ok(*h_, Master::kApb, kStatus);
    end.group = read_ok(*h_, Master::kApb, kGroup);
    end.inst_fail = read_ok(*h_, Master::kApb, kInstFail);
    end.run_cycles = read_ok(*h_, Master::kApb, kRunCycles);
    end.ra_status = read_ok(*h_, Master::kApb, kRaStatus);
    end.verdicts = read_ok(*h_, Master::kApb, kRaVerdictLo);
    end.irq = read_ok(*h_, Master::kApb, kIrqStatus);
    end.fail_count.assign(h_->num_inst(), 0);
    for (const int i : insts) end.fail_count[i] = read_ok(*h_, Master::kApb, kFailCount + i);
    return end;
  }

 private:
  std::unique_ptr<Harness> h_;
  std::shared_ptr<RunTrace> trace_;
  ApbAim apb_;
};

// Three groups of one small instance each: {2}, {3} and {6}, with a budget of 3
// that instance 6 exceeds alone. Each instance has one stuck cell. Instance 3 has it
// at the last address it reads, so the last slot of its group fails, and instance 6
// has it at its own last address.
struct GroupSetup {
  static constexpr int kFirst = 2;
  static constexpr int kMiddle = 3;
  static constexpr int kLast = 6;
  static constexpr uint32_t kBudget = 3;
  uint32_t sel = (1u << kFirst) | (1u << kMiddle) | (1u << kLast);
  std::vector<uint32_t> groups;
  RunOutcome want;
};

GroupSetup setup_groups(RunBench& bench) {
  Harness& h = bench.h();
  GroupSetup setup;
  std::vector<InstShape> shapes;
  for (int i = 0; i < h.num_inst(); ++i) shapes.push_back(h.shape(i));
  uint32_t overweight = 0;
  setup.groups = RefModel::form_groups(shapes, setup.sel, GroupSetup::kBudget, &overweight);
  check(setup.groups == std::vector<uint32_t>({1u << GroupSetup::kFirst, 1u << GroupSetup::kMiddle,
                                               1u << GroupSetup::kLast}),
        "groups of the model differ from {2}, {3}, {6}");
  for (const int i : {GroupSetup::kMiddle, GroupSetup::kLast}) {
    const InstShape& shape = h.shape(i);
    const int64_t last = element_address(shape, kLinear, false, false, 0, shape.depth - 1);
    h.mem(i).add_fault(saf(static_cast<uint32_t>(last), 1));
  }
  h.mem(GroupSetup::kFirst).add_fault(saf(5, 2));

  const RunConfig config = make_config(h, kSrcUcode, setup.sel, write_read(), GroupSetup::kBudget);
  load_program(h, config);
  setup.want = predict(h, config);
  write_ok(h, Master::kApb, kInstSel, setup.sel);
  write_ok(h, Master::kApb, kToggleBudget, GroupSetup::kBudget);
  write_ok(h, Master::kApb, kMode, kSrcUcode);
  h.clock(40);
  return setup;
}

// One run to its end, with its pins and registers
struct Reference {
  uint64_t accepted = 0;
  uint64_t done = 0;
  RunEnd end;
  std::vector<std::vector<uint64_t>> accesses;
  std::vector<uint32_t> last_addr;
};

Reference reference_run(RunBench& bench, const GroupSetup& setup) {
  Harness& h = bench.h();
  arm(h, case_bound(100000));
  Reference ref;
  ref.accepted = bench.start_apb("reference run");
  check(bench.wait_end(), "reference run did not end");
  h.clock(300);
  ref.end = bench.read_end({GroupSetup::kFirst, GroupSetup::kMiddle, GroupSetup::kLast});
  ref.done = bench.trace().done_rises.empty() ? 0 : bench.trace().done_rises[0];
  ref.accesses = bench.trace().accesses;
  ref.last_addr = bench.trace().last_addr;
  check((ref.end.status & kStRunBits) == (kStReady | kStDone | kStFail), "reference run: STATUS 0x%08x",
        ref.end.status);
  check(ref.end.run_cycles == ref.done - ref.accepted, "reference run: RUN_CYCLES %u, done rose %llu cycles after START",
        ref.end.run_cycles, static_cast<unsigned long long>(ref.done - ref.accepted));
  check(ref.end.ra_status == kRaValid, "reference run: RA_STATUS 0x%x", ref.end.ra_status);
  for (const int i : {GroupSetup::kFirst, GroupSetup::kMiddle, GroupSetup::kLast}) {
    check(ref.end.fail_count[i] == setup.want.fail_count[i] && ref.end.fail_count[i] == 1,
          "reference run: FAIL_COUNT[%d] %u, model %u", i, ref.end.fail_count[i], setup.want.fail_count[i]);
    check(verdict_of(ref.end.verdicts, i) == kVerdictRepairable, "reference run: verdict of instance %d is %u", i,
          verdict_of(ref.end.verdicts, i));
    check(ref.accesses[i].size() == 2ull * h.shape(i).depth, "reference run: %zu accesses of instance %d",
          ref.accesses[i].size(), i);
  }
  for (const int i : {GroupSetup::kMiddle, GroupSetup::kLast}) {
    const InstShape& shape = h.shape(i);
    check(ref.last_addr[i] == element_address(shape, kLinear, false, false, 0, shape.depth - 1),
          "reference run: last access of instance %d at 0x%x", i, ref.last_addr[i]);
  }
  return ref;
}

// Cycles from a slot leaving the sequencer to its access on the instance's port
uint64_t slot_lag(RunBench& bench, int inst) {
  return bench.fabric + 6 - bench.h().shape(inst).read_lat;
}

struct Window {
  uint64_t last_slot = 0;   // last slot of the ending group, from START accepted
  uint64_t first_next = 0;  // first slot of the next group
};

Window group_window(RunBench& bench, const Reference& ref, int ending, int next) {
  Window w;
  w.last_slot = ref.accesses[ending].back() - slot_lag(bench, ending) - ref.accepted;
  w.first_next = next < 0 ? 0 : ref.accesses[next].front() - slot_lag(bench, next) - ref.accepted;
  return w;
}

// ABORT ACROSS A GROUP CHANGE

// The run has three groups, and an ABORT from one host is accepted in every cycle
// from the last slot of group {3} to two cycles past the first slot of group {6}.
// Slots up to the one that leaves the sequencer in the accepted cycle are issued and
// complete, none later. Group {2} keeps its verdict. Group {3} is sealed exactly when
// the ABORT is accepted in or after the cycle e in which its drain ends, and reads
// "not run" otherwise. Group {6} reads "not run" and has no compare, and
// RA_STATUS.valid stays 0.
//
// Groups {3} and {6} both end with one failing read in their last slot and nothing
// held, so their drains take equally long. The e of group {6} is two cycles before
// done of the plain run, which gives the e of group {3}.
void abort_group_change(Master via) {
  RunBench bench(via == Master::kApb ? 6111 : 6112);
  Harness& h = bench.h();
  const GroupSetup setup = setup_groups(bench);
  bench.calibrate();
  const Reference ref = reference_run(bench, setup);
  const Window w = group_window(bench, ref, GroupSetup::kMiddle, GroupSetup::kLast);
  const uint64_t switch_earliest = w.last_slot + bench.fabric + 11;
  const uint64_t drain = ref.done - ref.accepted - 2 - group_window(bench, ref, GroupSetup::kLast, -1).last_slot;
  const uint64_t drained = w.last_slot + drain;  // e of group {3}
  check(drained >= switch_earliest && w.first_next >= drained + 2,
        "group {3} drained at START + %llu, its last slot at START + %llu and the first of group {6} at START + %llu",
        static_cast<unsigned long long>(drained), static_cast<unsigned long long>(w.last_slot),
        static_cast<unsigned long long>(w.first_next));
  note("group {3} last slot at START + %llu, drained at START + %llu, group {6} first slot at START + %llu, done at "
       "START + %llu",
       static_cast<unsigned long long>(w.last_slot), static_cast<unsigned long long>(drained),
       static_cast<unsigned long long>(w.first_next), static_cast<unsigned long long>(ref.done - ref.accepted));
  const std::vector<int> insts = {GroupSetup::kFirst, GroupSetup::kMiddle, GroupSetup::kLast};

  std::string sealed_trail;
  std::string group_trail;
  bool cut_seen = false;  // a slot left the sequencer in the accepted cycle
  bool next_group_seen = false;
  for (uint64_t offset = w.last_slot - 1; offset <= w.first_next + 2; ++offset) {
    arm(h, case_bound(100000));
    std::string label = std::string(master_name(via)) + " ABORT at START + " + std::to_string(offset);
    if (via == Master::kTap) bench.tap_park(kCtrl, kAbort);
    const uint64_t accepted = bench.start_apb(label.c_str());
    const uint64_t aim = accepted + offset;
    bool aimed = false;
    RegResult tap;
    if (via == Master::kApb) {
      const size_t index = bench.apb_at(aim, apb_transfer(true, kCtrl, kAbort));
      aimed = index != SIZE_MAX && apb_ok(bench.apb_result(index));
    } else {
      aimed = bench.tap_fire(aim);
      tap = bench.tap_response();
      aimed = aimed && tap.ok();
    }
    check(aimed, "%s: ABORT not placed or refused", label.c_str());
    check(bench.wait_end(), "%s: run did not end", label.c_str());
    h.clock(300);
    const RunEnd end = bench.read_end(insts);
    const RunTrace& t = bench.trace();

    check((end.status & kStRunBits) == (kStReady | kStDone | kStFail | kStAborted), "%s: STATUS 0x%08x", label.c_str(),
          end.status);
    check(end.ra_status == 0, "%s: RA_STATUS 0x%x after the aborted run", label.c_str(), end.ra_status);
    const uint64_t done = t.done_rises.empty() ? 0 : t.done_rises[0];
    check(done != 0 && done <= accepted + (ref.done - ref.accepted), "%s: done at START + %lld, %llu without ABORT",
          label.c_str(), done ? static_cast<long long>(done - accepted) : -1ll,
          static_cast<unsigned long long>(ref.done - ref.accepted));
    check(end.run_cycles == done - accepted, "%s: RUN_CYCLES %u, done at START + %llu", label.c_str(), end.run_cycles,
          static_cast<unsigned long long>(done - accepted));

    // Slots issued up to the accepted cycle only
    for (const int i : insts) {
      const uint64_t lag = slot_lag(bench, i) + ref.accepted;
      const uint32_t want = accesses_before(ref.accesses[i], lag, offset + 1);
      check(t.accesses[i].size() == want, "%s: %zu accesses of instance %d, %u slots up to the accepted cycle",
            label.c_str(), t.accesses[i].size(), i, want);
      cut_seen |= want != accesses_before(ref.accesses[i], lag, offset);
    }
    const bool last_issued = offset >= w.last_slot;
    const uint32_t fail_middle = last_issued ? 1 : 0;
    check(end.fail_count[GroupSetup::kFirst] == 1 && end.fail_count[GroupSetup::kMiddle] == fail_middle &&
              end.fail_count[GroupSetup::kLast] == 0,
          "%s: FAIL_COUNT %u, %u, %u of instances 2, 3, 6, expected 1, %u, 0", label.c_str(),
          end.fail_count[GroupSetup::kFirst], end.fail_count[GroupSetup::kMiddle], end.fail_count[GroupSetup::kLast],
          fail_middle);
    const uint32_t inst_fail = (1u << GroupSetup::kFirst) | (fail_middle << GroupSetup::kMiddle);
    check(end.inst_fail == inst_fail, "%s: INST_FAIL 0x%x, expected 0x%x", label.c_str(), end.inst_fail, inst_fail);

    // Groups and verdicts
    const bool next_started = offset >= w.first_next;
    check(verdict_of(end.verdicts, GroupSetup::kFirst) == kVerdictRepairable, "%s: verdict of instance 2 is %u",
          label.c_str(), verdict_of(end.verdicts, GroupSetup::kFirst));
    check(verdict_of(end.verdicts, GroupSetup::kLast) == kVerdictNotRun, "%s: verdict of instance 6 is %u",
          label.c_str(), verdict_of(end.verdicts, GroupSetup::kLast));
    const uint32_t middle = verdict_of(end.verdicts, GroupSetup::kMiddle);
    const bool sealed = middle == kVerdictRepairable;
    const uint32_t want_middle = offset >= drained ? kVerdictRepairable : kVerdictNotRun;
    check(middle == want_middle, "%s: verdict of instance 3 is %u, expected %u with group {3} drained at START + %llu",
          label.c_str(), middle, want_middle, static_cast<unsigned long long>(drained));
    const bool in_next = end.group == (1u << GroupSetup::kLast);
    check(in_next || end.group == (1u << GroupSetup::kMiddle), "%s: GROUP 0x%x", label.c_str(), end.group);
    check(!in_next || offset > switch_earliest, "%s: GROUP shows {6} before the earliest group change",
          label.c_str());
    check(!next_started || in_next, "%s: GROUP 0x%x after group {6} issued slots", label.c_str(), end.group);
    check(!next_group_seen || in_next, "%s: GROUP back at {3} after a later group change", label.c_str());
    next_group_seen |= in_next;
    sealed_trail += sealed ? 's' : '.';
    group_trail += in_next ? '6' : '3';
  }
  check(cut_seen, "%s ABORT: no slot left the sequencer in an accepted cycle", master_name(via));
  note("%s ABORT from START + %llu: group {3} sealed %s, GROUP %s", master_name(via),
       static_cast<unsigned long long>(w.last_slot - 1), sealed_trail.c_str(), group_trail.c_str());

  // A later run is a plain run again
  const Reference again = reference_run(bench, setup);
  check(again.end.run_cycles == ref.end.run_cycles, "run after the sweep: RUN_CYCLES %u, first run %u",
        again.end.run_cycles, ref.end.run_cycles);
}

void test_abort_group_change_apb() { abort_group_change(Master::kApb); }
void test_abort_group_change_tap() { abort_group_change(Master::kTap); }

// ABORT ACROSS THE END OF THE LAST GROUP

// APB ABORT accepted in every cycle from the last slot of group {6} to two cycles
// after done rises. An ABORT performed before the done cycle ends the run aborted,
// no later than a plain run, with RA_STATUS.valid at 0. Group {6} reads its verdict
// when the ABORT was accepted in or after the cycle e in which its drain ends, two
// cycles before done of the plain run, and "not run" otherwise. An ABORT performed
// in the done cycle or later has no effect, and the analysis becomes valid with
// every verdict repairable.
void test_abort_run_end() {
  RunBench bench(6113);
  Harness& h = bench.h();
  const GroupSetup setup = setup_groups(bench);
  bench.calibrate();
  const Reference ref = reference_run(bench, setup);
  const Window w = group_window(bench, ref, GroupSetup::kLast, -1);
  const uint64_t run_cycles = ref.done - ref.accepted;
  note("group {6} last slot at START + %llu, done at START + %llu", static_cast<unsigned long long>(w.last_slot),
       static_cast<unsigned long long>(run_cycles));
  const std::vector<int> insts = {GroupSetup::kFirst, GroupSetup::kMiddle, GroupSetup::kLast};

  const uint64_t drained = run_cycles - 2;  // e of group {6}
  std::string trail;
  bool cut_seen = false;  // a slot left the sequencer in the accepted cycle
  for (uint64_t offset = w.last_slot - 1; offset <= run_cycles + 2; ++offset) {
    arm(h, case_bound(100000));
    const std::string label = "APB ABORT at START + " + std::to_string(offset);
    write_ok(h, Master::kApb, kIrqStatus, 0xF);
    const uint64_t accepted = bench.start_apb(label.c_str());
    const size_t index = bench.apb_at(accepted + offset, apb_transfer(true, kCtrl, kAbort));
    check(index != SIZE_MAX && apb_ok(bench.apb_result(index)), "%s: ABORT not placed or refused", label.c_str());
    check(bench.wait_end(), "%s: run did not end", label.c_str());
    h.clock(300);
    const RunEnd end = bench.read_end(insts);
    const RunTrace& t = bench.trace();
    const uint64_t done = t.done_rises.empty() ? 0 : t.done_rises[0] - accepted;

    // Performed in cycle offset - 1, which must come before done
    const bool aborted = offset - 1 < run_cycles;
    const uint32_t want_status = kStReady | kStDone | kStFail | (aborted ? kStAborted : 0u);
    check((end.status & kStRunBits) == want_status, "%s: STATUS 0x%08x, expected 0x%08x", label.c_str(), end.status,
          want_status);
    check(end.run_cycles == done, "%s: RUN_CYCLES %u, done at START + %llu", label.c_str(), end.run_cycles,
          static_cast<unsigned long long>(done));
    check((end.irq & (kIrqDone | kIrqError)) == kIrqDone, "%s: IRQ_STATUS 0x%x", label.c_str(), end.irq);
    const uint64_t lag = slot_lag(bench, GroupSetup::kLast) + ref.accepted;
    const uint32_t want_last = accesses_before(ref.accesses[GroupSetup::kLast], lag, offset + 1);
    check(t.accesses[GroupSetup::kLast].size() == want_last,
          "%s: %zu accesses of instance 6, %u slots up to the accepted cycle", label.c_str(),
          t.accesses[GroupSetup::kLast].size(), want_last);
    cut_seen |= want_last != accesses_before(ref.accesses[GroupSetup::kLast], lag, offset);
    const bool last_issued = offset >= w.last_slot;
    check(done != 0 && (aborted ? done <= run_cycles : done == run_cycles), "%s: done at START + %llu, %llu without ABORT",
          label.c_str(), static_cast<unsigned long long>(done), static_cast<unsigned long long>(run_cycles));
    check(end.fail_count[GroupSetup::kLast] == (last_issued ? 1u : 0u), "%s: FAIL_COUNT[6] %u", label.c_str(),
          end.fail_count[GroupSetup::kLast]);

    const uint32_t last = verdict_of(end.verdicts, GroupSetup::kLast);
    check(verdict_of(end.verdicts, GroupSetup::kFirst) == kVerdictRepairable &&
              verdict_of(end.verdicts, GroupSetup::kMiddle) == kVerdictRepairable,
          "%s: verdicts 0x%08x, instances 2 and 3 must read repairable", label.c_str(), end.verdicts);
    const uint32_t want_verdict = offset >= drained ? kVerdictRepairable : kVerdictNotRun;
    check(last == want_verdict, "%s: verdict of instance 6 is %u, expected %u with group {6} drained at START + %llu",
          label.c_str(), last, want_verdict, static_cast<unsigned long long>(drained));
    check(end.ra_status == (aborted ? 0u : kRaValid), "%s: RA_STATUS 0x%x after the %s run", label.c_str(),
          end.ra_status, aborted ? "aborted" : "complete");
    const bool sealed = last == kVerdictRepairable;
    trail += aborted ? (sealed ? 's' : '.') : 'c';
  }
  check(cut_seen, "APB ABORT: no slot left the sequencer in an accepted cycle");
  note("APB ABORT from START + %llu: %s (. not sealed, s sealed, c complete)",
       static_cast<unsigned long long>(w.last_slot - 1), trail.c_str());
}

// START FROM THE OTHER HOST AROUND DONE

// A run started by one host, and a START from the other host accepted, or refused,
// in every cycle from five before done to five after. A START performed before the
// done cycle is refused, and one performed in it or later is accepted. The first
// run keeps its RUN_CYCLES, and the second runs every group with the same
// RUN_CYCLES and counts.
void start_around_done(Master second) {
  RunBench bench(second == Master::kTap ? 6114 : 6115);
  Harness& h = bench.h();
  const GroupSetup setup = setup_groups(bench);
  bench.calibrate();
  const Reference ref = reference_run(bench, setup);
  const uint64_t run_cycles = ref.done - ref.accepted;
  const std::vector<int> insts = {GroupSetup::kFirst, GroupSetup::kMiddle, GroupSetup::kLast};

  std::string trail;
  for (int64_t offset = -5; offset <= 5; ++offset) {
    arm(h, case_bound(200000));
    const std::string label = std::string(master_name(second)) + " START performed at done " +
                              (offset - 1 < 0 ? "- " : "+ ") + std::to_string(std::llabs(offset - 1));
    uint64_t first = 0;
    if (second == Master::kTap) {
      bench.tap_park(kCtrl, kStart);
      first = bench.start_apb(label.c_str());
    } else {
      bench.tap_park(kCtrl, kStart);
      h.clock(20);
      bench.trace().clear(h.num_inst());
      bench.tap_fire(h.cycle() + 200);
      check(bench.tap_response().ok(), "%s: first START over the TAP refused", label.c_str());
      first = bench.trace().busy_rises.empty() ? 0 : bench.trace().busy_rises[0];
    }
    const uint64_t aim = first + run_cycles + static_cast<uint64_t>(offset);
    bool accepted = false;
    bool placed = false;
    if (second == Master::kTap) {
      bench.tap_park(kCtrl, kStart);
      placed = bench.tap_fire(aim);
      const RegResult response = bench.tap_response();
      accepted = response.ok();
      check(accepted || refused(response), "%s: TAP response %s", label.c_str(), response_text(response).c_str());
    } else {
      const size_t index = bench.apb_at(aim, apb_transfer(true, kCtrl, kStart));
      placed = index != SIZE_MAX;
      if (placed) {
        const ApbBfm::Transfer t = bench.apb_result(index);
        accepted = apb_ok(t);
        check(accepted || apb_refused(t), "%s: APB transfer not completed", label.c_str());
      }
    }
    check(placed, "%s: START not placed", label.c_str());
    const bool want_accepted = offset - 1 >= 0;
    check(accepted == want_accepted, "%s: START %s", label.c_str(), accepted ? "accepted" : "refused");
    check(bench.wait_end(), "%s: run did not end", label.c_str());
    h.clock(300);
    const RunTrace& t = bench.trace();
    check(!t.done_rises.empty() && t.done_rises[0] == first + run_cycles, "%s: first run done at START + %lld",
          label.c_str(), t.done_rises.empty() ? -1ll : static_cast<long long>(t.done_rises[0] - first));
    const RunEnd end = bench.read_end(insts);
    check((end.status & kStRunBits) == (kStReady | kStDone | kStFail) && end.ra_status == kRaValid,
          "%s: STATUS 0x%08x, RA_STATUS 0x%x", label.c_str(), end.status, end.ra_status);
    check(end.run_cycles == run_cycles, "%s: RUN_CYCLES %u, %llu without the second START", label.c_str(),
          end.run_cycles, static_cast<unsigned long long>(run_cycles));
    check(t.busy_rises.size() == (accepted ? 2u : 1u), "%s: o_busy rose %zu times", label.c_str(),
          t.busy_rises.size());
    if (accepted && t.busy_rises.size() == 2) {
      check(t.busy_rises[1] == aim, "%s: second START accepted at done + %lld, aimed at done + %lld", label.c_str(),
            static_cast<long long>(t.busy_rises[1]) - static_cast<long long>(first + run_cycles),
            static_cast<long long>(offset));
      check(t.done_rises.size() == 2 && t.done_rises[1] == aim + run_cycles, "%s: second run done %lld cycles after its START",
            label.c_str(), t.done_rises.size() == 2 ? static_cast<long long>(t.done_rises[1] - aim) : -1ll);
    }
    for (const int i : insts) {
      const size_t want = (accepted ? 2u : 1u) * ref.accesses[i].size();
      check(t.accesses[i].size() == want, "%s: %zu accesses of instance %d, expected %zu", label.c_str(),
            t.accesses[i].size(), i, want);
      check(end.fail_count[i] == 1, "%s: FAIL_COUNT[%d] %u", label.c_str(), i, end.fail_count[i]);
      check(verdict_of(end.verdicts, i) == kVerdictRepairable, "%s: verdict of instance %d is %u", label.c_str(), i,
            verdict_of(end.verdicts, i));
    }
    trail += accepted ? 'a' : 'r';
  }
  note("%s START at done - 5 to done + 5 (accepted cycle): %s (r refused, a accepted)", master_name(second),
       trail.c_str());
}

void test_tap_start_around_done() { start_around_done(Master::kTap); }
void test_apb_start_around_done() { start_around_done(Master::kApb); }

// ROM TEST AT DONE

// MISR of ROM 0 over its whole contents
uint32_t rom_signature(Harness& h, uint32_t poly) {
  const RomShape& shape = h.rom_shape(0);
  const DataWord mask = DataWord::ones(static_cast<int>(shape.width));
  uint32_t misr = 0xFFFFFFFFu;
  for (uint32_t a = 0; a < shape.depth; ++a) {
    const DataWord word = h.rom_read(0, a) & mask;
    uint32_t folded = 0;
    for (int k = 0; k < 5; ++k) folded ^= static_cast<uint32_t>(word.w[(32 * k) / 64] >> ((32 * k) % 64));
    misr = ((misr << 1) ^ ((misr >> 31) ? poly : 0u)) ^ folded;
  }
  return misr;
}

struct RomRun {
  uint64_t accepted = 0;
  uint64_t done = 0;
  uint32_t status = 0;
  uint32_t rom_status = 0;
  uint32_t signature = 0;
  uint32_t run_cycles = 0;
};

// A ROM run of ROM 0 with one of two MISR constants, so that the signature of
// every run differs from the one before. The caller keeps the signature that
// ROM_SIG[0] holds.
class RomBench {
 public:
  explicit RomBench(RunBench& bench) : bench_(bench) {
    Harness& h = bench.h();
    check(h.num_rom() >= 1, "no ROM in the build");
    for (int k = 0; k < 2; ++k) signatures_[k] = rom_signature(h, kPolys[k]);
    check(signatures_[0] != signatures_[1], "both MISR constants give the signature 0x%08x", signatures_[0]);
    write_ok(h, Master::kApb, kRomSel, 1);
    write_ok(h, Master::kApb, kMode, kSrcRom);
  }

  // The other constant, and ROM_EXP[0] right or wrong for it
  void prepare(bool matching) {
    Harness& h = bench_.h();
    next_ ^= 1;
    write_ok(h, Master::kApb, kMisrPoly, kPolys[next_]);
    write_ok(h, Master::kApb, kRomExp, matching ? signatures_[next_] : ~signatures_[next_]);
  }

  uint32_t signature() const { return signatures_[next_]; }
  uint32_t kept = 0;  // ROM_SIG[0] now, 0 after reset

 private:
  static constexpr std::array<uint32_t, 2> kPolys = {0x04C11DB7u, 0x1EDC6F41u};
  RunBench& bench_;
  std::array<uint32_t, 2> signatures_{};
  int next_ = 1;
};

// A ROM run with the right and with a wrong expected value, each ended normally: the
// pins of the sweep timing, then ROM_STATUS, ROM_SIG[0] and STATUS read in every
// cycle from three before done to two after, each from a run of its own. A read
// performed before the done cycle sees the run busy, ROM_STATUS 0 and the signature
// of the run before, and one performed in it or later sees the new values.
void test_rom_done() {
  RunBench bench(6116);
  Harness& h = bench.h();
  write_ok(h, Master::kApb, kInstSel, 1);
  write_ok(h, Master::kApb, kMode, kSrcUcode);
  check(!h.load_ucode({pause(20000), end()}), "microcode load refused");
  bench.calibrate();
  RomBench rom(bench);
  const uint32_t depth = h.rom_shape(0).depth;
  const uint64_t run_cycles = depth + bench.fabric + 15;

  for (const bool matching : {true, false}) {
    const uint32_t want_rom = 1u | (matching ? 0u : 0x100u);
    const uint32_t want_status = kStReady | kStDone | (matching ? 0u : kStFail);
    const char* kind = matching ? "matching ROM_EXP" : "wrong ROM_EXP";

    // Pins of a full run
    arm(h, case_bound(100000));
    rom.prepare(matching);
    const uint64_t accepted = bench.start_apb(kind);
    check(bench.wait_end(), "%s: ROM run did not end", kind);
    h.clock(10);
    const RunTrace& t = bench.trace();
    const uint64_t done = t.done_rises.empty() ? 0 : t.done_rises[0];
    check(done - accepted == run_cycles, "%s: done %llu cycles after START, RUN_CYCLES must be %llu", kind,
          static_cast<unsigned long long>(done - accepted), static_cast<unsigned long long>(run_cycles));
    check(t.rom_mode_rises.size() == 1 && t.rom_mode_rises[0] == accepted + 2, "%s: o_rom_test_mode rose at START + %lld",
          kind, t.rom_mode_rises.empty() ? -1ll : static_cast<long long>(t.rom_mode_rises[0] - accepted));
    check(t.rom_mode_falls.size() == 1 && t.rom_mode_falls[0] == done + 1, "%s: o_rom_test_mode fell at done + %lld",
          kind, t.rom_mode_falls.empty() ? -1ll : static_cast<long long>(t.rom_mode_falls[0] - done));
    bool in_order = t.rom_reads.size() == depth;
    for (size_t a = 0; in_order && a < t.rom_reads.size(); ++a) {
      in_order = t.rom_reads[a].second == a && t.rom_reads[a].first == accepted + bench.fabric + 4 + a;
    }
    check(in_order, "%s: %zu ROM reads, not one per cycle from START + %u", kind, t.rom_reads.size(),
          bench.fabric + 4);
    const uint32_t run_reg = read_ok(h, Master::kApb, kRunCycles);
    const uint32_t status = read_ok(h, Master::kApb, kStatus);
    const uint32_t rom_status = read_ok(h, Master::kApb, kRomStatus);
    const uint32_t signature = read_ok(h, Master::kApb, kRomSig);
    check(run_reg == run_cycles, "%s: RUN_CYCLES %u, %llu", kind, run_reg, static_cast<unsigned long long>(run_cycles));
    check((status & kStRunBits) == want_status && (status & kStRaValid) == 0, "%s: STATUS 0x%08x", kind, status);
    check(read_ok(h, Master::kApb, kRaStatus) == 0 && read_ok(h, Master::kApb, kRaVerdictLo) == kAllNotRun,
          "%s: RA_STATUS or RA_VERDICT_LO not at 0 and \"not run\" after a ROM run", kind);
    check(rom_status == want_rom, "%s: ROM_STATUS 0x%x, expected 0x%x", kind, rom_status, want_rom);
    check(signature == rom.signature(), "%s: ROM_SIG[0] 0x%08x, model 0x%08x", kind, signature, rom.signature());
    rom.kept = rom.signature();

    // Reads around done
    struct Probe {
      uint32_t addr;
      const char* name;
    };
    for (const Probe& probe : {Probe{kRomStatus, "ROM_STATUS"}, Probe{kRomSig, "ROM_SIG[0]"}, Probe{kStatus, "STATUS"}}) {
      std::string trail;
      for (int64_t offset = -3; offset <= 2; ++offset) {
        arm(h, case_bound(100000));
        rom.prepare(matching);
        const uint64_t start = bench.start_apb(kind);
        const size_t index = bench.apb_at(start + run_cycles + static_cast<uint64_t>(offset),
                                          apb_transfer(false, probe.addr));
        check(index != SIZE_MAX, "%s: read of %s not placed", kind, probe.name);
        if (index == SIZE_MAX) continue;
        const ApbBfm::Transfer read = bench.apb_result(index);
        check(bench.wait_end(), "%s: ROM run did not end", kind);
        check(apb_ok(read), "%s: read of %s refused", kind, probe.name);
        const bool after = offset >= 0;
        uint32_t want = 0;
        bool good = false;
        if (probe.addr == kRomStatus) {
          want = after ? want_rom : 0u;
          good = read.rdata == want;
        } else if (probe.addr == kRomSig) {
          want = after ? rom.signature() : rom.kept;
          good = read.rdata == want;
        } else {
          want = after ? want_status : (kStReady | kStBusy);
          good = (read.rdata & kStRunBits) == want;
        }
        check(good, "%s: %s performed at done %+lld reads 0x%08x, expected 0x%08x", kind, probe.name,
              static_cast<long long>(offset), read.rdata, want);
        trail += good ? (after ? 'n' : 'o') : 'x';
        rom.kept = rom.signature();
      }
      note("%s: %s at done - 3 to done + 2: %s (o before done, n after, x wrong)", kind, probe.name, trail.c_str());
    }
  }
}

// ABORT over the last reads of a ROM run, accepted in every cycle from 14 before the
// read of the last address to two after done. An ABORT one cycle earlier presents
// one read less. The ROM counts as swept exactly when its last address was read,
// with its signature and differ bit, and otherwise keeps ROM_STATUS 0 and its old
// signature. An ABORT performed in the done cycle or later has no effect.
void test_rom_abort_end() {
  RunBench bench(6117);
  Harness& h = bench.h();
  write_ok(h, Master::kApb, kInstSel, 1);
  write_ok(h, Master::kApb, kMode, kSrcUcode);
  check(!h.load_ucode({pause(20000), end()}), "microcode load refused");
  bench.calibrate();
  RomBench rom(bench);
  const uint32_t depth = h.rom_shape(0).depth;
  const uint64_t run_cycles = depth + bench.fabric + 15;
  const uint64_t last_read = bench.fabric + 4 + depth - 1;

  std::string trail;
  int64_t lead = INT64_MIN;  // ABORT offset less the reads presented, the same in every cut run
  for (uint64_t offset = last_read - 14; offset <= run_cycles + 2; ++offset) {
    arm(h, case_bound(100000));
    const std::string label = "ROM run, ABORT at START + " + std::to_string(offset);
    rom.prepare(false);
    const uint64_t accepted = bench.start_apb(label.c_str());
    const size_t index = bench.apb_at(accepted + offset, apb_transfer(true, kCtrl, kAbort));
    check(index != SIZE_MAX && apb_ok(bench.apb_result(index)), "%s: ABORT not placed or refused", label.c_str());
    check(bench.wait_end(), "%s: run did not end", label.c_str());
    h.clock(10);
    const RunTrace& t = bench.trace();
    const uint64_t done = t.done_rises.empty() ? 0 : t.done_rises[0];
    const size_t reads = t.rom_reads.size();
    const bool swept = reads > 0 && t.rom_reads.back().second == depth - 1;
    const bool aborted = offset - 1 < run_cycles;
    bool prefix = true;
    for (size_t a = 0; prefix && a < reads; ++a) {
      prefix = t.rom_reads[a].second == a && t.rom_reads[a].first == accepted + bench.fabric + 4 + a;
    }
    check(prefix, "%s: the %zu ROM reads are not addresses 0 up, one per cycle", label.c_str(), reads);
    if (reads < depth) {
      const int64_t seen = static_cast<int64_t>(offset) - static_cast<int64_t>(reads);
      check(lead == INT64_MIN || seen == lead, "%s: %zu reads, %lld for the ABORT of the run before", label.c_str(),
            reads, static_cast<long long>(offset) - 1 - lead);
      lead = seen;
    }
    check(done == accepted + run_cycles || (aborted && done < accepted + run_cycles),
          "%s: done at START + %lld", label.c_str(), static_cast<long long>(done - accepted));
    check(t.rom_mode_falls.size() == 1 && t.rom_mode_falls[0] == done + 1, "%s: o_rom_test_mode fell at done + %lld",
          label.c_str(), t.rom_mode_falls.empty() ? -1ll : static_cast<long long>(t.rom_mode_falls[0] - done));

    const uint32_t status = read_ok(h, Master::kApb, kStatus);
    const uint32_t rom_status = read_ok(h, Master::kApb, kRomStatus);
    const uint32_t signature = read_ok(h, Master::kApb, kRomSig);
    const uint32_t run_reg = read_ok(h, Master::kApb, kRunCycles);
    const uint32_t want_rom = swept ? 0x101u : 0u;
    const uint32_t want_status = kStReady | kStDone | (swept ? kStFail : 0u) | (aborted ? kStAborted : 0u);
    check((status & kStRunBits) == want_status, "%s: STATUS 0x%08x, expected 0x%08x", label.c_str(), status,
          want_status);
    check(rom_status == want_rom, "%s: ROM_STATUS 0x%x, expected 0x%x with %zu reads", label.c_str(), rom_status,
          want_rom, reads);
    const uint32_t want_sig = swept ? rom.signature() : rom.kept;
    check(signature == want_sig, "%s: ROM_SIG[0] 0x%08x, expected 0x%08x", label.c_str(), signature, want_sig);
    check(run_reg == done - accepted, "%s: RUN_CYCLES %u, done at START + %llu", label.c_str(), run_reg,
          static_cast<unsigned long long>(done - accepted));
    if (swept) rom.kept = rom.signature();
    trail += aborted ? (swept ? 's' : '.') : 'c';
  }
  note("ABORT from START + %llu: %s (. cut, s swept and aborted, c complete)",
       static_cast<unsigned long long>(last_read - 14), trail.c_str());
}

// RUNS WITHOUT AN INSTANCE

// START with INST_SEL = 0 ends at once with error 6 and aborted 0, and raises
// RA_STATUS.valid with every verdict "not run". A TAP START meets an APB ABORT aimed
// from R - 2 cycles after it to two cycles after done, and none of them changes the
// outcome. The same holds with MODE.retest, which captures and applies nothing, and
// for a ROM run with ROM_SEL = 0, which leaves the ROM registers as they were.
void test_no_instance() {
  RunBench bench(6118);
  Harness& h = bench.h();
  write_ok(h, Master::kApb, kInstSel, 1);
  write_ok(h, Master::kApb, kMode, kSrcUcode);
  check(!h.load_ucode({pause(20000), end()}), "microcode load refused");
  bench.calibrate();
  write_ok(h, Master::kApb, kInstSel, 0);
  write_ok(h, Master::kApb, kMode, kMarchCm);
  h.clock(20);
  const uint32_t want_status = kStReady | kStDone | kStError | (6u << 8);

  auto check_end = [&](const std::string& label, uint64_t accepted) {
    const RunTrace& t = bench.trace();
    const RunEnd end = bench.read_end({});
    check((end.status & kStRunBits) == want_status, "%s: STATUS 0x%08x, expected 0x%08x", label.c_str(), end.status,
          want_status);
    check(end.ra_status == kRaValid && end.verdicts == kAllNotRun, "%s: RA_STATUS 0x%x, RA_VERDICT_LO 0x%08x",
          label.c_str(), end.ra_status, end.verdicts);
    check((end.irq & (kIrqDone | kIrqError)) == (kIrqDone | kIrqError), "%s: IRQ_STATUS 0x%x", label.c_str(), end.irq);
    check(end.inst_fail == 0, "%s: INST_FAIL 0x%x", label.c_str(), end.inst_fail);
    const uint64_t done = t.done_rises.empty() ? 0 : t.done_rises[0];
    check(done > accepted && end.run_cycles == done - accepted, "%s: RUN_CYCLES %u, done at START + %lld",
          label.c_str(), end.run_cycles, static_cast<long long>(done - accepted));
    size_t accesses = 0;
    for (const std::vector<uint64_t>& cycles : t.accesses) accesses += cycles.size();
    check(accesses == 0 && t.test_mode == 0, "%s: %zu memory accesses, o_test_mode 0x%x", label.c_str(), accesses,
          t.test_mode);
    return done - accepted;
  };

  arm(h, case_bound(100000));
  write_ok(h, Master::kApb, kIrqStatus, 0xF);
  const uint64_t first = bench.start_apb("INST_SEL 0");
  check(bench.wait_end(), "INST_SEL 0: run did not end");
  h.clock(20);
  const uint64_t run_cycles = check_end("INST_SEL 0", first);
  note("INST_SEL 0: done %llu cycles after START", static_cast<unsigned long long>(run_cycles));

  // TAP START, APB ABORT
  std::string trail;
  for (int64_t offset = static_cast<int64_t>(bench.R) - 2; offset <= static_cast<int64_t>(run_cycles) + 2; ++offset) {
    arm(h, case_bound(100000));
    const std::string label = "INST_SEL 0, APB ABORT aimed at START + " + std::to_string(offset);
    write_ok(h, Master::kApb, kIrqStatus, 0xF);
    bench.tap_park(kCtrl, kStart);
    h.clock(20);
    bench.trace().clear(h.num_inst());
    const uint64_t aim = h.cycle() + 200;
    check(bench.tap_fire(aim), "%s: TAP START not placed", label.c_str());
    const size_t index = bench.apb_at(aim + static_cast<uint64_t>(offset), apb_transfer(true, kCtrl, kAbort));
    check(index != SIZE_MAX, "%s: ABORT not placed", label.c_str());
    if (index == SIZE_MAX) continue;
    const ApbBfm::Transfer abort = bench.apb_result(index);
    const RegResult start = bench.tap_response();
    check(start.ok() && apb_ok(abort), "%s: TAP START %s, APB ABORT %s", label.c_str(), response_text(start).c_str(),
          abort.slverr ? "PSLVERR" : "ok");
    check(bench.wait_end(), "%s: run did not end", label.c_str());
    h.clock(20);
    const RunTrace& t = bench.trace();
    const uint64_t accepted = t.busy_rises.empty() ? 0 : t.busy_rises[0];
    check(accepted == aim, "%s: TAP START accepted at %lld, aimed at %llu", label.c_str(),
          static_cast<long long>(accepted), static_cast<unsigned long long>(aim));
    const int64_t landed = static_cast<int64_t>(bench.apb_accepted_at(abort)) - static_cast<int64_t>(accepted);
    check(check_end(label, accepted) == run_cycles, "%s: another RUN_CYCLES than the first run", label.c_str());
    trail += std::to_string(landed) + " ";
  }
  note("APB ABORT accepted at START + %s", trail.c_str());

  // Repair and retest
  arm(h, case_bound(100000));
  const uint32_t chain = read_ok(h, Master::kApb, kChainStatus);
  const auto repair = h.dut().o_mem_repair;
  write_ok(h, Master::kApb, kMode, kMarchCm | (1u << 16));
  write_ok(h, Master::kApb, kIrqStatus, 0xF);
  const uint64_t retest = bench.start_apb("INST_SEL 0 with MODE.retest");
  check(bench.wait_end(), "INST_SEL 0 with MODE.retest: run did not end");
  h.clock(40);
  check_end("INST_SEL 0 with MODE.retest", retest);
  check(read_ok(h, Master::kApb, kChainStatus) == chain, "INST_SEL 0 with MODE.retest: CHAIN_STATUS changed");
  check(wide_equal(h.dut().o_mem_repair, repair), "INST_SEL 0 with MODE.retest: o_mem_repair changed");

  // ROM run with ROM_SEL = 0
  arm(h, case_bound(100000));
  RomBench rom(bench);
  rom.prepare(true);
  bench.start_apb("ROM run");
  check(bench.wait_end(), "ROM run did not end");
  const uint32_t signature = read_ok(h, Master::kApb, kRomSig);
  check(signature == rom.signature(), "ROM run: ROM_SIG[0] 0x%08x, model 0x%08x", signature, rom.signature());
  write_ok(h, Master::kApb, kRomSel, 0);
  rom.prepare(true);
  bench.start_apb("ROM_SEL 0");
  check(bench.wait_end(), "ROM_SEL 0: run did not end");
  h.clock(20);
  const uint32_t status = read_ok(h, Master::kApb, kStatus);
  check((status & kStRunBits) == want_status, "ROM_SEL 0: STATUS 0x%08x, expected 0x%08x", status, want_status);
  check(read_ok(h, Master::kApb, kRomStatus) == 0, "ROM_SEL 0: ROM_STATUS not 0");
  check(read_ok(h, Master::kApb, kRomSig) == signature, "ROM_SEL 0: ROM_SIG[0] changed");
  check(bench.trace().rom_reads.empty() && bench.trace().rom_mode_rises.empty(),
        "ROM_SEL 0: %zu ROM reads, o_rom_test_mode rose %zu times", bench.trace().rom_reads.size(),
        bench.trace().rom_mode_rises.size());
}

}  // namespace

// SUITE

int main(int argc, char** argv) {
  Arguments arguments(argc, argv);
  const std::vector<Case> cases = {
      {"garbage_march_timing", test_garbage_march_timing},
      {"count_read_during_pops", test_count_read_during_pops},
      {"tap_load_apb_start", test_tap_load_apb_start},
      {"abort_after_start_counts", test_abort_after_start_counts},
      {"tck_still_core_reset", test_tck_still_core_reset},
      {"trst_tck_still_shift_dr", test_trst_tck_still_shift_dr},
      {"abort_group_change_apb", test_abort_group_change_apb},
      {"abort_group_change_tap", test_abort_group_change_tap},
      {"abort_run_end", test_abort_run_end},
      {"tap_start_around_done", test_tap_start_around_done},
      {"apb_start_around_done", test_apb_start_around_done},
      {"rom_done", test_rom_done},
      {"rom_abort_end", test_rom_abort_end},
      {"no_instance", test_no_instance},
  };
  CaseHooks hooks;
  hooks.before = [] { harness_assertions = 0; };
  hooks.after = [] {
    check(harness_assertions == 0, "%llu assertion errors", static_cast<unsigned long long>(harness_assertions));
  };
  return run_selected(arguments.names(), cases, {}, hooks);
}

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "cmb_fuse_image.h"
#include "cmb_harness.h"
#include "cmb_ra_model.h"
#include "cmb_ref_model.h"
#include "cmb_repair_common.h"
#include "cmb_test_common.h"

using namespace cmb;
using namespace cmb::test;

namespace {

// FIELDS
constexpr uint32_t kFsLoadBits = 0xFFCu;  // bits 2 to 11, kept by i_rst_n

constexpr uint32_t kStepBudgetReset = 0x00100000;

// FUSE IMAGES
fuse::Image random_image(Harness& h, int segments, uint64_t seed) {
  fuse::Image image;
  uint64_t rng = seed;
  for (int s = 0; s < segments; ++s) image.append(random_segment(h, rng));
  return image;
}

uint32_t ones_in(const std::vector<uint32_t>& data) {
  uint32_t count = 0;
  for (const uint32_t word : data) count += __builtin_popcountll(fuse::encode(word));
  return count;
}

// BENCH
// A default-build harness with a watchdog, assertion counting, and a record of
// repair changes, o_done rises, the last o_busy rise and test-mode accesses.
struct RepairChange {
  uint64_t cycle = 0;
  uint32_t instances = 0;
  uint64_t last_access = 0;  // last test-mode memory access seen before the change
};

class Bench {
 public:
  Bench(uint64_t seed, uint64_t watchdog_cycles) : h(std::make_unique<Harness>(seed)) {
    Harness& harness = *h;
    watchdog_ = watchdog_cycles;
    for (int i = 0; i < harness.num_inst(); ++i) {
      spares.push_back({harness.shape(i).spare_rows, harness.shape(i).spare_cols});
    }
    last_.resize(harness.num_inst());
    windows.resize(harness.num_inst());
    add_watchdog(harness, &watchdog_);
    harness.add_monitor([this](Harness& edge) {
      uint32_t changed = 0;
      bool test_mode = false;
      for (int i = 0; i < edge.num_inst(); ++i) {
        const MemPort& port = edge.mem_port(i);
        if (!(port.repair == last_[i])) changed |= 1u << i;
        last_[i] = port.repair;
        if (port.test_mode && port.ce) {
          last_access = edge.cycle();
          auto& spans = windows[i];
          if (spans.empty() || edge.cycle() > spans.back().second + kWindowGap) {
            spans.push_back({edge.cycle(), edge.cycle()});
          } else {
            spans.back().second = edge.cycle();
          }
        }
        test_mode |= port.test_mode;
      }
      if (test_mode) test_mode_cycles++;
      if (changed) changes.push_back({edge.cycle(), changed, last_access});
      if (edge.busy() && !busy_last_) {
        busy_rise = edge.cycle();
        busy_rises++;
      }
      busy_last_ = edge.busy();
      if (edge.done() && !done_last_) done_rises++;
      done_last_ = edge.done();
      if (edge.repair_valid() != valid_last_) valid_edges++;
      valid_last_ = edge.repair_valid();
    });
    harness.clock(4);
    fuse().clear();
    fuse().sense_cycles = kFuseSenseReset;
    fuse().pulse_cycles = kFusePulseReset;
    harness.reset_all();
    wait_fuse_idle();
    assertions_ = harness.assertion_errors();
    if (assertions_) {
      note("%llu assertion errors in the first reset from random state", (unsigned long long)assertions_);
    }
    changes.clear();
    valid_edges = 0;
  }

  ~Bench() {
    case_cycles = h->cycle();
    const uint64_t errors = h->assertion_errors() - assertions_;
    if (current && errors) check(false, "%llu assertion errors", (unsigned long long)errors);
    if (current && fuse().violations) {
      check(false, "%llu fuse port violations, first: %s", (unsigned long long)fuse().violations,
            fuse().violation_log.empty() ? "-" : fuse().violation_log.front().c_str());
    }
  }

  std::unique_ptr<Harness> h;
  std::vector<fuse::InstSpares> spares;
  std::vector<RepairChange> changes;
  uint64_t done_rises = 0;
  uint64_t busy_rise = 0;
  uint64_t busy_rises = 0;
  uint64_t last_access = 0;
  uint64_t test_mode_cycles = 0;
  uint64_t valid_edges = 0;

  // Test-mode access windows of each instance since the last START, a gap of more
  // than kWindowGap cycles opens a new window
  static constexpr uint64_t kWindowGap = 64;
  std::vector<std::vector<std::pair<uint64_t, uint64_t>>> windows;

  FuseBfm& fuse() { return h->fuse(); }

  uint32_t rd(uint32_t addr) { return read_ok(*h, Master::kApb, addr); }
  void wr(uint32_t addr, uint32_t data) { write_ok(*h, Master::kApb, addr, data); }
  bool refused(uint32_t addr, uint32_t data) { return write_refused(*h, Master::kApb, addr, data); }

  // APB write, returns the cycle in which PREADY was sampled, or 0 when refused
  uint64_t apb_write_at(uint32_t addr, uint32_t data) { return apb_write_cycle(*h, addr, data); }

  // APB write, returns the cycle from which it is seen, or 0 when refused
  uint64_t apb_seen_at(uint32_t addr, uint32_t data) {
    const uint64_t pready = apb_write_cycle(*h, addr, data);
    return pready == 0 ? 0 : pready - reg_lat(*h) + kAcceptLat;
  }

  std::vector<RepairWord> applied() const { return applied_words(*h); }

  void check_applied(const std::vector<RepairWord>& expected, const std::string& when) {
    for (int i = 0; i < h->num_inst(); ++i) {
      check(h->mem_port(i).repair == expected[i], "%s: o_mem_repair[%d] %s, expected %s", when.c_str(), i,
            text_of(h->mem_port(i).repair).c_str(), text_of(expected[i]).c_str());
    }
  }

  uint32_t wait_fuse_idle(uint64_t limit = 400000) {
    const uint64_t end = h->cycle() + limit;
    uint32_t status = rd(kFuseStatus);
    while (status & kFsBusy) {
      if (h->cycle() > end) {
        check(false, "FUSE_STATUS.busy still set after %llu cycles", (unsigned long long)limit);
        break;
      }
      h->clock(16);
      status = rd(kFuseStatus);
    }
    return status;
  }

  uint64_t wait_chain_idle(uint64_t limit = 20000) { return poll_chain_idle(*h, limit); }

  void timing(uint32_t sense, uint32_t pulse, uint32_t retry) { set_fuse_timing(*h, sense, pulse, retry); }

  bool fuse_command(uint32_t bits, uint32_t* status = nullptr) {
    if (refused(kFuseCmd, bits)) return false;
    const uint32_t done = wait_fuse_idle();
    if (status) *status = done;
    return true;
  }

  // i_por_n pulse, the power-on load runs at the reset timing
  void power_cycle() {
    h->set_por_n(false);
    h->clock(4);
    fuse().sense_cycles = kFuseSenseReset;
    fuse().pulse_cycles = kFusePulseReset;
    h->set_por_n(true);
    h->clock(4);
    wait_fuse_idle();
  }

  RepairWord shift_window(uint32_t inst) {
    wr(kChainInst, inst);
    wr(kChainCtrl, kChainShift);
    h->clock(2);
    wait_chain_idle();
    std::array<uint32_t, 3> words{};
    for (uint32_t w = 0; w < 3; ++w) words[w] = rd(kChainWord + w);
    return word_from(words);
  }

  // Polls RA_STATUS until valid, returns the last value read
  uint32_t wait_ra_valid(uint64_t limit) {
    const uint64_t end = h->cycle() + limit;
    uint32_t status = rd(kRaStatus);
    while (!(status & kRaValid) && h->cycle() < end) {
      h->clock(4);
      status = rd(kRaStatus);
    }
    return status;
  }

  RetestPrediction predict_retest(uint32_t mode, uint32_t sel, uint32_t toggle_budget = 0xFFFF,
                                  const std::vector<uint64_t>& ucode = {},
                                  uint32_t step_budget = kStepBudgetReset) {
    RunConfig config = make_config(*h, mode, sel, ucode, toggle_budget);
    config.step_budget = step_budget;
    return cmb::test::predict_retest(*h, config, applied());
  }

  // START over APB, false when refused. Returns once o_busy was seen, so that
  // busy_rise belongs to this run.
  bool start(uint32_t mode, uint32_t sel) {
    wr(kInstSel, sel);
    wr(kMode, mode);
    for (auto& spans : windows) spans.clear();
    const uint64_t rises = busy_rises;
    if (apb_write_at(kCtrl, kStart) == 0) return false;
    h->run_until([this, rises] { return busy_rises != rises; }, 8);
    return true;
  }

  // Clocks until the cycle given, never backwards
  void clock_to(uint64_t cycle) {
    if (h->cycle() < cycle) h->clock(cycle - h->cycle());
  }

  bool wait_done(uint64_t limit) {
    h->clock(2);
    return h->run_until([this] { return h->done() && !h->busy(); }, limit);
  }

 private:
  uint64_t watchdog_ = 0;
  uint64_t assertions_ = 0;
  std::vector<RepairWord> last_;
  bool busy_last_ = false;
  bool done_last_ = false;
  bool valid_last_ = false;
};

// FAULT MAPS
// Instance 5 has four spare rows and two spare columns. Sixteen stuck cells, two on
// each of eight rows and no column on more than two rows, fill its fault store
// without a promotion, so the search tries every set of up to two columns before it
// calls the map unrepairable.
void add_long_search_map(Harness& h) {
  const InstShape& shape = h.shape(5);
  for (uint32_t k = 0; k < 8; ++k) {
    const uint32_t addr = shape.pack(0, 40 + 3 * k, k % shape.colmux);
    for (uint32_t b = 0; b < 2; ++b) {
      h.mem(5).add_fault("<x/1> " + std::to_string(addr) + ":" + std::to_string(2 * k + b + 7 * b));
    }
  }
}

void add_cell(Harness& h, int inst, uint32_t bank, uint32_t row, uint32_t col, uint32_t bit, bool value) {
  const uint32_t addr = h.shape(inst).pack(bank, row, col);
  h.mem(inst).add_fault(std::string(value ? "<x/1> " : "<x/0> ") + std::to_string(addr) + ":" +
                        std::to_string(bit));
}

// ANALYSIS REGISTERS
// Expected values after a run, "not run" wherever no pass was sealed, and the words
// that CAPTURE loads: merged words only where the analysis is valid
struct RaExpect {
  std::vector<RaVerdict> test;       // RA_VERDICT
  std::vector<RaVerdict> retest;     // RETEST_VERDICT
  std::vector<RepairWord> captured;  // segments after CAPTURE
  uint32_t ra_status = 0;
};

constexpr uint64_t kSearchWait = 600;  // past the longest search bound, 176 cycles

RaExpect nothing_sealed(const std::vector<RepairWord>& applied, uint32_t ra_status) {
  RaExpect e;
  e.test.assign(applied.size(), RaVerdict::kNotRun);
  e.retest = e.test;
  e.captured = applied;
  e.ra_status = ra_status;
  return e;
}

RaExpect full_result(const PassPrediction& p) {
  RaExpect e = nothing_sealed(p.captured, kRaValid);
  e.test = p.verdict;
  return e;
}

RaExpect full_result(const RetestPrediction& r) {
  RaExpect e = full_result(r.test);
  e.retest = r.retest.verdict;
  e.captured = r.retest.captured;
  e.ra_status = kRaValid | kRaRetest;
  return e;
}

// Sixteen verdict fields from instance `first`, 3 past the build's instances
uint32_t verdict_reg(const std::vector<RaVerdict>& verdicts, size_t first) {
  uint32_t reg = 0;
  for (size_t k = 0; k < 16; ++k) {
    const size_t i = first + k;
    const uint32_t code = i < verdicts.size() ? static_cast<uint32_t>(verdicts[i]) : 3u;
    reg |= code << (2 * k);
  }
  return reg;
}

void check_ra(Bench& bench, const std::string& when, const RaExpect& e) {
  Harness& h = *bench.h;
  const char* text = when.c_str();
  const uint32_t ra_status = bench.rd(kRaStatus);
  check(ra_status == e.ra_status, "%s: RA_STATUS 0x%x, expected 0x%x", text, ra_status, e.ra_status);
  const bool copy = bench.rd(kStatus) & kStRaValid;
  check(copy == ((e.ra_status & kRaValid) != 0), "%s: STATUS.ra_valid %d", text, copy);
  const uint32_t registers[4] = {kRaVerdictLo, kRaVerdictHi, kRetestVerdictLo, kRetestVerdictHi};
  const char* names[4] = {"RA_VERDICT_LO", "RA_VERDICT_HI", "RETEST_VERDICT_LO", "RETEST_VERDICT_HI"};
  for (int k = 0; k < 4; ++k) {
    const uint32_t want = verdict_reg(k < 2 ? e.test : e.retest, 16 * (k % 2));
    const uint32_t seen = bench.rd(registers[k]);
    check(seen == want, "%s: %s 0x%08x, expected 0x%08x", text, names[k], seen, want);
  }
  const std::vector<RepairWord> captured = captured_words(h);
  for (int i = 0; i < h.num_inst(); ++i) {
    check(captured[i] == e.captured[i], "%s: captured word of instance %d %s, expected %s", text, i,
          text_of(captured[i]).c_str(), text_of(e.captured[i]).c_str());
  }
}

// Without valid analysis PROGRAM is refused, with the fuse controller and the macro
// untouched, and CAPTURE is accepted
void check_without_analysis(Bench& bench, const std::string& when) {
  const char* text = when.c_str();
  const uint32_t fuse = bench.rd(kFuseStatus);
  const uint64_t pulses = bench.fuse().pulses;
  check(bench.apb_write_at(kChainCtrl, kCapture) != 0, "%s: CAPTURE refused without valid analysis", text);
  bench.wait_chain_idle();
  check(bench.rd(kChainStatus) == (kChainCaptured | kChainValid), "%s: CHAIN_STATUS 0x%x after CAPTURE", text,
        bench.rd(kChainStatus));
  if (!bench.refused(kFuseCmd, kCmdProgram)) {
    check(false, "%s: PROGRAM accepted without valid analysis", text);
    bench.wait_fuse_idle();
    check(bench.fuse().pulses == pulses, "%s: %llu fuse pulses after PROGRAM", text,
          (unsigned long long)(bench.fuse().pulses - pulses));
    // Blank the macro model again, so later power-on loads do not apply what was programmed
    bench.fuse().array.fill(0);
    return;
  }
  bench.h->clock(4);
  check(bench.rd(kFuseStatus) == fuse, "%s: FUSE_STATUS 0x%04x after a refused PROGRAM, was 0x%04x", text,
        bench.rd(kFuseStatus), fuse);
  check(bench.fuse().pulses == pulses, "%s: %llu fuse pulses after a refused PROGRAM", text,
        (unsigned long long)(bench.fuse().pulses - pulses));
}

// A run that ends normally, checked against the models. A plain run is followed by
// a CAPTURE, which valid analysis must allow.
constexpr uint64_t kRunLimit = 200000;

RetestPrediction run_normal(Bench& bench, uint32_t mode, uint32_t sel, uint32_t budget, const std::string& when,
                            const std::vector<uint64_t>& ucode = {}) {
  const char* text = when.c_str();
  const bool retest = mode & kModeRetest;
  const RetestPrediction r = bench.predict_retest(mode, sel, budget, ucode);
  check(r.test.outcome.err_code == 0, "%s: model error %u", text, r.test.outcome.err_code);
  bench.wr(kToggleBudget, budget);
  bench.wr(kStepBudget, kStepBudgetReset);
  check(bench.start(mode, sel), "%s: START refused", text);
  check(bench.wait_done(kRunLimit), "%s: run did not end", text);
  bench.wait_ra_valid(2000);

  const PassPrediction& last = retest ? r.retest : r.test;
  const uint32_t inst_fail = bench.rd(kInstFail);
  const uint32_t status = bench.rd(kStatus);
  const uint32_t fail = last.outcome.inst_fail ? kStFail : 0u;
  check((status & kStRunBits) == (kStReady | kStDone | fail), "%s: STATUS 0x%08x", text, status);
  check(inst_fail == last.outcome.inst_fail, "%s: INST_FAIL 0x%x, model 0x%x", text, inst_fail,
        last.outcome.inst_fail);
  check_ra(bench, when, retest ? full_result(r) : full_result(r.test));
  if (retest) {
    bench.check_applied(r.test.captured, when);
  } else {
    check(bench.apb_write_at(kChainCtrl, kCapture) != 0, "%s: CAPTURE refused after valid analysis", text);
    bench.wait_chain_idle();
  }
  return r;
}

// PROBE 1: ABORT AND CORE RESET IN THE RETEST HAND-OVER
// A reference retest run finds, relative to the o_busy rise, the last memory access
// of the test pass and the cycle in which the repair is applied. The search of
// instance 5 fills most of that gap, so an ABORT or a core reset aimed at its middle
// falls in step 1 of the hand-over. The aborted run keeps RA_STATUS.valid at 0, so
// a plain run supplies the repair that the resets below must keep.
void test_retest_abort_in_wait() {
  Bench bench(701, 400000);
  Harness& h = *bench.h;
  const uint32_t sel = (1u << 5) | (1u << 6);
  const std::vector<RepairWord> zero(h.num_inst());
  add_long_search_map(h);
  add_cell(h, 6, 1, 7, 2, 13, true);
  const RetestPrediction r = bench.predict_retest(kMarchCm, sel);
  check(r.test.verdict[5] == RaVerdict::kUnrepairable && r.test.verdict[6] == RaVerdict::kRepairable &&
            r.retest.verdict[6] == RaVerdict::kClean && !(r.test.captured[6] == RepairWord{}),
        "model verdicts %s %s, retest %s, the case needs unrepairable, repairable and clean",
        ra_verdict_name(r.test.verdict[5]), ra_verdict_name(r.test.verdict[6]),
        ra_verdict_name(r.retest.verdict[6]));

  // Reference retest run
  size_t before = bench.changes.size();
  check(bench.start(kMarchCm | kModeRetest, sel), "reference START refused");
  check(bench.wait_done(200000), "reference retest run did not end");
  const uint64_t start_ref = bench.busy_rise;
  check(bench.changes.size() == before + 1, "reference run changed o_mem_repair in %zu cycles, expected one",
        bench.changes.size() - before);
  if (bench.changes.size() != before + 1) return;
  const RepairChange update = bench.changes[before];
  const uint64_t drained = update.last_access - start_ref;
  const uint64_t applied_at = update.cycle - start_ref;
  const uint64_t target = (drained + applied_at) / 2;
  note("reference: last test-pass access at S + %llu, repair applied at S + %llu, aiming at S + %llu",
       (unsigned long long)drained, (unsigned long long)applied_at, (unsigned long long)target);
  check(applied_at > drained + 40, "hand-over only %llu cycles long, the case needs a long search",
        (unsigned long long)(applied_at - drained));
  check(bench.wait_ra_valid(2000) == (kRaValid | kRaRetest), "reference RA_STATUS not valid and retest");
  check(verdict_field(bench.rd(kRetestVerdictLo), 6) == 0,
        "reference retest verdict of instance 6 not clean");
  bench.check_applied(r.test.captured, "after the reference run");

  // ABORT in the wait for the test analysis
  bench.power_cycle();
  bench.check_applied(zero, "after i_por_n");
  before = bench.changes.size();
  const uint64_t rises = bench.done_rises;
  check(bench.start(kMarchCm | kModeRetest, sel), "START refused");
  const uint64_t start = bench.busy_rise;
  check(h.cycle() < start + target - 3, "START too late for the aim");
  bench.clock_to(start + target - 3);
  const uint64_t abort_at = bench.apb_seen_at(kCtrl, kAbort);
  check(abort_at != 0, "ABORT refused");
  const uint64_t abort_offset = abort_at - start;
  note("ABORT accepted at S + %llu", (unsigned long long)abort_offset);
  check(abort_offset > drained + 8 && abort_offset + 4 < applied_at,
        "ABORT at S + %llu is outside the wait (S + %llu to S + %llu)", (unsigned long long)abort_offset,
        (unsigned long long)drained, (unsigned long long)applied_at);
  check(bench.wait_done(2000), "aborted run did not end");
  h.clock(4);
  check(bench.done_rises - rises == 1, "o_done rose %llu times",
        (unsigned long long)(bench.done_rises - rises));

  // The retest pass did not start, so INST_FAIL and STATUS.fail still describe the test pass
  const uint32_t status = bench.rd(kStatus);
  const uint32_t inst_fail = bench.rd(kInstFail);
  const uint32_t fail = r.test.outcome.inst_fail ? kStFail : 0u;
  check((status & kStRunBits) == (kStReady | kStDone | kStAborted | fail),
        "STATUS 0x%08x after ABORT in the wait, expected done, aborted and fail %d", status, fail != 0);
  check(inst_fail == r.test.outcome.inst_fail, "INST_FAIL 0x%x after ABORT in the wait, test pass model 0x%x",
        inst_fail, r.test.outcome.inst_fail);
  check(bench.changes.size() == before, "o_mem_repair changed after an ABORT in the wait");
  bench.check_applied(zero, "after ABORT in the wait");
  check(bench.last_access - start == drained,
        "last memory access at S + %llu, the test pass ended at S + %llu",
        (unsigned long long)(bench.last_access - start), (unsigned long long)drained);
  check(h.repair_valid(), "o_repair_valid low after the aborted run");
  const uint32_t chain = bench.rd(kChainStatus);
  check(chain == 0, "CHAIN_STATUS 0x%x after ABORT in the wait, expected nothing captured", chain);
  h.clock(kSearchWait);
  const uint32_t ra_status = bench.rd(kRaStatus);
  check(ra_status == 0, "RA_STATUS 0x%x after ABORT in the wait, expected 0 for an aborted run", ra_status);
  const uint32_t verdicts = bench.rd(kRaVerdictLo);
  const std::vector<RepairWord> captured = captured_words(h);
  for (const int i : {5, 6}) {
    check(verdict_field(verdicts, i) == static_cast<uint32_t>(r.test.verdict[i]),
          "RA_VERDICT of instance %d is %u after ABORT, test pass model %s", i, verdict_field(verdicts, i),
          ra_verdict_name(r.test.verdict[i]));
    check(captured[i] == zero[i], "captured word of instance %d %s after ABORT, expected the applied word 0", i,
          text_of(captured[i]).c_str());
  }
  const uint32_t retest = bench.rd(kRetestVerdictLo);
  check(retest == kAllNotRun, "RETEST_VERDICT_LO 0x%08x after ABORT in the wait, expected not run", retest);

  check_without_analysis(bench, "after ABORT in the wait");

  // Apply the test pass repair found again by a plain run, so the resets below have a repair to keep
  std::vector<MemModel> copies = snapshot(*bench.h);
  const PassPrediction plain = predict_pass(h, copies, kMarchCm, sel, bench.applied());
  check(plain.captured == r.test.captured, "model: the plain run captures other words than the test pass");
  check(bench.start(kMarchCm, sel), "plain START refused");
  check(bench.wait_done(100000), "plain run did not end");
  check(bench.wait_ra_valid(2000) == kRaValid, "RA_STATUS not valid after the plain run");
  check(bench.apb_write_at(kChainCtrl, kCapture) != 0, "CAPTURE after the plain run refused");
  bench.wait_chain_idle();
  check(bench.apb_write_at(kChainCtrl, kChainUpdate) != 0, "UPDATE refused");
  bench.wait_chain_idle();
  h.clock(4);
  bench.check_applied(r.test.captured, "after CAPTURE and UPDATE");

  // Core reset in the wait
  before = bench.changes.size();
  const uint64_t valid_edges = bench.valid_edges;
  const uint64_t rises_reset = bench.done_rises;
  check(bench.start(kMarchCm | kModeRetest, sel), "START refused");
  const uint64_t start_reset = bench.busy_rise;
  bench.clock_to(start_reset + target);
  h.set_rst_n(false);
  h.clock(4);
  h.set_rst_n(true);
  h.clock(4);
  check(!h.busy() && !h.done(), "o_busy %d o_done %d after a core reset in the wait", h.busy(), h.done());
  h.clock(400);
  check(bench.done_rises == rises_reset, "o_done rose after a core reset in the wait");
  check(bench.changes.size() == before, "o_mem_repair changed across a core reset in the wait");
  check(bench.valid_edges == valid_edges, "o_repair_valid changed across a core reset in the wait");
  bench.check_applied(r.test.captured, "after a core reset in the wait");
  check(bench.rd(kRaStatus) == 0 && bench.rd(kChainStatus) == 0,
        "RA_STATUS or CHAIN_STATUS not 0 after a core reset in the wait");
  check((bench.rd(kStatus) & kStRunBits) == kStReady, "STATUS not at its reset value after the core reset");

  // Core reset in the retest pass, after the repair was applied
  bench.power_cycle();
  before = bench.changes.size();
  check(bench.start(kMarchCm | kModeRetest, sel), "START refused");
  const uint64_t start_pass = bench.busy_rise;
  bench.clock_to(start_pass + applied_at + 3000);
  check(bench.changes.size() == before + 1, "repair not applied once before the retest pass (%zu changes)",
        bench.changes.size() - before);
  check(h.busy() && bench.last_access + 4 >= h.cycle(), "retest pass not running at the reset");
  const size_t applied_changes = bench.changes.size();
  h.set_rst_n(false);
  h.clock(4);
  check(h.repair_valid(), "o_repair_valid low in a core reset during the retest pass");
  h.set_rst_n(true);
  h.clock(20);
  bool functional = true;
  for (int i = 0; i < h.num_inst(); ++i) functional &= !h.mem_port(i).test_mode;
  check(functional, "an instance is still in test mode after the core reset");
  check(bench.changes.size() == applied_changes, "o_mem_repair changed at a core reset in the retest pass");
  bench.check_applied(r.test.captured, "after a core reset in the retest pass");
  check(bench.rd(kRaStatus) == 0 && bench.rd(kChainStatus) == 0,
        "RA_STATUS or CHAIN_STATUS not 0 after a core reset in the retest pass");
  const RepairWord segment = bench.shift_window(6);
  check(segment == RepairWord{}, "segment 6 after a core reset in the retest pass %s, expected 0",
        text_of(segment).c_str());
  check(bench.refused(kChainCtrl, kChainUpdate), "UPDATE accepted after a core reset in the retest pass");
  bench.check_applied(r.test.captured, "after a refused UPDATE");
}

// PROBE 2: ANALYSIS REGISTERS AFTER ROM RUNS AND RUNS WITH INST_SEL = 0
uint32_t rom_signature(Harness& h, int r) {
  const RomShape& shape = h.rom_shape(r);
  const DataWord mask = DataWord::ones(static_cast<int>(shape.width));
  uint32_t misr = 0xFFFFFFFFu;
  for (uint32_t a = 0; a < shape.depth; ++a) {
    const DataWord word = h.rom_data(r, a) & mask;
    uint32_t folded = 0;
    for (int k = 0; k < 5; ++k) folded ^= static_cast<uint32_t>(word.w[(32 * k) / 64] >> ((32 * k) % 64));
    misr = ((misr << 1) ^ ((misr >> 31) ? 0x04C11DB7u : 0u)) ^ folded;
  }
  return misr;
}

// March C- on instance 6 with one stuck cell, so that RA_STATUS.valid is set and
// the verdict of instance 6 is repairable ahead of the next run
void analyze_instance_6(Bench& bench) {
  Harness& h = *bench.h;
  std::vector<MemModel> copies = snapshot(*bench.h);
  const PassPrediction p = predict_pass(h, copies, kMarchCm, 1u << 6, bench.applied());
  check(bench.start(kMarchCm, 1u << 6), "March C- START refused");
  check(bench.wait_done(50000), "March C- did not end");
  check(bench.wait_ra_valid(1000) == kRaValid, "RA_STATUS not valid after March C-");
  const uint32_t verdict = verdict_field(bench.rd(kRaVerdictLo), 6);
  check(verdict == static_cast<uint32_t>(p.verdict[6]) && p.verdict[6] == RaVerdict::kRepairable,
        "verdict of instance 6 is %u, model %s", verdict, ra_verdict_name(p.verdict[6]));
}

// ROM run with every SRAM instance selected, checked for its timing, its signature
// and the repair registers that it leaves alone
void rom_run(Bench& bench, uint32_t mode, const std::string& label) {
  Harness& h = *bench.h;
  const char* text = label.c_str();
  const uint32_t signature = rom_signature(h, 0);
  bench.wr(kRomExp, signature);
  const uint32_t chain_before = bench.rd(kChainStatus);
  const size_t before = bench.changes.size();
  const uint64_t test_mode = bench.test_mode_cycles;
  const uint64_t pulses = bench.fuse().pulses;
  check(bench.start(mode, h.all_inst_mask()), "%s: START refused", text);
  check(bench.wait_done(20000), "%s: run did not end", text);
  h.clock(4);
  const uint32_t expected_cycles = h.rom_shape(0).depth + static_cast<uint32_t>(h.fabric_lat()) + 15;
  const uint32_t run_cycles = bench.rd(kRunCycles);
  check(run_cycles == expected_cycles, "%s: RUN_CYCLES %u, expected %u", text, run_cycles, expected_cycles);
  const uint32_t status = bench.rd(kStatus);
  check((status & kStRunBits) == (kStReady | kStDone), "%s: STATUS 0x%08x", text, status);
  check(bench.rd(kRomSig) == signature && bench.rd(kRomStatus) == 0x001,
        "%s: ROM_SIG[0] 0x%08x ROM_STATUS 0x%03x, expected 0x%08x and 0x001", text, bench.rd(kRomSig),
        bench.rd(kRomStatus), signature);
  check(bench.test_mode_cycles == test_mode, "%s: %llu cycles with an SRAM instance in test mode", text,
        (unsigned long long)(bench.test_mode_cycles - test_mode));
  check(bench.changes.size() == before, "%s: o_mem_repair changed", text);

  // The repair registers, then commands that need RA_STATUS.valid
  h.clock(300);
  const uint32_t ra_status = bench.rd(kRaStatus);
  check(ra_status == 0, "%s: RA_STATUS 0x%x, expected 0", text, ra_status);
  const uint32_t verdicts = bench.rd(kRaVerdictLo);
  const uint32_t retest = bench.rd(kRetestVerdictLo);
  check(verdicts == kAllNotRun && retest == kAllNotRun, "%s: RA_VERDICT_LO 0x%08x RETEST_VERDICT_LO 0x%08x, "
        "expected not run", text, verdicts, retest);
  check(bench.rd(kChainStatus) == chain_before, "%s: CHAIN_STATUS 0x%x, was 0x%x", text,
        bench.rd(kChainStatus), chain_before);
  const RepairWord captured = captured_word(h, 6);
  check(captured == bench.applied()[6], "%s: captured word of instance 6 %s, expected the applied word %s", text,
        text_of(captured).c_str(), text_of(bench.applied()[6]).c_str());
  check(bench.refused(kFuseCmd, kCmdProgram), "%s: PROGRAM accepted after a ROM run", text);
  const uint32_t fuse_status = bench.wait_fuse_idle();
  check(bench.fuse().pulses == pulses, "%s: fuse pulses after a ROM run", text);
  note("%s: CHAIN_STATUS 0x%x and FUSE_STATUS 0x%04x after the two commands", text, bench.rd(kChainStatus),
       fuse_status);
}

void test_rom_and_empty_retest() {
  Bench bench(702, 200000);
  Harness& h = *bench.h;
  add_cell(h, 6, 0, 3, 1, 20, false);

  // ROM runs after an analysis, without and with MODE.retest
  analyze_instance_6(bench);
  rom_run(bench, kSrcRom, "ROM run");
  analyze_instance_6(bench);
  rom_run(bench, kSrcRom | kModeRetest, "ROM run with MODE.retest");

  // Runs with INST_SEL = 0, without and with MODE.retest
  for (const uint32_t mode : {kMarchCm, kMarchCm | kModeRetest}) {
    const std::string label = mode & kModeRetest ? "retest run with INST_SEL = 0" : "run with INST_SEL = 0";
    const char* text = label.c_str();
    analyze_instance_6(bench);
    const uint32_t chain_before = bench.rd(kChainStatus);
    const size_t before = bench.changes.size();
    const uint64_t test_mode = bench.test_mode_cycles;
    check(bench.start(mode, 0), "%s: START refused", text);
    check(bench.wait_done(2000), "%s: run did not end", text);
    h.clock(20);
    const uint32_t status = bench.rd(kStatus);
    check((status & kStRunBits) == (kStReady | kStDone | kStError | (6u << 8)), "%s: STATUS 0x%08x, expected "
          "error 6", text, status);
    const uint32_t ra_status = bench.rd(kRaStatus);
    check(ra_status == kRaValid, "%s: RA_STATUS 0x%x, expected valid only", text, ra_status);
    const uint32_t verdicts = bench.rd(kRaVerdictLo);
    const uint32_t retest = bench.rd(kRetestVerdictLo);
    check(verdicts == kAllNotRun && retest == kAllNotRun,
          "%s: RA_VERDICT_LO 0x%08x RETEST_VERDICT_LO 0x%08x, expected not run", text, verdicts, retest);
    check(bench.rd(kChainStatus) == chain_before, "%s: CHAIN_STATUS 0x%x, was 0x%x", text,
          bench.rd(kChainStatus), chain_before);
    check(bench.changes.size() == before && bench.test_mode_cycles == test_mode,
          "%s: o_mem_repair changed or o_test_mode rose", text);

    // The analysis of instance 6 still holds its repairable result, which CAPTURE must not take
    const RepairWord captured = captured_word(h, 6);
    check(captured == bench.applied()[6], "%s: captured word of instance 6 %s, expected the applied word %s", text,
          text_of(captured).c_str(), text_of(bench.applied()[6]).c_str());
  }
}

// PROBE 3: CHAIN SEGMENTS AROUND FUSE LOADS
// Loads stage records in the chain segments, clear them at every attempt and after
// a corrupt last attempt, and a chain UPDATE applies what the segments hold.
void check_segments(Bench& bench, const std::vector<RepairWord>& expected, const std::string& when) {
  for (int i = 0; i < bench.h->num_inst(); ++i) {
    const RepairWord window = bench.shift_window(static_cast<uint32_t>(i));
    check(window == expected[i], "%s: segment %d %s, expected %s", when.c_str(), i, text_of(window).c_str(),
          text_of(expected[i]).c_str());
  }
}

void chain_update(Bench& bench, const std::string& when) {
  check(bench.apb_write_at(kChainCtrl, kChainUpdate) != 0, "%s: UPDATE refused", when.c_str());
  bench.wait_chain_idle();
  bench.h->clock(4);
}

void test_segments_after_loads() {
  Bench bench(703, 300000);
  Harness& h = *bench.h;
  const std::vector<RepairWord> zero(h.num_inst());
  bench.timing(1, 2, 0);
  const fuse::Image image = random_image(h, 2, 0xA0D17);
  const fuse::LoadResult model = fuse::load(image.raw, bench.spares);
  check(model.image == fuse::LoadResult::Class::kGood, "model: image not good (%s)", model.reason.c_str());

  // Good LOAD with the window bit set beforehand
  bench.shift_window(0);
  check(bench.rd(kChainStatus) == kChainWindow, "window bit clear after SHIFT");
  bench.fuse().array = image.raw;
  uint32_t status = 0;
  check(bench.fuse_command(kCmdLoad, &status), "LOAD refused");
  check((status & kFsApplied) && result_of(status) == kResOk, "FUSE_STATUS 0x%04x after a good LOAD", status);
  bench.check_applied(model.applied, "good LOAD");
  check(bench.rd(kChainStatus) == kChainValid,
        "CHAIN_STATUS 0x%x after a good LOAD, expected valid only", bench.rd(kChainStatus));
  check_segments(bench, model.applied, "after a good LOAD");
  size_t before = bench.changes.size();
  chain_update(bench, "UPDATE after a good LOAD");
  check(bench.changes.size() == before, "UPDATE of the loaded segments changed o_mem_repair");

  // Corrupt LOAD: nothing applied, segments cleared and not valid, so UPDATE is refused
  const fuse::Array corrupt = flipped(image.raw, 2, {3, 30});
  check(fuse::load(corrupt, bench.spares).corrupt(), "model: two flips in word 2 not corrupt");
  bench.fuse().array = corrupt;
  before = bench.changes.size();
  check(bench.fuse_command(kCmdLoad, &status), "corrupt LOAD refused");
  check((status & kFsCorrupt) && result_of(status) == kResCorrupt, "FUSE_STATUS 0x%04x after a corrupt LOAD",
        status);
  check(bench.changes.size() == before, "corrupt LOAD changed o_mem_repair");
  check(h.repair_valid(), "o_repair_valid dropped by a corrupt LOAD command");
  check(bench.rd(kChainStatus) == 0, "CHAIN_STATUS 0x%x after a corrupt LOAD", bench.rd(kChainStatus));
  check_segments(bench, zero, "after a corrupt LOAD");
  check(bench.refused(kChainCtrl, kChainUpdate), "UPDATE accepted after a corrupt LOAD");
  bench.check_applied(model.applied, "refused UPDATE after a corrupt LOAD");

  // Blank LOAD keeps the applied repair, its attempt cleared the segments
  bench.fuse().array = image.raw;
  check(bench.fuse_command(kCmdLoad, &status), "LOAD refused");
  bench.check_applied(model.applied, "second good LOAD");
  bench.fuse().array = fuse::Array{};
  check(bench.fuse_command(kCmdLoad, &status), "blank LOAD refused");
  check((status & kFsBlank) && result_of(status) == kResOk, "FUSE_STATUS 0x%04x after a blank LOAD", status);
  bench.check_applied(model.applied, "blank LOAD");
  check_segments(bench, zero, "after a blank LOAD");

  // i_rst_n clears the result field and keeps the load bits and FUSE_IMAGE
  const uint32_t image_reg = bench.rd(kFuseImage);
  bench.fuse().array = image.raw;
  check(bench.fuse_command(kCmdLoad, &status), "LOAD refused");
  const uint32_t image_good = bench.rd(kFuseImage);
  check(image_good == model.fuse_image_reg(), "FUSE_IMAGE 0x%08x, model 0x%08x", image_good,
        model.fuse_image_reg());
  note("FUSE_IMAGE 0x%08x after the blank LOAD, 0x%08x after the good one", image_reg, image_good);
  h.set_rst_n(false);
  h.clock(4);
  h.set_rst_n(true);
  h.clock(4);
  const uint32_t after_reset = bench.rd(kFuseStatus);
  check(result_of(after_reset) == kResNone && (after_reset & kFsLoadBits) == (status & kFsLoadBits),
        "FUSE_STATUS 0x%04x after i_rst_n, was 0x%04x: result not cleared or load bits changed", after_reset,
        status);
  check(bench.rd(kFuseImage) == image_good, "FUSE_IMAGE changed by i_rst_n");
  bench.check_applied(model.applied, "after i_rst_n");

  // Corrupt power-on load: o_repair_valid stays low until a chain UPDATE, which needs a
  // CAPTURE first
  fuse::Array ones;
  ones.fill(fuse::kWordMask);
  bench.fuse().array = ones;
  bench.power_cycle();
  const uint32_t por_status = bench.rd(kFuseStatus);
  check((por_status & kFsCorrupt) && attempts_of(por_status) == 4 && result_of(por_status) == kResNone,
        "FUSE_STATUS 0x%04x after the corrupt power-on load, expected corrupt, 4 attempts, result none",
        por_status);
  check(!h.repair_valid(), "o_repair_valid high after a corrupt power-on load");
  bench.check_applied(zero, "corrupt power-on load");
  check_segments(bench, zero, "after the corrupt power-on load");
  check(bench.refused(kChainCtrl, kChainUpdate), "UPDATE accepted after the corrupt power-on load");
  check(!h.repair_valid(), "o_repair_valid high after a refused UPDATE");
  check(bench.apb_write_at(kChainCtrl, kCapture) != 0, "CAPTURE refused after the corrupt power-on load");
  bench.wait_chain_idle();
  chain_update(bench, "UPDATE after the corrupt power-on load");
  check(h.repair_valid() && (bench.rd(kStatus) & kStRepairValid),
        "o_repair_valid or STATUS.repair_valid low after an UPDATE");
  bench.check_applied(zero, "UPDATE after the corrupt power-on load");
}

// PROBE 4: PROGRAM AFTER A RETEST RUN
// Records go to instances with a repairable verdict in either pass and no
// unrepairable one, with the latest merged word. A repair applied by UPDATE alone
// is not programmed.
void test_program_after_retest() {
  Bench bench(704, 400000);
  Harness& h = *bench.h;
  bench.timing(2, 2, 0);
  const uint32_t sel = (1u << 2) | (1u << 3) | (1u << 4) | (1u << 6);

  // Instance 2 clean, 3 repaired by a spare column that is itself faulty, 4 and 6 repaired
  add_cell(h, 3, 0, 20, 3, 5, true);
  h.mem(3).add_fault("<x/0> C0@" + std::to_string(h.shape(3).pack(0, 9, 1)));
  for (const uint32_t bit : {0u, 20u, 41u}) add_cell(h, 4, 0, 33, 1, bit, bit != 20);
  add_cell(h, 6, 1, 7, 2, 13, true);
  const RetestPrediction r = bench.predict_retest(kMarchCm, sel);
  const RaVerdict planned_test[4] = {RaVerdict::kClean, RaVerdict::kRepairable, RaVerdict::kRepairable,
                                     RaVerdict::kRepairable};
  const RaVerdict planned_retest[4] = {RaVerdict::kClean, RaVerdict::kUnrepairable, RaVerdict::kClean,
                                       RaVerdict::kClean};
  const int instances[4] = {2, 3, 4, 6};
  for (int k = 0; k < 4; ++k) {
    const int i = instances[k];
    check(r.test.verdict[i] == planned_test[k] && r.retest.verdict[i] == planned_retest[k],
          "model verdicts of instance %d: %s then %s, not as planned", i, ra_verdict_name(r.test.verdict[i]),
          ra_verdict_name(r.retest.verdict[i]));
  }

  // Retest run
  check(bench.start(kMarchCm | kModeRetest, sel), "retest START refused");
  check(bench.wait_done(100000), "retest run did not end");
  check(bench.wait_ra_valid(2000) == (kRaValid | kRaRetest), "RA_STATUS not valid and retest");
  const uint32_t verdicts = bench.rd(kRaVerdictLo);
  const uint32_t retest = bench.rd(kRetestVerdictLo);
  const std::vector<RepairWord> captured = captured_words(h);
  for (const int i : instances) {
    check(verdict_field(verdicts, i) == static_cast<uint32_t>(r.test.verdict[i]) &&
              verdict_field(retest, i) == static_cast<uint32_t>(r.retest.verdict[i]),
          "instance %d verdicts %u and %u, model %s and %s", i, verdict_field(verdicts, i),
          verdict_field(retest, i), ra_verdict_name(r.test.verdict[i]), ra_verdict_name(r.retest.verdict[i]));
    check(captured[i] == r.retest.captured[i], "captured word of instance %d %s, retest model %s", i,
          text_of(captured[i]).c_str(), text_of(r.retest.captured[i]).c_str());
  }
  bench.check_applied(r.test.captured, "after the retest run");

  // A repair for instance 2 applied by REPLACE and UPDATE only
  RepairWord manual;
  manual.rows[0] = {true, 5};
  const auto manual_words = words_of(manual);
  bench.wr(kChainInst, 2);
  for (uint32_t w = 0; w < 3; ++w) bench.wr(kChainWord + w, manual_words[w]);
  check(bench.apb_write_at(kChainCtrl, kChainReplace) != 0, "REPLACE refused");
  bench.wait_chain_idle();
  chain_update(bench, "UPDATE of the manual word");
  std::vector<RepairWord> expected_applied = r.retest.captured;
  expected_applied[2] = manual;
  bench.check_applied(expected_applied, "after the manual UPDATE");

  // PROGRAM writes one segment with the qualifying instances
  std::vector<fuse::Record> records;
  for (int i = 0; i < h.num_inst(); ++i) {
    const bool repairable = r.test.verdict[i] == RaVerdict::kRepairable ||
                            r.retest.verdict[i] == RaVerdict::kRepairable;
    const bool unrepairable = r.test.verdict[i] == RaVerdict::kUnrepairable ||
                              r.retest.verdict[i] == RaVerdict::kUnrepairable;
    if (repairable && !unrepairable) records.push_back({static_cast<uint32_t>(i), r.retest.word[i]});
  }
  std::string listed;
  for (const fuse::Record& record : records) listed += " " + std::to_string(record.inst);
  note("instances expected in the segment:%s", listed.c_str());
  bench.wr(kIrqStatus, kIrqFuse);
  uint32_t status = 0;
  check(bench.fuse_command(kCmdProgram, &status), "PROGRAM refused");
  check(result_of(status) == kResOk, "PROGRAM result %u", result_of(status));
  const std::vector<uint32_t> data = fuse::segment_data(records);
  int wrong = 0;
  for (uint32_t w = 0; w < fuse::kWords; ++w) {
    const uint64_t want = w < data.size() ? fuse::encode(data[w]) : 0;
    if (bench.fuse().array[w] != want && ++wrong <= 4) {
      check(false, "fuse word %u is %s, expected %s", w, fuse::hex_word(bench.fuse().array[w]).c_str(),
            fuse::hex_word(want).c_str());
    }
  }
  check(wrong == 0, "%d fuse words differ from the expected segment", wrong);
  check(bench.fuse().pulses == ones_in(data), "PROGRAM gave %llu pulses for %u bits",
        (unsigned long long)bench.fuse().pulses, ones_in(data));
  check(bench.rd(kIrqStatus) & kIrqFuse, "IRQ_STATUS.fuse not set by PROGRAM");

  // Power on: the applied repair is the programmed one
  bench.power_cycle();
  const std::vector<RepairWord> merged = fuse::merge({records}, bench.spares.size());
  bench.check_applied(merged, "power-on after PROGRAM");
  check(bench.rd(kFuseStatus) & kFsApplied, "power-on load did not apply the image");
}

// PROBE 5: TWO FLIPS AT EVERY WORD POSITION, WITH FUSE_IMAGE
// FUSE_IMAGE after a corrupt scan holds the header position at which the walk
// stopped: the header of the segment that holds the flipped word, or the image
// end for a word of the blank tail.
void test_flips_every_position() {
  Bench bench(705, 800000);
  Harness& h = *bench.h;
  bench.timing(1, 2, 0);
  const fuse::Image image = random_image(h, 3, 0xE7E2);
  const fuse::Image reference = random_image(h, 2, 0xE7E3);
  const fuse::LoadResult reference_model = fuse::load(reference.raw, bench.spares);
  bench.fuse().array = reference.raw;
  uint32_t status = 0;
  check(bench.fuse_command(kCmdLoad, &status) && (status & kFsApplied), "reference LOAD");
  bench.check_applied(reference_model.applied, "reference LOAD");
  const std::vector<RepairWord> applied = bench.applied();

  uint64_t rng = 0xF1A5;
  int tried = 0;
  int wrong_class = 0;
  int wrong_end = 0;
  int wrong_applied = 0;
  const size_t before = bench.changes.size();
  for (uint32_t w = 0; w < fuse::kWords; ++w) {
    const fuse::Array array = flipped(image.raw, w, distinct_bits(rng, 2));
    uint32_t stop = image.end;
    for (const uint32_t header : image.starts) {
      if (header <= w) stop = header;
    }
    if (w >= image.end) stop = image.end;
    check(fuse::load(array, bench.spares).corrupt(), "model: two flips in word %u not corrupt", w);
    bench.fuse().array = array;
    check(bench.fuse_command(kCmdLoad, &status), "LOAD refused");
    ++tried;
    const uint32_t end = bench.rd(kFuseImage);
    if (!(status & kFsCorrupt) || (status & kFsApplied) || attempts_of(status) != 1) {
      if (++wrong_class <= 4) check(false, "two flips in word %u: FUSE_STATUS 0x%04x", w, status);
    }
    if (end != stop) {
      if (++wrong_end <= 4) {
        check(false, "two flips in word %u: FUSE_IMAGE 0x%08x, expected end %u and zero counts", w, end,
              stop);
      }
    }
    if (bench.applied() != applied) {
      if (++wrong_applied <= 4) check(false, "two flips in word %u: applied repair changed", w);
    }
  }
  check(bench.changes.size() == before, "o_mem_repair changed during the corrupt loads");
  check(wrong_class == 0 && wrong_end == 0 && wrong_applied == 0,
        "%d images with a wrong status, %d with a wrong FUSE_IMAGE, %d applied", wrong_class, wrong_end,
        wrong_applied);
  note("%d images tried, image end %u, headers at %u %u %u", tried, image.end, image.starts[0],
       image.starts[1], image.starts[2]);
}

// PROBE 6: RETEST RUN OVER SEVERAL GROUPS
// A toggle budget of 12 splits instances 1, 2, 3, 4 and 6 into the groups {1},
// {2, 3, 6} and {4}, so both passes of the retest run cross group switches.
void test_retest_in_groups() {
  Bench bench(706, 400000);
  Harness& h = *bench.h;
  const uint32_t sel = (1u << 1) | (1u << 2) | (1u << 3) | (1u << 4) | (1u << 6);
  const uint32_t budget = 12;

  // A row line and a column line on 1, single cells elsewhere
  for (const uint32_t bit : {3u, 17u, 40u}) add_cell(h, 1, 0, 77, bit % 8, bit, bit != 17);
  for (const uint32_t row : {5u, 90u, 200u}) add_cell(h, 1, 0, row, row % 8, 51, false);
  add_cell(h, 2, 0, 100, 2, 9, true);
  add_cell(h, 3, 0, 33, 5, 6, false);
  add_cell(h, 4, 0, 12, 0, 30, true);
  add_cell(h, 4, 0, 150, 3, 63, true);
  add_cell(h, 6, 0, 30, 3, 39, false);
  std::vector<InstShape> shapes;
  for (int i = 0; i < h.num_inst(); ++i) shapes.push_back(h.shape(i));
  const std::vector<uint32_t> groups = RefModel::form_groups(shapes, sel, budget, nullptr);
  std::string listed;
  char mask[16];
  for (const uint32_t group : groups) {
    std::snprintf(mask, sizeof(mask), " 0x%02x", group);
    listed += mask;
  }
  check(groups.size() == 3, "model forms %zu groups, the case needs three", groups.size());
  const RetestPrediction r = bench.predict_retest(kMarchCm, sel, budget);
  for (int i = 0; i < h.num_inst(); ++i) {
    if (!((sel >> i) & 1u)) continue;
    check(r.test.verdict[i] == RaVerdict::kRepairable && r.retest.verdict[i] == RaVerdict::kClean,
          "model verdicts of instance %d: %s then %s, the case needs repairable then clean", i,
          ra_verdict_name(r.test.verdict[i]), ra_verdict_name(r.retest.verdict[i]));
  }

  bench.wr(kToggleBudget, budget);
  const size_t before = bench.changes.size();
  check(bench.start(kMarchCm | kModeRetest, sel), "retest START refused");
  check(bench.wait_done(300000), "retest run did not end");
  check(bench.wait_ra_valid(2000) == (kRaValid | kRaRetest), "RA_STATUS not valid and retest");
  note("groups%s, GROUP 0x%x after the run", listed.c_str(), bench.rd(kGroup));

  // Repair applied once, all instances together
  uint32_t differ = 0;
  for (int i = 0; i < h.num_inst(); ++i) {
    if (!(r.test.captured[i] == RepairWord{})) differ |= 1u << i;
  }
  check(bench.changes.size() == before + 1, "o_mem_repair changed in %zu cycles, expected one",
        bench.changes.size() - before);
  if (bench.changes.size() == before + 1) {
    check(bench.changes[before].instances == differ, "instances 0x%02x changed, expected 0x%02x",
          bench.changes[before].instances, differ);
  }
  bench.check_applied(r.test.captured, "after the retest run");

  // Results of the retest pass against the model
  check(bench.rd(kChainStatus) == kChainValid, "CHAIN_STATUS 0x%x after the retest run, expected valid only",
        bench.rd(kChainStatus));
  const uint32_t verdicts = bench.rd(kRaVerdictLo);
  const uint32_t retest = bench.rd(kRetestVerdictLo);
  const std::vector<RepairWord> captured = captured_words(h);
  for (int i = 0; i < h.num_inst(); ++i) {
    check(verdict_field(verdicts, i) == static_cast<uint32_t>(r.test.verdict[i]) &&
              verdict_field(retest, i) == static_cast<uint32_t>(r.retest.verdict[i]),
          "instance %d verdicts %u and %u, model %s and %s", i, verdict_field(verdicts, i),
          verdict_field(retest, i), ra_verdict_name(r.test.verdict[i]), ra_verdict_name(r.retest.verdict[i]));
    check(captured[i] == r.retest.captured[i], "captured word of instance %d %s, retest model %s", i,
          text_of(captured[i]).c_str(), text_of(r.retest.captured[i]).c_str());
    const uint32_t count = bench.rd(kFailCount + i);
    check(count == r.retest.outcome.fail_count[i], "FAIL_COUNT[%d] %u, retest model %u", i, count,
          r.retest.outcome.fail_count[i]);
  }
  check(bench.rd(kInstFail) == r.retest.outcome.inst_fail, "INST_FAIL 0x%x, retest model 0x%x",
        bench.rd(kInstFail), r.retest.outcome.inst_fail);
}


// PROBE 7: ANALYSIS AFTER ERROR ENDINGS
// Every group and both passes run the same program from the same sequencer state,
// so errors 1 to 5 end the run in the first group of the first pass, before any
// seal. The four elements ahead of the erroring instructions expose the stuck cells,
// so a partial pass that reached a verdict would show it. Instance 3 stays
// unrepairable and runs in the first group, so every partial pass sees fails.
std::vector<uint64_t> march_elements() {
  const Op w0{kWrite, 0};
  const Op w1{kWrite, 1};
  const Op r0{kRead, 0};
  const Op r1{kRead, 1};
  return {element(false, false, kLinear, 0, {w0}), element(false, false, kLinear, 0, {r0, w1}),
          element(true, false, kLinear, 0, {r1, w0}), element(false, false, kLinear, 0, {r0})};
}

struct ErrorProgram {
  uint32_t code = 0;
  std::vector<uint64_t> ucode;
  uint32_t step_budget = kStepBudgetReset;
};

std::vector<ErrorProgram> error_programs() {
  const std::vector<uint64_t> elements = march_elements();
  auto with = [&elements](const std::vector<uint64_t>& tail) {
    std::vector<uint64_t> program = elements;
    program.insert(program.end(), tail.begin(), tail.end());
    return program;
  };
  const uint32_t executed = static_cast<uint32_t>(elements.size());
  return {
      {kErrIllegal, with({uint64_t(0x7) << 44}), kStepBudgetReset},
      {kErrOverflow, with(std::vector<uint64_t>(5, rep_begin(0))), kStepBudgetReset},
      {kErrUnderflow, with({rep_end()}), kStepBudgetReset},
      {kErrPcRange, with(std::vector<uint64_t>(64 - elements.size(), pause(0))), kStepBudgetReset},
      {kErrStepBudget, with({cmb::end()}), executed},
  };
}

void test_error_endings() {
  Bench bench(707, 800000);
  Harness& h = *bench.h;
  const uint32_t sel = (1u << 3) | (1u << 6);
  add_cell(h, 3, 0, 40, 5, 6, true);
  add_cell(h, 3, 0, 12, 1, 2, false);
  add_cell(h, 3, 0, 50, 3, 7, true);
  add_cell(h, 6, 1, 20, 3, 33, true);
  std::vector<InstShape> shapes;
  for (int i = 0; i < h.num_inst(); ++i) shapes.push_back(h.shape(i));
  std::vector<uint64_t> normal = march_elements();
  normal.push_back(cmb::end());

  // Valid analysis ahead of the first error run
  check(!h.load_ucode(normal), "microcode load refused");
  const RetestPrediction first = run_normal(bench, kSrcUcode, sel, 0xFFFF, "first run", normal);
  check(first.test.verdict[3] == RaVerdict::kUnrepairable && first.test.verdict[6] == RaVerdict::kRepairable,
        "model verdicts %s and %s, the case needs unrepairable and repairable",
        ra_verdict_name(first.test.verdict[3]), ra_verdict_name(first.test.verdict[6]));

  for (const bool retest : {false, true}) {
    for (const uint32_t budget : {0xFFFFu, 4u}) {
      const size_t groups = RefModel::form_groups(shapes, sel, budget, nullptr).size();
      check(groups == (budget == 4 ? 2u : 1u), "model forms %zu groups with budget %u", groups, budget);
      const uint32_t mode = kSrcUcode | (retest ? kModeRetest : 0u);
      for (const ErrorProgram& program : error_programs()) {
        char name[96];
        std::snprintf(name, sizeof(name), "error %u, %zu group%s%s", program.code, groups,
                      groups > 1 ? "s" : "", retest ? ", retest" : "");
        const std::string label = name;
        const char* text = name;

        // Run that ends with the error
        check(!h.load_ucode(program.ucode), "%s: microcode load refused", text);
        const RetestPrediction r = bench.predict_retest(mode, sel, budget, program.ucode, program.step_budget);
        check(r.test.outcome.err_code == program.code && (r.test.outcome.inst_fail & (1u << 3)),
              "%s: model ends with error %u and INST_FAIL 0x%x, the case needs its code and fails",
              text, r.test.outcome.err_code, r.test.outcome.inst_fail);
        const uint32_t chain = bench.rd(kChainStatus);
        const size_t changes = bench.changes.size();
        const std::vector<RepairWord> applied = bench.applied();
        bench.wr(kToggleBudget, budget);
        bench.wr(kStepBudget, program.step_budget);
        check(bench.start(mode, sel), "%s: START refused", text);
        check(bench.wait_done(kRunLimit), "%s: run did not end", text);
        const uint32_t status = bench.rd(kStatus);
        const uint32_t fail = r.test.outcome.inst_fail ? kStFail : 0u;
        check((status & kStRunBits) == (kStReady | kStDone | kStError | fail | (program.code << 8)),
              "%s: STATUS 0x%08x", text, status);
        check(bench.rd(kInstFail) == r.test.outcome.inst_fail, "%s: INST_FAIL 0x%x, model 0x%x", text,
              bench.rd(kInstFail), r.test.outcome.inst_fail);
        check(bench.rd(kChainStatus) == chain, "%s: CHAIN_STATUS 0x%x, was 0x%x", text, bench.rd(kChainStatus),
              chain);
        check_ra(bench, label + ", at the end", nothing_sealed(applied, 0));
        check_without_analysis(bench, label);
        h.clock(kSearchWait);
        check_ra(bench, label + ", later", nothing_sealed(applied, 0));
        check(bench.changes.size() == changes, "%s: o_mem_repair changed", text);

        // Next START with a program that ends
        check(!h.load_ucode(normal), "%s: microcode load refused", text);
        run_normal(bench, mode, sel, budget, label + ", next run", normal);
      }
    }
  }
}

// PROBE 8: ANALYSIS AFTER ABORTS
// A toggle budget of 28 splits instances 3, 5 and 6 into the groups {3, 5} and {6}.
// Instance 5 carries the long search map, so its search still runs when group {6}
// starts. Reference runs give the access windows of instances 5 and 6 relative to
// the o_busy rise, and each ABORT is aimed into one of them. Verdicts of a group
// whose program ended before the ABORT must read as in the model.
struct AbortPoint {
  std::string name;
  bool retest = false;
  uint64_t aim = 0;              // cycles after the o_busy rise
  uint32_t sealed_test = 0;      // instances whose test pass was sealed before the ABORT
  uint32_t sealed_retest = 0;    // same for the retest pass
  bool retest_started = false;
  uint32_t searching = 0;        // instances whose search must still run at the ABORT
  uint32_t windows[8] = {};      // access windows of instances 5 and 6, to confirm the aim
};

constexpr uint32_t kWatched = (1u << 5) | (1u << 6);

void aborted_run(Bench& bench, uint32_t sel, uint32_t budget, const AbortPoint& point) {
  Harness& h = *bench.h;
  const char* text = point.name.c_str();
  const uint32_t mode = kMarchCm | (point.retest ? kModeRetest : 0u);
  const RetestPrediction r = bench.predict_retest(mode, sel, budget);
  const std::vector<RepairWord> applied = bench.applied();
  const uint32_t chain = bench.rd(kChainStatus);

  bench.wr(kToggleBudget, budget);
  bench.wr(kStepBudget, kStepBudgetReset);
  check(bench.start(mode, sel), "%s: START refused", text);
  const uint64_t start = bench.busy_rise;
  check(h.cycle() + 3 < start + point.aim, "%s: START too late for the aim", text);
  bench.clock_to(start + point.aim - 3);
  const uint64_t abort_at = bench.apb_seen_at(kCtrl, kAbort);
  check(abort_at != 0, "%s: ABORT refused", text);
  const uint32_t verdicts_at_abort = bench.rd(kRaVerdictLo);
  check(bench.wait_done(20000), "%s: aborted run did not end", text);
  const uint32_t ra_at_end = bench.rd(kRaStatus);
  note("%s: ABORT accepted at S + %llu, RA_STATUS 0x%x at the end", text,
       (unsigned long long)(abort_at - start), ra_at_end);
  for (int i = 0; i < h.num_inst(); ++i) {
    if ((kWatched >> i) & 1u) {
      check(bench.windows[i].size() == point.windows[i],
            "%s: instance %d had %zu access windows, the aim needs %u", text, i, bench.windows[i].size(),
            point.windows[i]);
    }
    if ((point.searching >> i) & 1u) {
      check(verdict_field(verdicts_at_abort, i) == 3u,
            "%s: search of instance %d already over at the ABORT, the case missed its aim", text, i);
    }
  }

  // Run status of the pass that was running
  const PassPrediction& pass = point.retest_started ? r.retest : r.test;
  const uint32_t sealed = point.retest_started ? point.sealed_retest : point.sealed_test;
  const uint32_t inst_fail = bench.rd(kInstFail);
  const uint32_t status = bench.rd(kStatus);
  const uint32_t fail = inst_fail ? kStFail : 0u;
  check((status & kStRunBits) == (kStReady | kStDone | kStAborted | fail), "%s: STATUS 0x%08x", text, status);
  check((inst_fail & ~pass.outcome.inst_fail) == 0 && (pass.outcome.inst_fail & sealed & ~inst_fail) == 0,
        "%s: INST_FAIL 0x%x, model 0x%x over the whole pass, sealed instances 0x%x", text, inst_fail,
        pass.outcome.inst_fail, sealed);

  // Verdicts of sealed passes only, and no valid analysis
  // Without valid analysis CAPTURE takes the applied word of every instance
  const std::vector<RepairWord>& now_applied = point.retest_started ? r.test.captured : applied;
  RaExpect e = nothing_sealed(now_applied, point.retest_started ? kRaRetest : 0u);
  for (int i = 0; i < h.num_inst(); ++i) {
    if ((point.sealed_test >> i) & 1u) e.test[i] = r.test.verdict[i];
    if ((point.sealed_retest >> i) & 1u) e.retest[i] = r.retest.verdict[i];
  }
  check((ra_at_end & kRaValid) == 0, "%s: RA_STATUS 0x%x at the end of the aborted run", text, ra_at_end);
  h.clock(kSearchWait);
  const uint32_t chain_after = bench.rd(kChainStatus);
  check(chain_after == (point.retest_started ? kChainValid : chain), "%s: CHAIN_STATUS 0x%x, was 0x%x", text,
        chain_after, chain);
  check_ra(bench, point.name, e);
  bench.check_applied(now_applied, point.name);
  check_without_analysis(bench, point.name);
}

uint64_t middle(const std::pair<uint64_t, uint64_t>& window, uint64_t start) {
  return (window.first + window.second) / 2 - start;
}

// Access windows of instances 5 and 6 in a reference run, false when either count is off
bool windows_seen(Bench& bench, size_t count, const char* run) {
  if (bench.windows[5].size() == count && bench.windows[6].size() == count) return true;
  check(false, "%s shows %zu and %zu windows of instances 5 and 6", run, bench.windows[5].size(),
        bench.windows[6].size());
  return false;
}

void test_abort_endings() {
  Bench bench(708, 1000000);
  Harness& h = *bench.h;
  const uint32_t sel = (1u << 3) | (1u << 5) | (1u << 6);
  const uint32_t budget = 28;
  const uint32_t first = (1u << 3) | (1u << 5);
  add_long_search_map(h);
  add_cell(h, 3, 0, 40, 5, 6, true);
  add_cell(h, 6, 1, 20, 1, 33, false);
  std::vector<InstShape> shapes;
  for (int i = 0; i < h.num_inst(); ++i) shapes.push_back(h.shape(i));
  const std::vector<uint32_t> groups = RefModel::form_groups(shapes, sel, budget, nullptr);
  check(groups == std::vector<uint32_t>({first, 1u << 6}), "model groups differ from {3, 5} and {6}");

  // Plain runs
  const RetestPrediction reference = run_normal(bench, kMarchCm, sel, budget, "plain reference run");
  check(reference.test.verdict[3] == RaVerdict::kRepairable &&
            reference.test.verdict[5] == RaVerdict::kUnrepairable &&
            reference.test.verdict[6] == RaVerdict::kRepairable,
        "model verdicts %s %s %s, the case needs repairable, unrepairable and repairable",
        ra_verdict_name(reference.test.verdict[3]), ra_verdict_name(reference.test.verdict[5]),
        ra_verdict_name(reference.test.verdict[6]));
  if (!windows_seen(bench, 1, "plain reference run")) return;
  const uint64_t s = bench.busy_rise;
  const auto group_one = bench.windows[5][0];
  const auto group_two = bench.windows[6][0];
  note("plain run: group {3, 5} S + %llu to %llu, group {6} S + %llu to %llu",
       (unsigned long long)(group_one.first - s), (unsigned long long)(group_one.second - s),
       (unsigned long long)(group_two.first - s), (unsigned long long)(group_two.second - s));

  AbortPoint point;
  point.name = "ABORT in group {3, 5}";
  point.aim = middle(group_one, s);
  point.windows[5] = 1;
  aborted_run(bench, sel, budget, point);
  run_normal(bench, kMarchCm, sel, budget, point.name + ", next run");

  point.name = "ABORT in the search after group {3, 5}";
  point.aim = group_two.first - s + 30;
  point.sealed_test = first;
  point.searching = 1u << 5;
  point.windows[6] = 1;
  aborted_run(bench, sel, budget, point);
  run_normal(bench, kMarchCm, sel, budget, point.name + ", next run");

  point.name = "ABORT in group {6}";
  point.aim = middle(group_two, s);
  point.searching = 0;
  aborted_run(bench, sel, budget, point);
  run_normal(bench, kMarchCm, sel, budget, point.name + ", next run");

  // Retest runs, each from zero applied repair
  bench.power_cycle();
  run_normal(bench, kMarchCm | kModeRetest, sel, budget, "retest reference run");
  if (!windows_seen(bench, 2, "retest reference run")) return;
  const uint64_t t = bench.busy_rise;
  const auto test_two = bench.windows[6][0];
  const auto retest_one = bench.windows[5][1];
  const auto retest_two = bench.windows[6][1];
  note("retest run: test pass group {6} S + %llu to %llu, retest pass S + %llu to %llu",
       (unsigned long long)(test_two.first - t), (unsigned long long)(test_two.second - t),
       (unsigned long long)(retest_one.first - t), (unsigned long long)(retest_two.second - t));

  std::vector<AbortPoint> retest_points(3);
  retest_points[0].name = "ABORT in test pass group {6}";
  retest_points[0].aim = middle(test_two, t);
  retest_points[0].sealed_test = first;
  retest_points[0].windows[5] = 1;
  retest_points[0].windows[6] = 1;
  retest_points[1].name = "ABORT in retest pass group {3, 5}";
  retest_points[1].aim = middle(retest_one, t);
  retest_points[1].sealed_test = sel;
  retest_points[1].retest_started = true;
  retest_points[1].windows[5] = 2;
  retest_points[1].windows[6] = 1;
  retest_points[2].name = "ABORT in retest pass group {6}";
  retest_points[2].aim = middle(retest_two, t);
  retest_points[2].sealed_test = sel;
  retest_points[2].sealed_retest = first;
  retest_points[2].retest_started = true;
  retest_points[2].windows[5] = 2;
  retest_points[2].windows[6] = 2;
  for (AbortPoint& retest_point : retest_points) {
    retest_point.retest = true;
    bench.power_cycle();
    aborted_run(bench, sel, budget, retest_point);
    run_normal(bench, kMarchCm | kModeRetest, sel, budget, retest_point.name + ", next run");
  }
}

}  // namespace

int main(int argc, char** argv) {
  const std::vector<Case> cases = {
      {"retest_abort_in_wait", test_retest_abort_in_wait},
      {"rom_and_empty_retest", test_rom_and_empty_retest},
      {"segments_after_loads", test_segments_after_loads},
      {"program_after_retest", test_program_after_retest},
      {"flips_every_position", test_flips_every_position},
      {"retest_in_groups", test_retest_in_groups},
      {"error_endings", test_error_endings},
      {"abort_endings", test_abort_endings},
  };
  return run_selected(Arguments(argc, argv).names(), cases);
}

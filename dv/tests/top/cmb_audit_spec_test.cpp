#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vcmb_tb_top.h"
#include "cmb_fuse_image.h"
#include "cmb_harness.h"
#include "cmb_ref_model.h"
#include "cmb_test_common.h"

using namespace cmb;
using namespace cmb::test;

namespace {

// FIELDS
constexpr uint32_t kResultOk = 1;
constexpr uint32_t kStSticky = kStDone | kStFail | kStError | kStAborted | (0xFu << 8);

uint32_t fuse_result(uint32_t status) { return (status >> 12) & 0x7; }
uint32_t fuse_attempts(uint32_t status) { return (status >> 8) & 0xF; }

// APB TRANSFERS
ApbBfm::Transfer apb_now(Harness& h, bool write, uint32_t addr, uint32_t data = 0) {
  const size_t index = h.apb().post(apb_transfer(write, addr, data));
  h.apb().wait_idle();
  return h.apb().results()[index];
}

bool accepted(const ApbBfm::Transfer& item) { return item.done && !item.slverr && !item.timeout; }

// Run set-up registers without the START
void setup_run(Harness& h, uint32_t mode, uint32_t sel, uint32_t step_budget = 0x00100000,
               uint32_t toggle_budget = 0xFFFF) {
  write_ok(h, kInstSel, sel);
  write_ok(h, kToggleBudget, toggle_budget);
  write_ok(h, kStepBudget, step_budget);
  write_ok(h, kMode, mode);
}

bool wait_fuse_idle(Harness& h, uint64_t cycles) {
  const uint64_t limit = h.cycle() + cycles;
  while (h.cycle() < limit) {
    if (!(read_ok(h, Master::kApb, kStatus) & kStFuseBusy)) return true;
  }
  return false;
}

// TEST MODE AND THE FUNCTIONAL PATH
// Random functional traffic runs on every port while a group of four instances
// runs March C-. A port whose o_test_mode is low must show its functional inputs
// exactly, and the functional writes to the instances under test must not land.
struct PortCheck {
  bool active = false;
  uint64_t rng = 0x51DE5EEDull;
  uint32_t sel = 0;
  bool done_seen = false;
  std::vector<FnDrive> driven;
  std::vector<std::map<uint32_t, Bits>> shadow;  // unselected instances, written words
  std::vector<uint64_t> functional_wrong;
  std::vector<uint64_t> format_wrong;
  std::vector<uint64_t> bypass_wrong;
  std::vector<uint64_t> mode_rise;  // first edge with o_test_mode high
  std::vector<uint64_t> mode_fall;  // first edge with it low again
  std::vector<int> mode_rises;
  std::vector<bool> mode_last;
  uint64_t rdata_wrong = 0;
  uint64_t busy_rise = 0;
  uint64_t done_rise = 0;
  bool busy_last = false;
  bool done_last = false;
  uint64_t test_writes_seen = 0;
  uint64_t first_access = 0;  // first test access of any instance
};

constexpr uint32_t kShadowWords = 16;

Bits random_bits(uint64_t& state, int width) {
  Bits value;
  for (uint64_t& word : value.w) word = splitmix(state);
  return value & Bits::ones(width);
}

void drive_traffic(Harness& h, PortCheck& port) {
  for (int i = 0; i < h.num_inst(); ++i) {
    const InstShape& shape = h.shape(i);
    const bool selected = (port.sel >> i) & 1u;
    FnDrive drive;
    if (port.active) {
      const uint64_t pick = splitmix(port.rng);
      drive.ce = (pick & 3) != 0;
      drive.we = ((pick >> 2) & 1) != 0 && !(selected && port.done_seen);
      drive.addr = static_cast<uint32_t>((pick >> 8) % shape.depth);
      if (!selected && drive.we) drive.addr %= kShadowWords;
      drive.wdata = random_bits(port.rng, static_cast<int>(shape.width));
      drive.wmask = random_bits(port.rng, static_cast<int>(shape.width));
    }
    h.fn(i) = drive;
    port.driven[i] = drive;
  }
}

void sample_ports(Harness& h, PortCheck& port) {
  Vcmb_tb_top& dut = h.dut();
  if (!wide_equal(dut.o_fn_rdata, dut.i_mem_rdata)) ++port.rdata_wrong;
  if (h.busy() && !port.busy_last && port.busy_rise == 0) port.busy_rise = h.cycle();
  if (h.done() && !port.done_last && port.busy_rise != 0 && port.done_rise == 0) port.done_rise = h.cycle();
  port.busy_last = h.busy();
  port.done_last = h.done();
  if (port.done_rise != 0) port.done_seen = true;

  for (int i = 0; i < h.num_inst(); ++i) {
    const InstShape& shape = h.shape(i);
    const Bits ones = Bits::ones(static_cast<int>(shape.width));
    const MemPort& seen = h.mem_port(i);
    const FnDrive& was = port.driven[i];
    const bool selected = (port.sel >> i) & 1u;
    if (!seen.test_mode) {
      bool same = seen.ce == was.ce && seen.we == was.we && seen.addr == was.addr;
      if (seen.we) same = same && seen.wdata == was.wdata && seen.wmask == was.wmask;
      if (!same) ++port.functional_wrong[i];
      if (!selected && seen.ce && seen.we) {
        auto found = port.shadow[i].find(seen.addr);
        if (found != port.shadow[i].end()) {
          found->second = (found->second & ~seen.wmask) | (seen.wdata & seen.wmask & ones);
        }
      }
    } else if (seen.ce) {
      if (port.first_access == 0) port.first_access = h.cycle() - 1;
      bool good = shape.in_range(seen.addr);
      if (seen.we) {
        ++port.test_writes_seen;
        good = good && !(seen.wdata & ~ones).any() && !(seen.wmask & ~ones).any() && (seen.wmask & ones) == ones;
      }
      if (!good) ++port.format_wrong[i];
    }
    if (seen.ecc_bypass != (shape.ecc && seen.test_mode)) ++port.bypass_wrong[i];

    // Pins after the edge, as o_busy and o_done
    const bool mode = h.test_mode(i);
    if (mode && !port.mode_last[i]) {
      ++port.mode_rises[i];
      if (port.mode_rise[i] == 0) port.mode_rise[i] = h.cycle();
    }
    if (!mode && port.mode_last[i] && port.mode_fall[i] == 0) port.mode_fall[i] = h.cycle();
    port.mode_last[i] = mode;
  }
}

void test_mode_window() {
  PortCheck port;
  auto h = make_harness(701, case_bound(0));
  const uint32_t sel = 0x71;  // 4,096 words, ECC, 144 bits, byte write over two banks
  const uint32_t instances = static_cast<uint32_t>(h->num_inst());
  arm(*h, case_bound(march_cm_bound(*h, sel)));
  port.sel = sel;
  port.driven.assign(instances, FnDrive{});
  port.shadow.resize(instances);
  port.functional_wrong.assign(instances, 0);
  port.format_wrong.assign(instances, 0);
  port.bypass_wrong.assign(instances, 0);
  port.mode_rise.assign(instances, 0);
  port.mode_fall.assign(instances, 0);
  port.mode_rises.assign(instances, 0);
  port.mode_last.assign(instances, false);
  for (uint32_t i = 0; i < instances; ++i) {
    if ((sel >> i) & 1u) continue;
    for (uint32_t addr = 0; addr < kShadowWords; ++addr) {
      Bits word;
      for (uint32_t b = 0; b < h->shape(i).width; ++b) word.set(static_cast<int>(b), h->mem(i).peek(addr, b));
      port.shadow[i][addr] = word;
    }
  }
  h->add_monitor([&port](Harness& edge) {
    sample_ports(edge, port);
    drive_traffic(edge, port);
  });

  // Functional traffic from before the START to after the end
  port.active = true;
  h->clock(50);
  const RunOutcome want = predict(*h, make_config(*h, kMarchCm, sel));
  check(!h->start(spec_of(make_config(*h, kMarchCm, sel))), "START refused");
  check(wait_run_end(*h, 2 * march_cm_bound(*h, sel)), "no done");
  h->clock(40);
  port.active = false;
  h->clock(2);
  const RunResult result = h->collect();

  // Results with functional writes ignored
  compare_fail_counts(*h, result, want, "March C- with functional traffic");
  check((result.status & (kStDone | kStFail | kStError)) == kStDone, "STATUS 0x%08x", result.status);
  check(port.busy_rise != 0 && port.done_rise > port.busy_rise, "o_busy rise %llu, o_done rise %llu",
        static_cast<unsigned long long>(port.busy_rise), static_cast<unsigned long long>(port.done_rise));
  const uint64_t pin_cycles = port.done_rise - port.busy_rise;
  check(result.run_cycles == pin_cycles, "RUN_CYCLES %u, o_busy to o_done %llu cycles", result.run_cycles,
        static_cast<unsigned long long>(pin_cycles));
  check(port.test_writes_seen > 0, "no test write seen");
  check(port.rdata_wrong == 0, "o_fn_rdata differs from i_mem_rdata in %llu cycles",
        static_cast<unsigned long long>(port.rdata_wrong));

  for (uint32_t i = 0; i < instances; ++i) {
    const bool selected = (sel >> i) & 1u;
    check(port.functional_wrong[i] == 0, "instance %u: %llu cycles with o_test_mode low and the port not functional",
          i, static_cast<unsigned long long>(port.functional_wrong[i]));
    check(port.format_wrong[i] == 0, "instance %u: %llu test accesses out of range or with bits above the width",
          i, static_cast<unsigned long long>(port.format_wrong[i]));
    check(port.bypass_wrong[i] == 0, "instance %u: %llu cycles with o_mem_ecc_bypass wrong", i,
          static_cast<unsigned long long>(port.bypass_wrong[i]));
    if (!selected) {
      check(port.mode_rises[i] == 0, "unselected instance %u entered test mode", i);
      for (const auto& [addr, word] : port.shadow[i]) {
        Bits stored;
        for (uint32_t b = 0; b < h->shape(i).width; ++b) stored.set(static_cast<int>(b), h->mem(i).peek(addr, b));
        check(stored == word, "unselected instance %u word %u holds %s, functional writes gave %s", i, addr,
              stored.hex(static_cast<int>(h->shape(i).width)).c_str(),
              word.hex(static_cast<int>(h->shape(i).width)).c_str());
      }
      continue;
    }
    check(port.mode_rises[i] == 1, "instance %u: o_test_mode rose %d times", i, port.mode_rises[i]);
    const int64_t rise = static_cast<int64_t>(port.mode_rise[i]) - static_cast<int64_t>(port.busy_rise);
    const int64_t fall = static_cast<int64_t>(port.mode_fall[i]) - static_cast<int64_t>(port.done_rise);
    check(port.mode_rise[i] != 0 && rise >= 0 && rise <= 2, "instance %u: o_test_mode rose %lld cycles after o_busy",
          i, static_cast<long long>(rise));
    check(port.mode_fall[i] != 0 && fall >= 0 && fall <= 2, "instance %u: o_test_mode fell %lld cycles after o_done",
          i, static_cast<long long>(fall));

    // March C- leaves 0 in every word, so a functional write that landed shows
    uint64_t nonzero = 0;
    for (uint32_t addr = 0; addr < h->shape(i).depth; ++addr) {
      for (uint32_t b = 0; b < h->shape(i).width; ++b) nonzero += h->mem(i).peek(addr, b);
    }
    check(nonzero == 0, "instance %u: %llu cells set after March C-, functional writes landed in test mode", i,
          static_cast<unsigned long long>(nonzero));
  }
  note("RUN_CYCLES %u, o_test_mode from S + %llu to D + %llu, first test access in S + %llu", result.run_cycles,
       static_cast<unsigned long long>(port.mode_rise[0] - port.busy_rise),
       static_cast<unsigned long long>(port.mode_fall[0] - port.done_rise),
       static_cast<unsigned long long>(port.first_access - port.busy_rise));
}

// STATUS AT START
// Reads served right after the START see the previous run's results cleared,
// FAIL_COUNT among them, because the START clears every result register before
// any later access is performed.
struct StartView {
  ApbBfm::Transfer start;
  std::map<uint32_t, ApbBfm::Transfer> reads;
  std::map<uint32_t, ApbBfm::Transfer> early_counts;  // FAIL_COUNT right behind the early reads
  ApbBfm::Transfer status;
  bool busy_pin = false;
  bool done_pin = true;
};

StartView start_and_read(Harness& h) {
  const std::vector<uint32_t> early = {kStatus,       kInstFail,        kRunCycles, kRaStatus,  kRaVerdictLo,
                                       kRaVerdictHi,  kRetestVerdictLo, kSteps,     kLogCount,  kLogTotal,
                                       kLogOverflow};
  StartView view;
  std::vector<std::pair<uint32_t, size_t>> posted;
  std::vector<std::pair<uint32_t, size_t>> counts;
  const size_t start = h.apb().post(apb_transfer(true, kCtrl, kStart));
  for (const uint32_t addr : early) posted.emplace_back(addr, h.apb().post(apb_transfer(false, addr)));
  for (int i = 0; i < h.num_inst(); ++i) {
    const uint32_t addr = kFailCount + static_cast<uint32_t>(i);
    counts.emplace_back(addr, h.apb().post(apb_transfer(false, addr)));
  }
  h.apb().wait_idle();
  view.start = h.apb().results()[start];
  for (const auto& [addr, index] : posted) view.reads[addr] = h.apb().results()[index];
  for (const auto& [addr, index] : counts) view.early_counts[addr] = h.apb().results()[index];
  view.status = view.reads[kStatus];
  view.busy_pin = h.busy();
  view.done_pin = h.done();

  // FAIL_COUNT again 20 cycles on
  h.run_until([&] { return h.cycle() >= view.start.end_cycle + 20; }, 100);
  for (int i = 0; i < h.num_inst(); ++i) {
    const uint32_t addr = kFailCount + static_cast<uint32_t>(i);
    view.reads[addr] = apb_now(h, false, addr);
  }
  return view;
}

void check_cleared(Harness& h, const StartView& view, const char* when) {
  check(accepted(view.start), "%s: START refused", when);
  const uint32_t status = view.status.rdata;
  check((status & (kStSticky | kStBusy | kStStopped)) == kStBusy,
        "%s: STATUS 0x%08x right after START, expected busy and the results cleared", when, status);
  check(view.busy_pin && !view.done_pin, "%s: o_busy %d o_done %d after START", when, view.busy_pin, view.done_pin);
  auto value = [&](uint32_t addr) { return view.reads.at(addr).rdata; };
  check(value(kInstFail) == 0, "%s: INST_FAIL 0x%x right after START", when, value(kInstFail));
  const uint64_t elapsed = view.reads.at(kRunCycles).end_cycle - view.start.end_cycle;
  check(value(kRunCycles) <= elapsed + 1, "%s: RUN_CYCLES %u read %llu cycles after START", when,
        value(kRunCycles), static_cast<unsigned long long>(elapsed));
  check((value(kRaStatus) & (kRaValid | kRaRetest)) == 0, "%s: RA_STATUS 0x%x right after START", when,
        value(kRaStatus));
  check(value(kRaVerdictLo) == kAllNotRun && value(kRaVerdictHi) == kAllNotRun &&
            value(kRetestVerdictLo) == kAllNotRun,
        "%s: verdicts 0x%08x 0x%08x retest 0x%08x right after START, expected not run", when, value(kRaVerdictLo),
        value(kRaVerdictHi), value(kRetestVerdictLo));
  check(value(kSteps) <= 1, "%s: STEPS %u read %llu cycles after START", when, value(kSteps),
        static_cast<unsigned long long>(view.reads.at(kSteps).end_cycle - view.start.end_cycle));
  check(value(kLogCount) == 0 && value(kLogTotal) == 0 && value(kLogOverflow) == 0,
        "%s: LOG_COUNT %u LOG_TOTAL %u LOG_OVERFLOW %u after START", when, value(kLogCount), value(kLogTotal),
        value(kLogOverflow));
  for (int i = 0; i < h.num_inst(); ++i) {
    const uint32_t addr = kFailCount + static_cast<uint32_t>(i);
    check(value(addr) == 0, "%s: FAIL_COUNT[%d] %u 20 cycles after START", when, i, value(addr));
    const auto early = view.early_counts.find(addr);
    const uint32_t first = early == view.early_counts.end() ? 0xFFFFFFFFu : early->second.rdata;
    check(first == 0, "%s: FAIL_COUNT[%d] %u in a read served right behind the START", when, i, first);
  }
}

// Result registers that only an accepted START may change
std::vector<uint32_t> result_registers(Harness& h) {
  std::vector<uint32_t> values;
  for (const uint32_t addr : {kStatus, kInstFail, kRunCycles, kSteps, kLogCount, kLogTotal, kRaStatus, kRaVerdictLo}) {
    values.push_back(read_ok(h, Master::kApb, addr) & (addr == kStatus ? ~kStFuseBusy : ~0u));
  }
  for (int i = 0; i < h.num_inst(); ++i) values.push_back(read_ok(h, Master::kApb, kFailCount + i));
  return values;
}

void test_status_at_start() {
  auto h = make_harness(702, case_bound(0));
  h->mem(3).add_fault(saf(100, 2, true));
  const std::vector<uint64_t> program = {element(false, false, kLinear, 0, {kW0}),
                                         element(false, false, kLinear, 0, {kR0}),
                                         rep_begin(3),
                                         pause(0),
                                         rep_end(),
                                         end()};
  const RunConfig config = make_config(*h, mode_of(kSrcUcode), 0x8, program);
  const RunOutcome want = predict(*h, config);
  const uint64_t run = run_bound(want);
  arm(*h, case_bound(8 * run + 4 * 2562));
  load_program(*h, config);

  // A failing run with valid analysis
  const RunResult first = h->run(spec_of(config));
  compare_fail_counts(*h, first, want, "first run");
  check(first.steps == want.steps && want.steps > 2, "STEPS %u, model %u", first.steps, want.steps);
  check(h->run_until([&] { return (h->reg_read(kRaStatus) & kRaValid) != 0; }, 5000), "RA_STATUS.valid never rose");
  const uint32_t verdicts = read_ok(*h, Master::kApb, kRaVerdictLo);
  check(verdicts != kAllNotRun, "RA_VERDICT_LO 0x%08x after a failing run", verdicts);

  // STATUS holds, and refused STARTs change nothing
  const std::vector<uint32_t> held = result_registers(*h);
  check((held[0] & (kStDone | kStFail)) == (kStDone | kStFail), "STATUS 0x%08x after the first run", held[0]);
  h->clock(1000);
  check(result_registers(*h) == held, "result registers changed while idle");
  for (const uint32_t multiple : {kStart | kAbort, kStart | kResume, kStart | kAbort | kResume}) {
    expect_write_refused(*h, Master::kApb, kCtrl, multiple, "with more than one bit");
    h->clock(20);
    check(!h->busy(), "CTRL 0x%x started a run", multiple);
    check(result_registers(*h) == held, "CTRL 0x%x changed the result registers", multiple);
  }
  write_ok(*h, Master::kApb, kFuseCmd, kCmdLoad);
  expect_write_refused(*h, Master::kApb, kCtrl, kStart, "while a LOAD runs");
  h->clock(20);
  check(!h->busy(), "START during a LOAD started a run");
  check(wait_fuse_idle(*h, 20000), "LOAD did not end");
  check(result_registers(*h) == held, "a START refused during a LOAD changed the result registers");

  // Accepted START after fail and valid analysis
  check_cleared(*h, start_and_read(*h), "after a failing run");
  const RunResult second = h->wait_done(2 * run, h->cycle());
  compare_fail_counts(*h, second, want, "second run");

  // After an error ending
  const std::vector<uint64_t> erroring = {element(false, false, kLinear, 0, {kW0}), illegal_opcode()};
  const RunConfig error_config = make_config(*h, mode_of(kSrcUcode), 0x8, erroring);
  load_program(*h, error_config);
  const RunResult error_run = h->run(spec_of(error_config));
  check((error_run.status & (kStDone | kStError)) == (kStDone | kStError) && error_run.err_code == kErrIllegal,
        "error run STATUS 0x%08x", error_run.status);
  check_cleared(*h, start_and_read(*h), "after an error ending");
  check(wait_run_end(*h, 2 * run), "run after the error ending");

  // After an aborted run
  const std::vector<uint64_t> long_pause = {pause(1000000), end()};
  const RunConfig pause_config = make_config(*h, mode_of(kSrcUcode), 0x8, long_pause);
  load_program(*h, pause_config);
  check(!h->start(spec_of(pause_config)), "START of the paused run");
  h->clock(200);
  write_ok(*h, Master::kApb, kCtrl, kAbort);
  check(wait_run_end(*h, 500), "ABORT did not end the run");
  check((read_ok(*h, Master::kApb, kStatus) & kStAborted) != 0, "aborted not set");
  load_program(*h, config);
  check_cleared(*h, start_and_read(*h), "after an aborted run");
  check(wait_run_end(*h, 2 * run), "run after the aborted run");
}

// MICROCODE STORE ACROSS RESETS
void test_ucode_kept() {
  auto h = make_harness(703, case_bound(0));
  h->mem(3).add_fault(saf(77, 4, false));
  h->mem(6).add_fault("<^/0> 200:17");
  const std::vector<uint64_t> program = {element(false, false, kLinear, 0, {kW1}),
                                         element(true, true, kComplement, 0, {kR1, kW0, kR0}),
                                         element(false, false, kPow2, 2, {kW1, kR1}), end()};
  const uint32_t sel = 0x48;
  const RunConfig config = make_config(*h, mode_of(kSrcUcode), sel, program);
  arm(*h, case_bound(3 * run_bound(predict(*h, config)) + 4 * 2562));
  load_program(*h, config);

  struct Reset {
    const char* name;
    void (Harness::*pin)(bool);
  };
  const Reset resets[] = {{"no reset", nullptr}, {"i_rst_n", &Harness::set_rst_n}, {"i_por_n", &Harness::set_por_n}};
  for (const Reset& reset : resets) {
    if (reset.pin != nullptr) {
      (h.get()->*reset.pin)(false);
      h->clock(10);
      (h.get()->*reset.pin)(true);
      h->clock(5);
      h->wait_repair_load();
      check(read_ok(*h, Master::kApb, kUcodeAddr) == 0 && read_ok(*h, Master::kApb, kMode) == 0,
            "after %s: UCODE_ADDR or MODE not at reset", reset.name);
    }
    const RunOutcome want = predict(*h, config);
    const RunResult result = h->run(spec_of(config));
    const std::string label = std::string("run after ") + reset.name;
    compare_fail_counts(*h, result, want, label.c_str());
    check(result.steps == want.steps && result.err_code == 0, "%s: STEPS %u code %u, model %u", label.c_str(),
          result.steps, result.err_code, want.steps);
    check(want.fail_count[3] > 0 && want.fail_count[6] > 0, "%s: the model sees no fail", label.c_str());
  }
}

// INTERRUPTS
// A clear of IRQ_STATUS swept across the cycle in which its event sets the bit.
// With the set winning, o_irq is high for at least one cycle in every trial, and
// a clear in the same cycle leaves it high.
struct Sweep {
  uint32_t bit = 0;
  std::function<size_t()> issue;         // posts the command, returns the transfer
  std::function<bool()> finished;        // command and its event are over
};

struct IrqWatch {
  bool watching = false;
  bool irq_seen = false;
  uint64_t irq_edge = 0;
};

void sweep_clear(Harness& h, const Sweep& sweep, const char* name) {
  auto watch = std::make_shared<IrqWatch>();
  h.add_monitor([watch](Harness& edge) {
    if (watch->watching && edge.irq() && !watch->irq_seen) {
      watch->irq_seen = true;
      watch->irq_edge = edge.cycle();
    }
  });
  bool& watching = watch->watching;
  bool& irq_seen = watch->irq_seen;
  uint64_t& irq_edge = watch->irq_edge;
  write_ok(h, Master::kApb, kIrqEn, sweep.bit);

  // Reference delay from the command's PREADY to the event
  write_ok(h, Master::kApb, kIrqStatus, 0xF);
  watching = true;
  irq_seen = false;
  size_t index = sweep.issue();
  h.apb().wait_idle();
  const uint64_t issued = h.apb().results()[index].end_cycle;
  check(h.run_until([&] { return irq_seen; }, 20000), "%s: reference event never raised o_irq", name);
  const uint64_t delay = irq_edge - issued;
  h.run_until(sweep.finished, 20000);
  watching = false;

  int64_t lowest = 1000;
  int64_t highest = -1000;
  std::vector<int64_t> covered;
  for (int offset = -8; offset <= 4; ++offset) {
    write_ok(h, Master::kApb, kIrqStatus, 0xF);
    h.clock(3);
    check(!h.irq(), "%s: o_irq high after the clear", name);
    irq_seen = false;
    watching = true;
    index = sweep.issue();
    h.apb().wait_idle();
    const uint64_t command = h.apb().results()[index].end_cycle;
    const uint64_t target = command + delay + offset;
    // A clear posted now is seen apb_lead - R + kAcceptLat cycles later
    const uint64_t seen_lead = apb_lead(h) - reg_lat(h) + kAcceptLat;
    h.run_until([&] { return h.cycle() + seen_lead - 2 >= target; }, delay + 10);
    const size_t clear = h.apb().post(apb_transfer(true, kIrqStatus, sweep.bit));
    h.apb().wait_idle();
    const uint64_t cleared = apb_accepted(h, h.apb().results()[clear]);
    check(h.run_until(sweep.finished, 20000), "%s: command did not finish", name);
    h.clock(10);
    watching = false;
    const int64_t event = static_cast<int64_t>(irq_seen ? irq_edge : command + delay);
    const int64_t relative = static_cast<int64_t>(cleared) - event;
    lowest = std::min(lowest, relative);
    highest = std::max(highest, relative);
    covered.push_back(relative);
    check(irq_seen, "%s: clear %lld cycles from the event, o_irq never rose", name, static_cast<long long>(relative));
    const bool bit = (read_ok(h, Master::kApb, kIrqStatus) & sweep.bit) != 0;
    if (relative <= -3) check(bit, "%s: clear %lld cycles before the event left the bit clear", name,
                              static_cast<long long>(relative));
    if (relative >= 3) check(!bit, "%s: clear %lld cycles after the event left the bit set", name,
                             static_cast<long long>(relative));
    check(h.irq() == bit, "%s: o_irq %d with IRQ_STATUS bit %d", name, h.irq(), bit);
  }
  for (int64_t relative = -2; relative <= 2; ++relative) {
    check(std::find(covered.begin(), covered.end(), relative) != covered.end(),
          "%s: no clear %lld cycles from the event (swept %lld to %lld)", name, static_cast<long long>(relative),
          static_cast<long long>(lowest), static_cast<long long>(highest));
  }
  note("%s: event %llu cycles after the command, clears swept from %lld to %+lld", name,
       static_cast<unsigned long long>(delay), static_cast<long long>(lowest), static_cast<long long>(highest));
}

void test_irq_set_wins() {
  auto h = make_harness(704, case_bound(0));
  const std::vector<uint64_t> program = {element(false, false, kLinear, 0, {kW0}), end()};
  const RunConfig config = make_config(*h, mode_of(kSrcUcode), 0x8, program);
  const RunOutcome want = predict(*h, config);
  arm(*h, case_bound(14 * run_bound(want)));
  load_program(*h, config);
  setup_run(*h, config.mode, config.inst_sel);

  Sweep done;
  done.bit = kIrqDone;
  done.issue = [&] { return h->apb().post(apb_transfer(true, kCtrl, kStart)); };
  done.finished = [&] { return h->done() && !h->busy(); };
  sweep_clear(*h, done, "done");

  Sweep fuse;
  fuse.bit = kIrqFuse;
  fuse.issue = [&] { return h->apb().post(apb_transfer(true, kFuseCmd, kCmdRead)); };
  uint64_t finished_at = 0;
  fuse.finished = [&] {
    if (finished_at == 0) finished_at = h->cycle() + 60;
    if (h->cycle() < finished_at) return false;
    finished_at = 0;
    return true;
  };
  sweep_clear(*h, fuse, "fuse READ");
}

// Each ending sets exactly its IRQ_STATUS bits, and o_irq is the OR of the enabled ones
void check_irq_status(Harness& h, uint32_t expected, const char* ending) {
  const uint32_t run_status = read_ok(h, Master::kApb, kStatus);
  check(h.busy() == ((run_status & kStBusy) != 0) && h.done() == ((run_status & kStDone) != 0) &&
            h.fail() == ((run_status & kStFail) != 0) && h.repair_valid() == ((run_status & kStRepairValid) != 0),
        "%s: o_busy %d o_done %d o_fail %d o_repair_valid %d with STATUS 0x%08x", ending, h.busy(), h.done(), h.fail(),
        h.repair_valid(), run_status);
  const uint32_t status = read_ok(h, Master::kApb, kIrqStatus);
  check(status == expected, "%s: IRQ_STATUS 0x%x, expected 0x%x", ending, status, expected);
  for (uint32_t enable = 0; enable < 16; ++enable) {
    write_ok(h, Master::kApb, kIrqEn, enable);
    h.clock(2);
    check(h.irq() == ((status & enable) != 0), "%s: o_irq %d with IRQ_STATUS 0x%x and IRQ_EN 0x%x", ending,
          h.irq(), status, enable);
  }
  write_ok(h, Master::kApb, kIrqEn, 0);
  write_ok(h, Master::kApb, kIrqStatus, 0);
  check(read_ok(h, Master::kApb, kIrqStatus) == status, "%s: writing 0 to IRQ_STATUS changed it", ending);
  for (uint32_t bit = 1; bit < 16; bit <<= 1) {
    write_ok(h, Master::kApb, kIrqStatus, bit | 0xFFFFFFF0u);
    const uint32_t left = read_ok(h, Master::kApb, kIrqStatus);
    check(left == (status & ~(bit * 2 - 1)), "%s: clearing bit 0x%x left 0x%x", ending, bit, left);
  }
}

void test_irq_events() {
  auto h = make_harness(705, case_bound(0));
  h->mem(3).add_fault(saf(5, 1, true));
  const RunConfig clean = make_config(*h, mode_of(kSrcUcode), 0x40, write_read());
  const RunConfig failing = make_config(*h, mode_of(kSrcUcode), 0x8, write_read());
  arm(*h, case_bound(10 * run_bound(predict(*h, failing))));
  load_program(*h, clean);
  write_ok(*h, Master::kApb, kIrqEn, 0xFFFFFFFF);
  check(read_ok(*h, Master::kApb, kIrqEn) == 0xF, "IRQ_EN reserved bits");
  write_ok(*h, Master::kApb, kIrqEn, 0);
  check(read_ok(*h, Master::kApb, kIrqStatus) == kIrqFuse, "IRQ_STATUS 0x%x after the power-on load",
        read_ok(*h, Master::kApb, kIrqStatus));
  write_ok(*h, Master::kApb, kIrqStatus, 0xF);

  const RunResult clean_run = h->run(spec_of(clean));
  check((clean_run.status & kStSticky) == kStDone, "clean run STATUS 0x%08x", clean_run.status);
  check_irq_status(*h, kIrqDone, "clean run");

  const RunResult failing_run = h->run(spec_of(failing));
  check((failing_run.status & kStSticky) == (kStDone | kStFail), "failing run STATUS 0x%08x", failing_run.status);
  check_irq_status(*h, kIrqDone, "failing run");

  const std::vector<uint64_t> erroring = {element(false, false, kLinear, 0, {kW0}), illegal_opcode()};
  check(!h->load_ucode(erroring), "load");
  h->run(spec_of(make_config(*h, mode_of(kSrcUcode), 0x8, erroring)));
  check_irq_status(*h, kIrqDone | kIrqError, "error 1");

  const RunResult empty = h->run(spec_of(make_config(*h, kMarchCm, 0)));
  check(empty.err_code == kErrNoInstance, "error 6 run code %u", empty.err_code);
  check_irq_status(*h, kIrqDone | kIrqError, "error 6");

  check(!h->load_ucode({pause(100000), end()}), "load");
  check(!h->start(spec_of(make_config(*h, mode_of(kSrcUcode), 0x8))), "START");
  h->clock(100);
  write_ok(*h, Master::kApb, kCtrl, kAbort);
  check(wait_run_end(*h, 500), "ABORT did not end the run");
  check_irq_status(*h, kIrqDone, "aborted run");

  // Stop mode stops at the first record, then ABORT
  check(!h->load_ucode(write_read()), "load");
  check(!h->start(spec_of(make_config(*h, mode_of(kSrcUcode) | stop_bits(0), 0x8))), "START in stop mode");
  check(h->run_until([&] { return (h->reg_read(kStatus) & kStStopped) != 0; }, 5000), "never stopped");
  check_irq_status(*h, kIrqStopped, "stop");
  write_ok(*h, Master::kApb, kIrqStatus, 0xF);
  write_ok(*h, Master::kApb, kCtrl, kAbort);
  check(wait_run_end(*h, 500), "ABORT did not end the stopped run");
  check_irq_status(*h, kIrqDone, "ABORT while stopped");

  write_ok(*h, Master::kApb, kFuseCmd, kCmdRead);
  check(wait_fuse_idle(*h, 1000), "READ did not end");
  check_irq_status(*h, kIrqFuse, "fuse READ");
}

// FUSE TIMING REGISTERS
struct Strobe {
  uint64_t start = 0;
  uint32_t length = 0;
};

struct StrobeLog {
  std::vector<Strobe> strobes;
  bool high = false;
  uint64_t overlap = 0;  // sense and program together
  std::function<void(const Strobe&)> on_start;
};

void watch_strobes(Harness& h, StrobeLog& log) {
  h.add_monitor([&log](Harness& edge) {
    const bool sense = edge.dut().o_fuse_sense;
    if (sense && edge.dut().o_fuse_pgm) ++log.overlap;
    if (sense && !log.high) {
      log.strobes.push_back({edge.cycle(), 0});
      if (log.on_start) log.on_start(log.strobes.back());
    }
    if (sense && !log.strobes.empty()) ++log.strobes.back().length;
    log.high = sense;
  });
}

// Cycles from the command seen to the cycle of the first FUSE_STATUS read with busy
// 0, so at most the busy time plus the back-to-back distance of the polls
uint64_t fuse_command(Harness& h, uint32_t command, uint32_t* status) {
  const ApbBfm::Transfer write = apb_now(h, true, kFuseCmd, command);
  check(accepted(write), "FUSE_CMD 0x%x refused", command);
  const uint64_t seen = apb_accepted(h, write);
  uint64_t idle = seen;
  for (int poll = 0; poll < 200000; ++poll) {
    const ApbBfm::Transfer read = apb_now(h, false, kFuseStatus);
    if (!(read.rdata & kFsBusy)) {
      idle = apb_performed(h, read);
      *status = read.rdata;
      break;
    }
  }
  return idle - seen;
}

void test_fuse_sense_zero() {
  StrobeLog log;
  auto h = make_harness(706, case_bound(0));
  const uint32_t chain_len = chain_length(*h);
  std::vector<fuse::InstSpares> spares;
  for (int i = 0; i < h->num_inst(); ++i) spares.push_back({h->shape(i).spare_rows, h->shape(i).spare_cols});
  fuse::Record column;
  column.inst = 3;
  column.repair.cols[0] = {true, 5};
  fuse::Record row;
  row.inst = 1;
  row.repair.rows[2] = {true, 17};
  fuse::Image image;
  image.append({row, column});
  const fuse::LoadResult model = fuse::load(image.raw, spares);
  check(!model.corrupt() && model.records == 2, "image model: %s", model.reason.c_str());
  const uint64_t bound = 256 * (1 + 3) + 4 + (chain_len + 16);
  arm(*h, case_bound(4 * bound + 3 * 256 * 11 + 20000));
  watch_strobes(*h, log);

  // Sense length 0 acts as 1
  uint64_t busy[2] = {};
  size_t strobes[2] = {};
  for (const uint32_t sense : {0u, 1u}) {
    write_ok(*h, Master::kApb, kFuseSense, sense);
    write_ok(*h, Master::kApb, kFuseRetry, 0);
    h->fuse().sense_cycles = sense;
    h->fuse().array = image.raw;
    h->fuse().violations = 0;
    log.strobes.clear();
    uint32_t status = 0;
    busy[sense] = fuse_command(*h, kCmdLoad, &status);
    strobes[sense] = log.strobes.size();
    const uint32_t wrong = static_cast<uint32_t>(std::count_if(
        log.strobes.begin(), log.strobes.end(), [](const Strobe& strobe) { return strobe.length != 1; }));
    check(wrong == 0, "FUSE_SENSE %u: %u of %zu strobes not one cycle long", sense, wrong, log.strobes.size());
    check(fuse_result(status) == kResultOk && (status & kFsApplied) && !(status & (kFsCorrupt | kFsBlank)) &&
              fuse_attempts(status) == 1,
          "FUSE_SENSE %u: FUSE_STATUS 0x%04x after LOAD", sense, status);
    check(busy[sense] <= bound + apb_back_to_back(*h), "FUSE_SENSE %u: LOAD busy %llu cycles, bound %llu", sense,
          static_cast<unsigned long long>(busy[sense]), static_cast<unsigned long long>(bound));
    for (int i = 0; i < h->num_inst(); ++i) {
      const RepairWord want = model.applied[i];
      check(h->mem_port(i).repair == want, "FUSE_SENSE %u: o_mem_repair of instance %d not the record", sense, i);
    }
    check(read_ok(*h, Master::kApb, kFuseImage) == model.fuse_image_reg(), "FUSE_SENSE %u: FUSE_IMAGE 0x%08x, model 0x%08x",
          sense, read_ok(*h, Master::kApb, kFuseImage), model.fuse_image_reg());
    check(h->fuse().violations == 0, "FUSE_SENSE %u: %llu port violations", sense,
          static_cast<unsigned long long>(h->fuse().violations));
  }
  const uint64_t spacing = apb_back_to_back(*h);  // of the polls
  check(busy[0] + spacing >= busy[1] && busy[1] + spacing >= busy[0] && strobes[0] == strobes[1],
        "LOAD with FUSE_SENSE 0 took %llu cycles and %zu strobes, with 1 %llu and %zu",
        static_cast<unsigned long long>(busy[0]), strobes[0], static_cast<unsigned long long>(busy[1]), strobes[1]);

  // READ with sense length 0
  write_ok(*h, Master::kApb, kFuseSense, 0);
  h->fuse().sense_cycles = 0;
  write_ok(*h, Master::kApb, kFuseAddr, 0);
  uint32_t status = 0;
  fuse_command(*h, kCmdRead, &status);
  const uint32_t data = read_ok(*h, Master::kApb, kFuseRdata);
  const uint32_t raw_check = read_ok(*h, Master::kApb, kFuseRcheck);
  check(data == static_cast<uint32_t>(image.raw[0]) && raw_check == ((image.raw[0] >> 32) & 0x7F),
        "READ of word 0 with FUSE_SENSE 0: 0x%08x 0x%03x, expected %s", data, raw_check,
        fuse::hex_word(image.raw[0]).c_str());

  // A FUSE_SENSE write in mid-strobe takes effect from the next strobe
  write_ok(*h, Master::kApb, kFuseSense, 8);
  write_ok(*h, Master::kApb, kFuseRetry, 0);
  h->fuse().sense_cycles = 8;
  h->fuse().array.fill(0);
  h->fuse().violations = 0;
  log.strobes.clear();
  uint64_t written = 0;
  log.on_start = [&](const Strobe& strobe) {
    if (written != 0 && strobe.start > written) h->fuse().sense_cycles = 3;
  };
  write_ok(*h, Master::kApb, kFuseCmd, kCmdLoad);
  h->run_until([&] { return log.strobes.size() >= 20 && log.high; }, 5000);
  const ApbBfm::Transfer change = apb_now(*h, true, kFuseSense, 3);
  written = apb_accepted(*h, change);
  check(wait_fuse_idle(*h, 20000), "LOAD did not end");
  log.on_start = nullptr;
  int old_length = 0;
  int new_length = 0;
  for (const Strobe& strobe : log.strobes) {
    if (strobe.start + strobe.length <= change.setup_cycle) continue;
    if (strobe.start < change.setup_cycle) {
      check(strobe.length == 8, "strobe in flight at the FUSE_SENSE write is %u cycles, expected 8", strobe.length);
      ++old_length;
    } else if (strobe.start > written) {
      if (strobe.length != 3 && ++new_length <= 3) {
        check(false, "strobe at +%llu after the FUSE_SENSE write is seen is %u cycles, expected 3",
              static_cast<unsigned long long>(strobe.start - written), strobe.length);
      }
    }
  }
  const size_t later = static_cast<size_t>(std::count_if(log.strobes.begin(), log.strobes.end(),
                                                         [&](const Strobe& strobe) { return strobe.start > written; }));
  check(old_length == 1 && later > 200, "%d strobes in flight at the write, %zu after it", old_length, later);
  const uint32_t after = read_ok(*h, Master::kApb, kFuseStatus);
  check(fuse_result(after) == kResultOk && (after & kFsBlank), "blank LOAD across the FUSE_SENSE change: 0x%04x",
        after);
  check(log.overlap == 0, "sense and program high together in %llu cycles",
        static_cast<unsigned long long>(log.overlap));
}

// MICROCODE RESERVED FIELDS
// Every reserved field set to ones gives the run of the clean program
void test_ucode_reserved() {
  auto h = make_harness(710, case_bound(0));
  h->mem(3).add_fault(saf(33, 6, true));
  h->mem(6).add_fault(saf(100, 30, false));
  const uint64_t element_spare = uint64_t(1) << 24;
  const uint64_t low_28 = (uint64_t(1) << 28) - 1;
  const uint64_t low_44 = (uint64_t(1) << 44) - 1;
  const uint64_t pause_spare = uint64_t(0xFFF) << 32;
  const std::vector<uint64_t> clean = {element(false, false, kLinear, 0, {kW0}),
                                       bg_begin((1u << kChecker) | (1u << kWalkOnes), 3),
                                       rep_begin(1),
                                       element(false, true, kLinear, 0, {kW1, kR1}),
                                       rep_end(),
                                       element(true, false, kComplement, 0, {kR1, kW0}),
                                       bg_end(),
                                       pause(10),
                                       element(false, false, kLinear, 0, {kR0}),
                                       end()};
  const std::vector<uint64_t> filled = {clean[0] | element_spare, clean[1] | low_28, clean[2] | low_28,
                                        clean[3] | element_spare, clean[4] | low_44, clean[5] | element_spare,
                                        clean[6] | low_44, clean[7] | pause_spare, clean[8] | element_spare,
                                        clean[9] | low_44};
  const uint32_t sel = 0x48;
  const RunConfig config = make_config(*h, mode_of(kSrcUcode), sel, clean);
  const RunOutcome want = predict(*h, config);
  arm(*h, case_bound(2 * run_bound(want)));
  check(!h->load_ucode(filled), "load");
  const RunResult result = h->run(spec_of(config));
  compare_fail_counts(*h, result, want, "reserved fields set");
  check(result.err_code == 0 && want.err_code == 0 && result.steps == want.steps, "code %u STEPS %u, model %u",
        result.err_code, result.steps, want.steps);
  check(want.fail_count[3] > 0 && want.fail_count[6] > 0, "the model sees no fail");

  // END with frames left on the stack ends without error
  const std::vector<uint64_t> open_loops = {rep_begin(0), bg_begin(1u << kChecker), element(false, false, kLinear, 0, {kW0}),
                                            end()};
  const RunConfig open_config = make_config(*h, mode_of(kSrcUcode), sel, open_loops);
  const RunOutcome open_want = predict(*h, open_config);
  check(!h->load_ucode(open_loops), "load");
  const RunResult open_result = h->run(spec_of(open_config));
  check(!open_result.timeout && open_result.err_code == 0 && (open_result.status & kStError) == 0 &&
            open_result.steps == 4 && open_want.steps == 4,
        "END with two frames: STATUS 0x%08x STEPS %u model %u", open_result.status, open_result.steps,
        open_want.steps);
}

// ERROR PRECEDENCE AND GROUPS
struct PrecedenceCase {
  const char* name;
  std::vector<uint64_t> program;
  uint32_t step_budget;
  uint32_t expected;
};

void test_error_precedence() {
  auto h = make_harness(707, case_bound(0));
  std::vector<uint64_t> pauses(64, pause(0));
  const std::vector<PrecedenceCase> cases = {
      {"budget before illegal opcode", {element(false, false, kLinear, 0, {kW0}), illegal_opcode()}, 1,
       kErrStepBudget},
      {"budget before counter range", pauses, 64, kErrStepBudget},
      {"counter range with budget left", pauses, 65, kErrPcRange},
      {"illegal empty mask before overflow",
       {rep_begin(0), rep_begin(0), rep_begin(0), rep_begin(0), bg_begin(0), end()}, 0x100000, kErrIllegal},
      {"budget before empty mask", {bg_begin(0), bg_end(), end()}, 0, kErrStepBudget},
      {"budget before overflow", {rep_begin(0), rep_begin(0), rep_begin(0), rep_begin(0), rep_begin(0), end()}, 4,
       kErrStepBudget},
      {"budget before underflow", {pause(0), rep_end(), end()}, 1, kErrStepBudget},
      {"illegal opcode 0xF after a loop", {rep_begin(1), pause(0), rep_end(), uint64_t(0xF) << 44}, 0x100000,
       kErrIllegal},
  };
  uint64_t total = 0;
  for (const PrecedenceCase& item : cases) {
    RunSpec spec;
    spec.mode = mode_of(kSrcUcode);
    spec.inst_sel = 0x8;
    spec.step_budget = item.step_budget;
    total += run_bound(predict(*h, spec, item.program));
  }
  arm(*h, case_bound(total + 8 * march_cm_bound(*h, 0x3)));
  for (const PrecedenceCase& item : cases) {
    check(!h->load_ucode(item.program), "%s: load", item.name);
    RunSpec spec;
    spec.mode = mode_of(kSrcUcode);
    spec.inst_sel = 0x8;
    spec.step_budget = item.step_budget;
    spec.timeout_cycles = 200000;
    const RunOutcome want = predict(*h, spec, item.program);
    const RunResult result = h->run(spec);
    check(!result.timeout && (result.status & (kStDone | kStError | kStAborted)) == (kStDone | kStError) &&
              result.err_code == item.expected,
          "%s: STATUS 0x%08x code %u, expected %u", item.name, result.status, result.err_code, item.expected);
    check(want.err_code == item.expected, "%s: model code %u, specification %u", item.name, want.err_code,
          item.expected);
    check(result.steps == want.steps, "%s: STEPS %u model %u", item.name, result.steps, want.steps);
  }

  // Budget 12 puts instances 0 and 1 in two groups, and an error ends the run in the first
  h->mem(1).add_fault(saf(9, 3, true));
  const std::vector<uint64_t> program = {element(false, false, kLinear, 0, {kW0}),
                                         element(false, false, kLinear, 0, {kR0}), illegal_opcode()};
  RunSpec spec;
  spec.mode = mode_of(kSrcUcode);
  spec.inst_sel = 0x3;
  spec.toggle_budget = 12;
  const RunOutcome want = predict(*h, spec, program);
  check(want.groups == std::vector<uint32_t>({0x1, 0x2}), "model groups");
  int second_group_accesses = 0;
  bool watching = true;
  h->add_monitor([&](Harness& edge) {
    if (watching && edge.mem_port(1).test_mode && edge.mem_port(1).ce) ++second_group_accesses;
  });
  check(!h->load_ucode(program), "load");
  const RunResult result = h->run(spec);
  watching = false;
  check(result.err_code == kErrIllegal && (result.status & kStError), "two groups: STATUS 0x%08x", result.status);
  check(result.fail_count[1] == 0 && result.inst_fail == 0, "second group ran: FAIL_COUNT[1] %u INST_FAIL 0x%x",
        result.fail_count[1], result.inst_fail);
  check(second_group_accesses == 0, "instance 1 accessed %d times by the test", second_group_accesses);
  check(read_ok(*h, Master::kApb, kGroup) == 0x1, "GROUP 0x%x after the error in the first group",
        read_ok(*h, Master::kApb, kGroup));
  compare_fail_counts(*h, result, want, "error in the first group");
}

// START RIGHT AFTER A SELECTION OR BUDGET WRITE
// Every selected instance stays in test mode for the whole run, so the groups
// show in the test accesses of instances 0 and 1
struct PairWatch {
  bool watching = true;
  uint64_t first[2] = {0, 0};
  uint64_t last[2] = {0, 0};
  bool together() const { return first[0] <= last[1] && first[1] <= last[0]; }
};

void test_start_after_select() {
  auto h = make_harness(708, case_bound(0));
  h->mem(3).add_fault(saf(100, 2, true));
  h->mem(1).add_fault(saf(300, 40, true));
  const std::vector<uint64_t> program = write_read();
  const RunConfig base = make_config(*h, mode_of(kSrcUcode), 0x40, program);
  arm(*h, case_bound(12 * run_bound(predict(*h, make_config(*h, mode_of(kSrcUcode), 0x3, program)))));
  load_program(*h, base);
  setup_run(*h, base.mode, 0x40);
  h->clock(50);

  // INST_SEL and START in consecutive transfers
  RunConfig config = make_config(*h, mode_of(kSrcUcode), 0x8, program);
  RunOutcome want = predict(*h, config);
  h->apb().post(apb_transfer(true, kInstSel, 0x8));
  const size_t start = h->apb().post(apb_transfer(true, kCtrl, kStart));
  h->apb().wait_idle();
  check(accepted(h->apb().results()[start]), "START right after INST_SEL refused");
  RunResult result = h->wait_done(2 * run_bound(want), h->cycle());
  compare_fail_counts(*h, result, want, "START right after INST_SEL");
  check(read_ok(*h, Master::kApb, kGroup) == 0x8, "GROUP 0x%x", read_ok(*h, Master::kApb, kGroup));

  // TOGGLE_BUDGET and START in consecutive transfers
  struct BudgetCase {
    uint32_t budget;
    uint32_t overweight;
  };
  for (const BudgetCase& item : {BudgetCase{12, 0}, BudgetCase{9, 0x2}, BudgetCase{0xFFFF, 0}}) {
    write_ok(*h, Master::kApb, kToggleBudget, 0xFFFF);
    write_ok(*h, Master::kApb, kInstSel, 0x3);
    h->clock(50);
    config = make_config(*h, mode_of(kSrcUcode), 0x3, program, item.budget);
    want = predict(*h, config);
    auto pair = std::make_shared<PairWatch>();
    h->add_monitor([pair](Harness& edge) {
      if (!pair->watching) return;
      for (int i = 0; i < 2; ++i) {
        if (!edge.mem_port(i).test_mode || !edge.mem_port(i).ce) continue;
        if (pair->first[i] == 0) pair->first[i] = edge.cycle();
        pair->last[i] = edge.cycle();
      }
    });
    h->apb().post(apb_transfer(true, kToggleBudget, item.budget));
    const size_t go = h->apb().post(apb_transfer(true, kCtrl, kStart));
    h->apb().wait_idle();
    check(accepted(h->apb().results()[go]), "budget %u: START right after TOGGLE_BUDGET refused", item.budget);
    result = h->wait_done(2 * run_bound(want), h->cycle());
    h->clock(4);
    pair->watching = false;
    const std::string label = "START right after TOGGLE_BUDGET " + std::to_string(item.budget);
    compare_fail_counts(*h, result, want, label.c_str());
    const bool one_group = want.groups.size() == 1;
    const bool seen = pair->first[0] != 0 && pair->first[1] != 0;
    check(seen && pair->together() == one_group, "%s: instances 0 and 1 tested %s, expected %s", label.c_str(),
          pair->together() ? "together" : "apart", one_group ? "together" : "apart");
    const uint32_t overweight = read_ok(*h, Master::kApb, kOverweight);
    check(overweight == item.overweight && want.overweight == item.overweight &&
              ((result.status & kStOverweight) != 0) == (item.overweight != 0),
          "%s: OVERWEIGHT 0x%x STATUS 0x%08x, expected 0x%x", label.c_str(), overweight, result.status,
          item.overweight);
  }
}

// DEFAULT BUILD TABLE
// The shapes the harness reads from the build against the specification's table
enum class ColumnMap { kIdentity, kGray };
enum class BitMap { kIdentity, kPairSwap, kReverse };

struct TableRow {
  uint32_t depth, width, banks, rows, colmux, aw, read_lat;
  bool ecc, byte_write;
  uint32_t spare_rows, spare_cols, weight;
  ColumnMap col_map;
  BitMap bit_map;
};

void test_default_table() {
  auto h = make_harness(711, case_bound(0));
  const TableRow table[] = {
      {4096, 32, 1, 1024, 4, 12, 1, false, false, 2, 1, 8, ColumnMap::kGray, BitMap::kIdentity},
      {2048, 64, 1, 256, 8, 11, 2, false, false, 4, 2, 12, ColumnMap::kIdentity, BitMap::kPairSwap},
      {1024, 16, 1, 256, 4, 10, 3, false, false, 1, 0, 3, ColumnMap::kGray, BitMap::kReverse},
      {512, 8, 1, 64, 8, 9, 1, false, false, 0, 2, 1, ColumnMap::kIdentity, BitMap::kIdentity},
      {640, 64, 1, 160, 4, 10, 2, true, false, 2, 2, 10, ColumnMap::kIdentity, BitMap::kIdentity},
      {1536, 144, 1, 384, 4, 11, 3, false, false, 4, 2, 24, ColumnMap::kGray, BitMap::kPairSwap},
      {256, 40, 2, 32, 4, 8, 2, false, true, 1, 1, 4, ColumnMap::kIdentity, BitMap::kIdentity},
      {8192, 20, 2, 512, 8, 13, 1, false, false, 3, 0, 5, ColumnMap::kGray, BitMap::kIdentity},
  };
  check(h->num_inst() == 8 && h->num_rom() == 1 && h->fabric_lat() == 1, "%d instances, %d ROMs, FABRIC_LAT %d",
        h->num_inst(), h->num_rom(), h->fabric_lat());
  for (int i = 0; i < h->num_inst() && i < 8; ++i) {
    const TableRow& row = table[i];
    const InstShape& shape = h->shape(i);
    check(shape.depth == row.depth && shape.width == row.width && shape.banks == row.banks && shape.rows == row.rows &&
              shape.colmux == row.colmux && shape.aw() == row.aw && shape.read_lat == row.read_lat &&
              shape.ecc == row.ecc && shape.byte_write == row.byte_write && shape.spare_rows == row.spare_rows &&
              shape.spare_cols == row.spare_cols && shape.weight == row.weight,
          "instance %d: %u x %u, %u banks, %u rows, mux %u, aw %u, latency %u, ECC %d, byte write %d, spares %u/%u, "
          "weight %u",
          i, shape.depth, shape.width, shape.banks, shape.rows, shape.colmux, shape.aw(), shape.read_lat, shape.ecc,
          shape.byte_write, shape.spare_rows, shape.spare_cols, shape.weight);
    int wrong = 0;
    for (uint32_t c = 0; c < shape.colmux && c < 16; ++c) {
      const uint32_t want = row.col_map == ColumnMap::kGray ? (c ^ (c >> 1)) : c;
      wrong += shape.col_map[c] != want;
    }
    for (uint32_t b = 0; b < shape.width && b < 144; ++b) {
      uint32_t want = b;
      if (row.bit_map == BitMap::kPairSwap) want = b ^ 1;
      if (row.bit_map == BitMap::kReverse) want = shape.width - 1 - b;
      wrong += shape.bit_map[b] != want;
    }
    check(wrong == 0, "instance %d: %d scramble map entries differ from the table", i, wrong);
  }
  check(h->num_rom() < 1 || (h->rom_shape(0).depth == 1024 && h->rom_shape(0).width == 32), "ROM %u x %u",
        h->rom_shape(0).depth, h->rom_shape(0).width);
  check(chain_length(*h) == 413, "CHAIN_LEN %u", chain_length(*h));
}

// REGISTER FIELDS
struct Field {
  uint32_t addr;
  uint32_t mask;
  const char* name;
};

void test_register_fields() {
  auto h = make_harness(709, case_bound(0));
  const Field fields[] = {
      {kMode, 0x0003F81F, "MODE"},          {kInstSel, 0xFF, "INST_SEL"},
      {kToggleBudget, 0xFFFF, "TOGGLE_BUDGET"}, {kStepBudget, 0xFFFFFFFF, "STEP_BUDGET"},
      {kUcodeAddr, 0x3F, "UCODE_ADDR"},     {kUcodeLo, 0xFFFFFFFF, "UCODE_LO"},
      {kIrqEn, 0xF, "IRQ_EN"},              {kByteMask, 0x3FFFF, "BYTE_MASK"},
      {kChainInst, 0x1F, "CHAIN_INST"},     {kChainWord, 0xFFFFFFFF, "CHAIN_WORD0"},
      {kChainWord + 1, 0xFFFFFFFF, "CHAIN_WORD1"}, {kChainWord + 2, 0x3FFFFFFF, "CHAIN_WORD2"},
      {kFuseRetry, 0x0F0F, "FUSE_RETRY"},   {kFuseSense, 0xFF, "FUSE_SENSE"},
      {kFusePulse, 0xFFFF, "FUSE_PULSE"},   {kFuseAddr, 0xFF, "FUSE_ADDR"},
      {kMisrPoly, 0xFFFFFFFF, "MISR_POLY"}, {kRomSel, 0x1, "ROM_SEL"},
      {kRomExp, 0xFFFFFFFF, "ROM_EXP[0]"},  {kRomExp + 1, 0, "ROM_EXP[1]"},
      {kRomExp + 2, 0, "ROM_EXP[2]"},       {kRomExp + 3, 0, "ROM_EXP[3]"},
  };
  for (const Field& field : fields) {
    for (const uint32_t value : {0xFFFFFFFFu, 0xA5A5A5A5u, 0u}) {
      const RegResult write = h->reg(Master::kApb, true, field.addr, value);
      if (field.mask != 0) check(write.ok(), "%s write 0x%08x refused", field.name, value);
      check(write.rdata == 0, "%s write returned PRDATA 0x%08x", field.name, write.rdata);
      const uint32_t read = read_ok(*h, Master::kApb, field.addr);
      check(read == (value & field.mask), "%s wrote 0x%08x read 0x%08x, expected 0x%08x", field.name, value, read,
            value & field.mask);
    }
  }

  // UCODE_HI keeps bits 15:0
  write_ok(*h, Master::kApb, kUcodeAddr, 0);
  write_ok(*h, Master::kApb, kUcodeHi, 0xFFFFFFFF);
  check(read_ok(*h, Master::kApb, kUcodeHi) == 0xFFFF, "UCODE_HI reserved bits");

  // Write-only registers read 0
  for (const uint32_t addr : {kCtrl, kChainCtrl, kFuseCmd}) {
    check(read_ok(*h, Master::kApb, addr) == 0, "write-only 0x%03x reads 0x%x", addr, read_ok(*h, Master::kApb, addr));
  }

  // More than one command bit is refused and starts nothing
  const uint32_t chain_before = read_ok(*h, Master::kApb, kChainStatus);
  const uint32_t fuse_before = read_ok(*h, Master::kApb, kFuseStatus);
  for (const uint32_t value : {0x3u, 0x5u, 0xCu, 0xFu}) {
    expect_write_refused(*h, Master::kApb, kChainCtrl, value, "with two or more commands");
    check(read_ok(*h, Master::kApb, kChainStatus) == chain_before, "CHAIN_CTRL 0x%x changed CHAIN_STATUS", value);
  }
  for (const uint32_t value : {0x3u, 0x9u, 0x6u, 0xFu, 0x13u}) {
    expect_write_refused(*h, Master::kApb, kFuseCmd, value, "with two or more commands");
    check(read_ok(*h, Master::kApb, kFuseStatus) == fuse_before, "FUSE_CMD 0x%x changed FUSE_STATUS", value);
  }
  for (const uint32_t value : {0x6u, 0x3u, 0x5u}) {
    expect_write_refused(*h, Master::kApb, kCtrl, value, "with two or more commands");
    check(!h->busy(), "CTRL 0x%x started a run", value);
  }

  // A write without a command bit is accepted and does nothing
  write_ok(*h, Master::kApb, kChainCtrl, 0);
  check(read_ok(*h, Master::kApb, kChainStatus) == chain_before, "CHAIN_CTRL 0 changed CHAIN_STATUS");
  write_ok(*h, Master::kApb, kFuseCmd, 0);
  write_ok(*h, Master::kApb, kFuseCmd, 0xFFFFFFF0u);
  h->clock(30);
  check(read_ok(*h, Master::kApb, kFuseStatus) == fuse_before, "FUSE_CMD with bits 3:0 clear changed FUSE_STATUS");

  // Bits 31:4 of FUSE_CMD are ignored, so 0x18 is a READ
  write_ok(*h, Master::kApb, kFuseSense, 8);
  write_ok(*h, Master::kApb, kFuseAddr, 7);
  h->fuse().array[7] = fuse::encode(0x12345678);
  write_ok(*h, Master::kApb, kFuseCmd, 0x10 | kCmdRead);
  check(wait_fuse_idle(*h, 1000), "READ did not end");
  check(read_ok(*h, Master::kApb, kFuseRdata) == 0x12345678, "FUSE_CMD 0x18 did not READ word 7");
  check(fuse_result(read_ok(*h, Master::kApb, kFuseStatus)) == kResultOk, "READ result");

  // Read-only registers refuse writes and keep their value
  for (const uint32_t addr : {kGroup, kPc, kOverweight, kLogCount, kLogOverflow, kLogTotal, kRaStatus, kRaVerdictLo,
                              kChainStatus, kFuseStatus, kFuseRdata, kFuseRcheck, kFuseImage, kRomStatus, kRomSig,
                              kLogRec}) {
    const uint32_t before = read_ok(*h, Master::kApb, addr);
    expect_write_refused(*h, Master::kApb, addr, ~before, "read-only");
    check(read_ok(*h, Master::kApb, addr) == before, "read-only 0x%03x changed by a write", addr);
  }
}

}  // namespace

// SUITE

int main(int argc, char** argv) {
  const std::vector<Case> cases = {
      {"test_mode_window", test_mode_window},
      {"status_at_start", test_status_at_start},
      {"ucode_kept", test_ucode_kept},
      {"start_after_select", test_start_after_select},
      {"irq_set_wins", test_irq_set_wins},
      {"irq_events", test_irq_events},
      {"fuse_sense_zero", test_fuse_sense_zero},
      {"error_precedence", test_error_precedence},
      {"ucode_reserved", test_ucode_reserved},
      {"register_fields", test_register_fields},
      {"default_table", test_default_table},
  };
  CaseHooks hooks;
  hooks.before = [] { harness_assertions = 0; };
  hooks.after = [] {
    check(harness_assertions == 0, "%llu assertion errors", static_cast<unsigned long long>(harness_assertions));
  };
  return run_selected(Arguments(argc, argv).names(), cases, {}, hooks);
}

#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "cmb_harness.h"
#include "cmb_ref_model.h"
#include "cmb_test_common.h"

using namespace cmb;
using namespace cmb::test;

namespace {

const uint32_t kMarchRaw = mode_of(kSrcOne, 1);

void wait_busy(Harness& h) { h.run_until([&] { return h.busy(); }, 2000); }

// START of March C- without waiting for done
void start_march(Harness& h, uint32_t sel) {
  RunSpec spec;
  spec.mode = kMarchCm;
  spec.inst_sel = sel;
  check(!h.start(spec), "START");
}

// REGISTER ACCESS

void test_reg_access(Master via) {
  auto h = make_harness(11 + static_cast<int>(via), case_bound(0));
  h->master = via;

  check(read_ok(*h, via, kId) == kIdValue, "ID");
  const uint32_t build = (h->num_inst() & 0x3F) | ((h->num_rom() & 7) << 8) |
                         (h->has_repair() << 16) | (h->has_diag() << 17) | (h->has_rom() << 18) |
                         (h->has_apb() << 19) | (h->has_transparent() << 20);
  const uint32_t build_read = read_ok(*h, via, kBuild);
  check(build_read == build, "BUILD 0x%08x expected 0x%08x", build_read, build);

  // Reset values
  check(read_ok(*h, via, kMode) == 0, "MODE reset");
  check(read_ok(*h, via, kInstSel) == h->all_inst_mask(), "INST_SEL reset");
  check(read_ok(*h, via, kToggleBudget) == 0xFFFF, "TOGGLE_BUDGET reset");
  check(read_ok(*h, via, kStepBudget) == 0x00100000, "STEP_BUDGET reset");
  check(read_ok(*h, via, kByteMask) == 0x3FFFF, "BYTE_MASK reset");
  check(read_ok(*h, via, kCtrl) == 0, "CTRL reads 0");

  // Read and write
  struct Rw {
    uint32_t addr;
    uint32_t value;
  };
  const Rw rw[] = {{kMode, 0x0001F80D},     {kInstSel, 0x5A & h->all_inst_mask()},
                   {kToggleBudget, 0x1234}, {kStepBudget, 0xDEADBEEF},
                   {kUcodeAddr, 0x2A},      {kUcodeLo, 0xA5C3F00F},
                   {kIrqEn, 0x5},           {kByteMask, 0x2A5A5}};
  for (const Rw& reg : rw) {
    write_ok(*h, via, reg.addr, reg.value);
    const uint32_t value = read_ok(*h, via, reg.addr);
    check(value == reg.value, "reg 0x%03x read 0x%08x wrote 0x%08x", reg.addr, value, reg.value);
  }
  write_ok(*h, via, kMode, 0);

  // UCODE_HI stores and steps the address
  write_ok(*h, via, kUcodeAddr, 63);
  write_ok(*h, via, kUcodeHi, 0x1234);
  check(read_ok(*h, via, kUcodeAddr) == 0, "UCODE_ADDR wraps 63 to 0");
  check(read_ok(*h, via, kUcodeHi) == 0x1234, "UCODE_HI holding register");

  // Unmapped and read-only
  std::vector<uint32_t> holes = {0x015u, 0x01Fu};
  if (!h->has_transparent()) holes.push_back(0x3FFu);
  for (const uint32_t addr : holes) {
    const RegResult read = h->reg(via, false, addr);
    check(read.done && read.error, "read of unmapped 0x%03x not refused", addr);
    expect_write_refused(*h, via, addr, 0);
  }
  for (const uint32_t addr : {kId, kBuild, kStatus, kRunCycles, kInstFail, kSteps}) {
    const uint32_t before = read_ok(*h, via, addr);
    expect_write_refused(*h, via, addr, ~before);
    check(read_ok(*h, via, addr) == before, "RO 0x%03x changed by a refused write", addr);
  }

  // ABORT while idle is a no-op
  write_ok(*h, via, kCtrl, kAbort);
  check((read_ok(*h, via, kStatus) & (kStBusy | kStAborted)) == 0, "ABORT while idle acted");
  // RESUME when not stopped
  expect_write_refused(*h, via, kCtrl, kResume);

  // APB write with a partial strobe writes nothing
  if (via == Master::kApb) {
    write_ok(*h, via, kIrqEn, 0x3);
    const RegResult partial = h->apb().access(true, kIrqEn, 0xC, 0x1);
    check(partial.error, "PSTRB 0x1 not refused");
    check(read_ok(*h, via, kIrqEn) == 0x3, "PSTRB 0x1 write changed IRQ_EN");
  }
  check_assertions(*h);
}

// BOTH MASTERS ON ONE REGISTER

void test_hammer() {
  auto h = make_harness(21, case_bound(0));
  ApbBfm& apb = h->apb();

  // APB writes a rising count while the TAP reads: TAP sees no value twice out of order
  write_ok(*h, Master::kApb, kUcodeLo, 0);
  apb.clear_results();
  const uint32_t writes = 4000;
  for (uint32_t v = 1; v <= writes; ++v) {
    ApbBfm::Transfer transfer;
    transfer.write = true;
    transfer.addr = kUcodeLo;
    transfer.wdata = v;
    apb.post(transfer);
  }
  uint32_t last = 0;
  int tap_reads = 0;
  while (!apb.idle() && tap_reads < 12) {
    const RegResult result = h->tap().reg_access(false, kUcodeLo, 0);
    check(result.ok(), "TAP read during APB writes not ok");
    check(result.rdata >= last && result.rdata <= writes, "TAP read %u after %u", result.rdata,
          last);
    last = result.rdata;
    ++tap_reads;
  }
  const bool overlapped = !apb.idle();
  apb.wait_idle();
  uint32_t max_waits = 0;
  for (const auto& transfer : apb.results()) {
    max_waits = std::max(max_waits, transfer.waits);
    check(!transfer.slverr, "APB write refused");
  }
  check(overlapped && tap_reads >= 3, "TAP accesses did not overlap APB traffic");
  int collisions = 0;
  for (const auto& transfer : apb.results()) collisions += transfer.waits > reg_lat(*h);
  check(collisions > 0, "no APB transfer met a TAP request in the same cycle");
  check(read_ok(*h, Master::kTap, kUcodeLo) == writes, "final value after APB writes");
  note("TAP reads during APB writes %d, last %u, APB max wait states %u, %d collisions",
       tap_reads, last, max_waits, collisions);
  // At most 2R wait states while the core is out of reset (APB slave)
  check(max_waits <= 2 * reg_lat(*h), "APB starved, %u wait states", max_waits);

  // APB reads back to back while the TAP writes: readers see the switch once
  apb.clear_results();
  write_ok(*h, Master::kApb, kUcodeLo, 0x11111111);
  apb.clear_results();
  for (int k = 0; k < 3000; ++k) {
    ApbBfm::Transfer transfer;
    transfer.addr = kUcodeLo;
    apb.post(transfer);
  }
  h->clock(50);
  const RegResult tap_write = h->tap().reg_access(true, kUcodeLo, 0x22222222);
  check(tap_write.ok(), "TAP write during APB reads not ok");
  check(!apb.idle(), "APB reads finished before the TAP write");
  apb.wait_idle();
  int switches = 0;
  uint32_t previous = 0x11111111;
  for (const auto& transfer : apb.results()) {
    check(transfer.rdata == 0x11111111 || transfer.rdata == 0x22222222, "APB read 0x%08x",
          transfer.rdata);
    if (transfer.rdata != previous) ++switches;
    previous = transfer.rdata;
    max_waits = std::max(max_waits, transfer.waits);
  }
  check(switches == 1 && previous == 0x22222222, "APB reads switched %d times", switches);
  collisions = 0;
  for (const auto& transfer : apb.results()) collisions += transfer.waits > reg_lat(*h);
  check(collisions > 0, "the TAP write met no APB request in the same cycle");
  // At most 2R wait states while the core is out of reset (APB slave)
  check(max_waits <= 2 * reg_lat(*h), "APB starved, %u wait states", max_waits);
  check_assertions(*h);
}

// WRITES REFUSED WHILE BUSY

void test_busy_refusals(Master via) {
  // The run is aborted, so only the register traffic counts
  auto h = make_harness(31 + static_cast<int>(via), case_bound(0));
  h->master = Master::kApb;
  const std::vector<uint64_t> program = {pause(0x00FFFFFF), end()};
  check(!h->load_ucode(program), "load");
  RunSpec spec;
  spec.mode = mode_of(kSrcUcode);
  spec.inst_sel = 0x1;
  check(!h->start(spec), "START refused");
  wait_busy(*h);
  check(h->busy(), "not busy");

  h->master = via;
  const uint32_t mode = read_ok(*h, via, kMode);
  const uint32_t sel = read_ok(*h, via, kInstSel);
  const uint32_t ucode_addr = read_ok(*h, via, kUcodeAddr);
  const uint32_t ucode_lo = read_ok(*h, via, kUcodeLo);
  expect_write_refused(*h, via, kMode, mode ^ 0x5);
  expect_write_refused(*h, via, kInstSel, sel ^ 0x3);
  expect_write_refused(*h, via, kToggleBudget, 0x10);
  expect_write_refused(*h, via, kStepBudget, 0x10);
  expect_write_refused(*h, via, kUcodeAddr, 7);
  expect_write_refused(*h, via, kUcodeLo, 0x12345678);
  expect_write_refused(*h, via, kUcodeHi, 0x1234);
  expect_write_refused(*h, via, kByteMask, 0x1);
  expect_write_refused(*h, via, kCtrl, kStart);
  expect_write_refused(*h, via, kCtrl, kResume);
  check(read_ok(*h, via, kMode) == mode, "MODE changed while busy");
  check(read_ok(*h, via, kInstSel) == sel, "INST_SEL changed while busy");
  check(read_ok(*h, via, kToggleBudget) == 0xFFFF, "TOGGLE_BUDGET changed while busy");
  check(read_ok(*h, via, kStepBudget) == 0x00100000, "STEP_BUDGET changed while busy");
  check(read_ok(*h, via, kUcodeAddr) == ucode_addr, "UCODE_ADDR changed while busy");
  check(read_ok(*h, via, kUcodeLo) == ucode_lo, "UCODE_LO changed while busy");
  check(read_ok(*h, via, kByteMask) == 0x3FFFF, "BYTE_MASK changed while busy");
  write_ok(*h, via, kIrqEn, 0x1);
  check((read_ok(*h, via, kStatus) & kStBusy) != 0, "STATUS.busy");
  check(h->busy(), "run ended by refused writes");

  write_ok(*h, via, kCtrl, kAbort);
  check(h->run_until([&] { return h->done() && !h->busy(); }, 200), "ABORT did not end the run");
  const uint32_t status = read_ok(*h, via, kStatus);
  check((status & (kStDone | kStAborted)) == (kStDone | kStAborted), "STATUS 0x%08x after abort",
        status);
  check(h->irq(), "done IRQ not raised with IRQ_EN.done");
  write_ok(*h, via, kIrqStatus, 0xF);
  check(!h->irq(), "IRQ not cleared");
  check_assertions(*h);
}

// ERROR CODES

struct ErrorCase {
  const char* name;
  std::vector<uint64_t> program;
  uint32_t expected;
  uint32_t step_budget;
};

void test_error_codes() {
  auto h = make_harness(41, case_bound(0));
  const uint64_t illegal = uint64_t(7) << 44;
  const uint64_t element_mode3 = element(false, false, 0, 0, {kW0}) | (uint64_t(3) << 40);
  std::vector<uint64_t> all_pause(64, pause(0));
  const std::vector<ErrorCase> cases = {
      {"illegal opcode 7", {element(false, false, kLinear, 0, {kW0}), illegal, end()}, kErrIllegal,
       0x100000},
      {"illegal opcode 15", {uint64_t(15) << 44}, kErrIllegal, 0x100000},
      {"element mode 3", {element_mode3, end()}, kErrIllegal, 0x100000},
      {"empty BG mask", {bg_begin(0), bg_end(), end()}, kErrIllegal, 0x100000},
      {"stack overflow",
       {rep_begin(1), rep_begin(1), rep_begin(1), rep_begin(1), rep_begin(1), pause(0), rep_end(),
        rep_end(), rep_end(), rep_end(), rep_end(), end()},
       kErrOverflow, 0x100000},
      {"underflow empty", {rep_end(), end()}, kErrUnderflow, 0x100000},
      {"underflow wrong kind", {rep_begin(1), bg_end(), end()}, kErrUnderflow, 0x100000},
      {"pc range", all_pause, kErrPcRange, 0x100000},
      {"step budget",
       {rep_begin(0xFFFF), rep_begin(0xFFFF), pause(0), rep_end(), rep_end(), end()},
       kErrStepBudget, 1000},
  };
  for (const ErrorCase& error_case : cases) {
    check(!h->load_ucode(error_case.program), "%s load", error_case.name);
    RunSpec spec;
    spec.mode = mode_of(kSrcUcode);
    spec.inst_sel = 0x8;
    spec.step_budget = error_case.step_budget;
    spec.timeout_cycles = 200000;
    const RunOutcome predicted = predict(*h, spec, error_case.program);
    arm(*h, case_bound(run_bound(predicted)));
    const RunResult result = h->run(spec);
    check(!result.timeout, "%s hangs", error_case.name);
    check((result.status & (kStDone | kStError)) == (kStDone | kStError) &&
              result.err_code == error_case.expected,
          "%s: status 0x%08x code %u expected %u", error_case.name, result.status,
          result.err_code, error_case.expected);
    check(predicted.err_code == error_case.expected, "%s: model code %u", error_case.name,
          predicted.err_code);
    check(result.steps == predicted.steps, "%s: STEPS %u model %u", error_case.name, result.steps,
          predicted.steps);
  }

  arm(*h, case_bound(march_cm_bound(*h, 0x8)));
  RunSpec none;
  none.mode = kMarchCm;
  none.inst_sel = 0;
  const RunResult result = h->run(none);
  check(!result.timeout && (result.status & kStError) && result.err_code == kErrNoInstance,
        "no instance: status 0x%08x", result.status);

  // A clean run after the errors
  const RunResult clean = h->run(kMarchCm, 0x8);
  check(!clean.timeout && (clean.status & (kStError | kStFail)) == 0 && (clean.status & kStDone),
        "clean run after errors: status 0x%08x", clean.status);
  check_assertions(*h);
}

// ABORT AND RESTART

void test_abort_restart() {
  auto h = make_harness(51, case_bound(0));
  h->mem(0).add_fault("<x/0> 100:3");
  h->mem(2).add_fault("<x/1> 1023:0");
  const uint32_t sel = 0x7;
  arm(*h, case_bound(3 * march_cm_bound(*h, sel)));
  const RunOutcome predicted = predict(*h, make_config(*h, kMarchCm, sel));
  const RunResult clean = h->run(kMarchCm, sel);
  check(!clean.timeout, "clean run timeout");
  for (int i = 0; i < 3; ++i) {
    check(clean.fail_count[i] == predicted.fail_count[i], "clean FAIL_COUNT[%d] %u model %u", i,
          clean.fail_count[i], predicted.fail_count[i]);
  }

  // Abort by TAP part way into an element, from the TAP
  start_march(*h, sel);
  h->clock(15000 + 7);
  check(h->busy(), "not busy before abort");
  const RegResult abort = h->reg(Master::kTap, true, kCtrl, kAbort);
  check(abort.ok(), "ABORT via TAP");
  check(h->run_until([&] { return h->done() && !h->busy(); }, 500), "abort slow");
  const uint32_t status = h->reg_read(kStatus);
  check((status & (kStDone | kStAborted)) == (kStDone | kStAborted), "aborted status 0x%08x",
        status);

  const RunResult again = h->run(kMarchCm, sel);
  check(again.run_cycles == clean.run_cycles, "RUN_CYCLES %u after abort, clean %u",
        again.run_cycles, clean.run_cycles);
  check(again.fail_count == clean.fail_count, "FAIL_COUNT differs after abort");
  check(again.inst_fail == clean.inst_fail && again.status == clean.status,
        "INST_FAIL 0x%x/0x%x STATUS 0x%x/0x%x", again.inst_fail, clean.inst_fail, again.status,
        clean.status);
  check_assertions(*h);
}

// RESET DURING A RETENTION PAUSE

void test_reset_in_pause() {
  auto h = make_harness(61, case_bound(0));
  h->mem(3).add_fault("<1T/0> 10:2 T=40000");
  const std::vector<uint64_t> program = {element(false, false, kLinear, 0, {kW1}), pause(99999),
                                         element(false, false, kLinear, 0, {kR1}), end()};
  const RunOutcome outcome = predict(*h, make_config(*h, mode_of(kSrcUcode), 0x8, program));
  arm(*h, case_bound(3 * run_bound(outcome)));
  check(!h->load_ucode(program), "load");
  const RunResult clean = h->run(mode_of(kSrcUcode), 0x8);
  check(!clean.timeout && clean.fail_count[3] == 1, "clean FAIL_COUNT[3] %u expected 1",
        clean.fail_count[3]);
  note("retention run RUN_CYCLES %u", clean.run_cycles);

  RunSpec spec;
  spec.mode = mode_of(kSrcUcode);
  spec.inst_sel = 0x8;
  check(!h->start(spec), "START");
  h->clock(30000);
  check(h->busy() && h->test_mode(3), "not in the pause");
  h->set_rst_n(false);
  h->clock(20);
  check(!h->busy(), "busy while in reset");
  check(!h->test_mode(3), "test mode while in reset");
  h->set_rst_n(true);
  h->clock(10);
  check(!h->busy() && !h->done(), "run state after reset");

  // Registers are back at reset values, so the program is loaded again
  check(!h->load_ucode(program), "reload");
  const RunResult after = h->run(mode_of(kSrcUcode), 0x8);
  check(after.run_cycles == clean.run_cycles, "RUN_CYCLES %u clean %u", after.run_cycles,
        clean.run_cycles);
  check(after.fail_count == clean.fail_count, "FAIL_COUNT differs after reset in pause");
  check_assertions(*h);
}

// CORE RESET ALONE

void functional_roundtrip(Harness& h, int inst, uint32_t addr, uint64_t pattern,
                          const char* when) {
  const InstShape& shape = h.shape(inst);
  Bits data;
  data.w[0] = pattern;
  data.w[1] = ~pattern;
  data = data & Bits::ones(static_cast<int>(shape.width));
  FnDrive& fn = h.fn(inst);
  fn.ce = true;
  fn.we = true;
  fn.addr = addr;
  fn.wdata = data;
  fn.wmask = Bits::ones(static_cast<int>(shape.width));
  h.clock(1);
  fn.we = false;
  h.clock(1);
  fn.ce = false;
  h.clock(shape.read_lat);
  const Bits read = h.fn_rdata(inst) & Bits::ones(static_cast<int>(shape.width));
  check(read == data, "functional read-back of instance %d %s", inst, when);
  h.clock(2);
}

// RESET RELEASE
using ResetPin = void (Harness::*)(bool);

// APB write of IRQ_EN posted in the first cycle after a reset of 10 cycles ends
ApbBfm::Transfer apb_write_at_release(Harness& h, ResetPin reset, uint32_t data) {
  (h.*reset)(false);
  h.clock(10);
  ApbBfm::Transfer write;
  write.write = true;
  write.addr = kIrqEn;
  write.wdata = data;
  (h.*reset)(true);
  const size_t index = h.apb().post(write);
  h.apb().wait_idle();
  return h.apb().results()[index];
}

// TAP write of IRQ_EN shifted during a reset of 10 cycles and parked in Pause-DR,
// with its Update-DR in the first TCK cycle after the reset ends
uint64_t tap_write_at_release(Harness& h, ResetPin reset, uint32_t data) {
  (h.*reset)(false);
  h.clock(10);
  h.tap().launch_parked(true, kIrqEn, data);
  (h.*reset)(true);
  h.tap().unpark();
  return poll_response(h);
}

void test_core_reset_alone() {
  auto h = make_harness(71, case_bound(0));
  const uint32_t sel = 0x3;
  arm(*h, case_bound(3 * march_cm_bound(*h, sel)));
  h->mem(1).add_fault("<x/1> 77:9");
  const RunResult clean = h->run(kMarchCm, sel);

  start_march(*h, sel);
  h->clock(9000);

  // APB transfer stalls while the core is in reset
  ApbBfm::Transfer read_id;
  read_id.addr = kId;
  h->set_rst_n(false);
  h->clock(3);
  const size_t index = h->apb().post(read_id);
  h->clock(200);
  check(!h->apb().results()[index].done, "APB transfer completed during core reset");
  check(!h->busy() && !h->test_mode(0) && !h->test_mode(1), "run not stopped by core reset");

  // TAP answers core_reset and performs nothing
  const RegResult tap_write = h->tap().reg_access(true, kIrqEn, 0xF);
  check(tap_write.done && tap_write.core_reset && tap_write.error && tap_write.rdata == 0,
        "TAP during core reset: done %d core %d err %d rdata 0x%x", tap_write.done,
        tap_write.core_reset, tap_write.error, tap_write.rdata);
  functional_roundtrip(*h, 0, 321, 0x0123456789ABCDEFull, "in core reset");

  // Release, the stalled APB read completes
  h->set_rst_n(true);
  check(h->run_until([&] { return h->apb().results()[index].done; }, 100),
        "APB transfer stuck after reset");
  // A transfer whose setup phase met the reset is either performed or refused
  // with PSLVERR, and the response must say which
  {
    const ApbBfm::Transfer& stalled = h->apb().results()[index];
    check((stalled.rdata == kIdValue && !stalled.slverr) || stalled.slverr,
          "APB read of ID held across the core reset: rdata 0x%08x slverr %d", stalled.rdata,
          stalled.slverr);
    note("APB read held across the core reset: %s after %u wait states",
         stalled.slverr ? "PSLVERR" : "performed", stalled.waits);
  }
  check(read_ok(*h, Master::kApb, kIrqEn) == 0, "TAP write during reset was performed");

  // APB access in the first cycle after the reset ends
  const ApbBfm::Transfer first_write = apb_write_at_release(*h, &Harness::set_rst_n, 0x6);
  const uint32_t irq_en_after = read_ok(*h, Master::kApb, kIrqEn);
  check(first_write.slverr == (irq_en_after == 0) && (irq_en_after == 0 || irq_en_after == 0x6),
        "APB write in the first cycle after reset: slverr %d, IRQ_EN 0x%x", first_write.slverr,
        irq_en_after);
  note("APB write in the first cycle after reset: %s after %u wait states",
       first_write.slverr ? "PSLVERR" : "performed", first_write.waits);
  const RegResult second = h->apb().access(true, kIrqEn, 0x6);
  check(second.ok() && read_ok(*h, Master::kApb, kIrqEn) == 0x6, "next APB write after reset");

  // TAP Update-DR in the first TCK cycle after the reset ends
  const uint64_t response = tap_write_at_release(*h, &Harness::set_rst_n, 0x9);
  const RegResult parked = TapBfm::decode(response);
  const uint32_t irq_en = read_ok(*h, Master::kApb, kIrqEn);
  const bool performed = irq_en == 0x9;
  check(parked.done && (performed == parked.ok()),
        "TAP access at reset release: response ok %d but performed %d (raw 0x%011llx)",
        parked.ok(), performed, static_cast<unsigned long long>(response));
  note("TAP write at reset release %s", performed ? "performed" : "answered core_reset");

  // A clean run after all this matches the first
  const RunResult after = h->run(kMarchCm, sel);
  check(after.run_cycles == clean.run_cycles && after.fail_count == clean.fail_count,
        "run after core resets: RUN_CYCLES %u/%u", after.run_cycles, clean.run_cycles);
  check_assertions(*h);
}

// TAP RESET ALONE

void test_tap_reset_alone() {
  auto h = make_harness(81, case_bound(0));
  const uint32_t sel = 0x2;
  arm(*h, case_bound(2 * march_cm_bound(*h, sel)));
  h->mem(1).add_fault("<x/0> 5:5");
  const RunResult clean = h->run(kMarchCm, sel);

  start_march(*h, sel);
  h->clock(3000);

  // TAP request in flight, then i_trst_n
  h->tap().launch(false, kRunCycles, 0);
  h->set_trst_n(false);
  h->clock(60);
  h->set_trst_n(true);
  h->tap().reset_tms();
  check(h->busy(), "run disturbed by TAP reset");
  const uint64_t first = h->tap().poll();
  const RegResult first_result = TapBfm::decode(first);
  check(!first_result.done && first_result.met_reset,
        "first capture after TAP reset: done %d met_reset %d", first_result.done,
        first_result.met_reset);

  // Access right after, then Test-Logic-Reset by TMS in mid-run
  const RegResult id = h->tap().reg_access(false, kId, 0);
  check(id.ok() && id.rdata == kIdValue, "TAP read after TAP reset");
  h->tap().tlr();
  h->clock(100);
  h->tap().reset_tms();
  check(h->tap().idcode() == kIdcode, "IDCODE after TLR");
  check(h->busy(), "run disturbed by TLR");

  const RunResult result = h->wait_done(2000000, h->cycle());
  check(result.run_cycles == clean.run_cycles && result.fail_count == clean.fail_count,
        "run with TAP resets: RUN_CYCLES %u clean %u, FAIL_COUNT[1] %u clean %u",
        result.run_cycles, clean.run_cycles, result.fail_count[1], clean.fail_count[1]);
  check_assertions(*h);
}

// POWER-ON RESET ALONE

void test_por_alone() {
  auto h = make_harness(91, case_bound(0));
  arm(*h, case_bound(2 * march_cm_bound(*h, 0x1)));
  write_ok(*h, Master::kApb, kMode, kMarchCm);
  start_march(*h, 0x1);
  h->clock(5000);
  ApbBfm::Transfer read_mode;
  read_mode.addr = kMode;
  h->set_por_n(false);
  h->clock(3);
  const size_t index = h->apb().post(read_mode);
  h->clock(100);
  check(!h->apb().results()[index].done, "APB transfer completed during power-on reset");
  check(!h->busy() && !h->test_mode(0), "run not stopped by power-on reset");
  check(!h->repair_valid(), "repair valid during power-on reset");
  const RegResult tap = h->tap().reg_access(false, kId, 0);
  check(tap.done && tap.core_reset, "TAP during power-on reset: core_reset %d", tap.core_reset);
  functional_roundtrip(*h, 3, 17, 0xA5, "in power-on reset");
  h->set_por_n(true);
  check(h->run_until([&] { return h->apb().results()[index].done; }, 100),
        "APB transfer stuck after power-on reset");
  check(h->apb().results()[index].rdata == 0, "MODE not reset by i_por_n");
  check(read_ok(*h, Master::kTap, kId) == kIdValue, "TAP after power-on reset");

  // APB write in the first cycle after the power-on reset ends
  const ApbBfm::Transfer first_write = apb_write_at_release(*h, &Harness::set_por_n, 0x3);
  const uint32_t irq_en = read_ok(*h, Master::kApb, kIrqEn);
  check(first_write.slverr == (irq_en == 0) && (irq_en == 0 || irq_en == 0x3),
        "APB write in the first cycle after power-on reset: slverr %d, IRQ_EN 0x%x",
        first_write.slverr, irq_en);

  // TAP access in the first TCK cycle after the power-on reset ends
  const RegResult parked = TapBfm::decode(tap_write_at_release(*h, &Harness::set_por_n, 0x5));
  const bool performed = read_ok(*h, Master::kApb, kIrqEn) == 0x5;
  check(parked.done && performed == parked.ok(),
        "TAP write at power-on reset release: response ok %d, performed %d", parked.ok(),
        performed);
  h->wait_repair_load();
  const RunResult result = h->run(kMarchCm, 0x1);
  check(!result.timeout && (result.status & (kStFail | kStError)) == 0,
        "run after power-on reset 0x%08x", result.status);
  check_assertions(*h);
}

// RESETS CYCLE BY CYCLE
// Cycle n ends at edge n, and a pin set between edges n - 1 and n is first seen
// at edge n. The core is in reset in every cycle in which a pin is low and in
// the first two cycles in which it is high again.
struct PinSample {
  uint64_t cycle = 0;
  bool rst_n = true;
  bool por_n = true;
  bool pready = false;
  bool pslverr = false;
  uint32_t prdata = 0;
  bool busy = false;
  bool done = false;
  bool fail = false;
  bool irq = false;
  bool repair_valid = false;
  uint64_t test_mode = 0;
  uint64_t ecc_bypass = 0;
  uint64_t rom_test_mode = 0;
  uint64_t rom_ce = 0;
  bool fuse_sense = false;
  bool fuse_pgm = false;
  uint32_t fuse_addr = 0;
  uint32_t fuse_bit = 0;
  std::vector<MemPort> ports;
};

// Outputs of each cycle, read after the pin changes for its edge
class PinTrace {
 public:
  explicit PinTrace(Harness& h) : h_(h) {}

  std::function<void(uint64_t)> before_edge;

  void step() {
    const uint64_t cycle = h_.cycle() + 1;
    if (before_edge) before_edge(cycle);
    Vcmb_tb_top& dut = h_.dut();
    PinSample s;
    s.cycle = cycle;
    s.rst_n = h_.rst_n();
    s.por_n = h_.por_n();
    s.pready = dut.o_pready;
    s.pslverr = dut.o_pslverr;
    s.prdata = dut.o_prdata;
    s.busy = dut.o_busy;
    s.done = dut.o_done;
    s.fail = dut.o_fail;
    s.irq = dut.o_irq;
    s.repair_valid = dut.o_repair_valid;
    s.test_mode = pin(dut.o_test_mode, 0, h_.num_inst());
    s.ecc_bypass = pin(dut.o_mem_ecc_bypass, 0, h_.num_inst());
    s.rom_test_mode = pin(dut.o_rom_test_mode, 0, h_.num_rom());
    s.rom_ce = pin(dut.o_rom_ce, 0, h_.num_rom());
    s.fuse_sense = dut.o_fuse_sense;
    s.fuse_pgm = dut.o_fuse_pgm;
    s.fuse_addr = dut.o_fuse_addr;
    s.fuse_bit = dut.o_fuse_bit;
    h_.clock(1);
    for (int i = 0; i < h_.num_inst(); ++i) s.ports.push_back(h_.mem_port(i));
    samples_.push_back(s);
  }

  bool until(const std::function<bool()>& predicate, uint64_t max_cycles) {
    for (uint64_t k = 0; k < max_cycles && !predicate(); ++k) step();
    return predicate();
  }

  const std::vector<PinSample>& samples() const { return samples_; }

  bool low(uint64_t cycle) const {
    const PinSample* s = at(cycle);
    return s != nullptr && (!s->rst_n || !s->por_n);
  }
  bool core_reset(uint64_t cycle) const { return low(cycle) || low(cycle - 1) || low(cycle - 2); }
  // In core reset and past the edge at which the reset acted
  bool reset_acted(uint64_t cycle) const { return core_reset(cycle) && (low(cycle - 1) || low(cycle - 2)); }

  const PinSample* at(uint64_t cycle) const {
    if (samples_.empty() || cycle < samples_.front().cycle || cycle > samples_.back().cycle) return nullptr;
    return &samples_[cycle - samples_.front().cycle];
  }

 private:
  Harness& h_;
  std::vector<PinSample> samples_;
};

struct ResetLine {
  const char* name;
  void (Harness::*set)(bool);
  bool power;
};
const ResetLine kRstLine{"i_rst_n", &Harness::set_rst_n, false};
const ResetLine kPorLine{"i_por_n", &Harness::set_por_n, true};

// What a trace must show in and around core reset
struct ResetExpect {
  std::vector<FnDrive> functional;      // functional drive held through the trace
  std::vector<RepairWord> kept_repair;  // o_mem_repair until i_por_n acts
  bool kept_repair_valid = false;
};

// Counts and prints the first few cycles that break the reset rules
void check_reset_trace(Harness& h, const PinTrace& trace, const ResetExpect& want, const std::string& label) {
  const char* text = label.c_str();
  int wrong = 0;
  auto fail = [&](uint64_t cycle, const char* what) {
    ++wrong;
    check(wrong > 6, "%s: cycle %llu %s", text, static_cast<unsigned long long>(cycle), what);
  };
  bool power_acted = false;
  const RepairWord zero;
  for (const PinSample& s : trace.samples()) {
    const uint64_t n = s.cycle;

    // APB outputs from the first low cycle to the end of reset
    if (trace.core_reset(n) && (s.pready || s.pslverr || s.prdata != 0)) {
      fail(n, "in core reset with o_pready, o_pslverr or o_prdata not 0");
    }

    // Registered outputs once the reset has acted
    if (trace.reset_acted(n)) {
      if (s.busy || s.done || s.fail || s.irq) fail(n, "in core reset with o_busy, o_done, o_fail or o_irq high");
      if (s.test_mode != 0 || s.ecc_bypass != 0 || s.rom_test_mode != 0) {
        fail(n, "in core reset with o_test_mode, o_mem_ecc_bypass or o_rom_test_mode not 0");
      }

      // The harness drives every functional ROM request low
      if (s.rom_ce != 0) fail(n, "in core reset with a ROM port not functional");
      if (s.fuse_sense || s.fuse_pgm || s.fuse_addr != 0 || s.fuse_bit != 0) {
        fail(n, "in core reset with a fuse output not 0");
      }
      for (int i = 0; i < h.num_inst(); ++i) {
        const MemPort& port = s.ports[i];
        const FnDrive& fn = want.functional[i];
        if (port.test_mode || port.ce != fn.ce || port.we != fn.we || (fn.ce && port.addr != fn.addr)) {
          fail(n, "in core reset with a memory port not functional");
          break;
        }
      }
    }

    // Repair outputs, kept by i_rst_n and cleared by i_por_n until the load ends
    if (power_acted) {
      bool cleared = !s.repair_valid;
      for (int i = 0; i < h.num_inst(); ++i) cleared &= s.ports[i].repair == zero;
      if (!cleared) fail(n, "after i_por_n acted with o_mem_repair or o_repair_valid not 0");
    } else {
      bool kept = s.repair_valid == want.kept_repair_valid;
      for (int i = 0; i < h.num_inst(); ++i) kept &= s.ports[i].repair == want.kept_repair[i];
      if (!kept) fail(n, "with o_mem_repair or o_repair_valid changed before i_por_n acted");
    }
    power_acted |= !s.por_n;
  }
  check(wrong == 0, "%s: %d cycles break the reset rules", text, wrong);
}

// Functional drive now applied to every instance
std::vector<FnDrive> functional_drive(Harness& h) {
  std::vector<FnDrive> drive;
  for (int i = 0; i < h.num_inst(); ++i) drive.push_back(h.fn(i));
  return drive;
}

std::vector<RepairWord> repair_pins(Harness& h) {
  std::vector<RepairWord> words;
  for (int i = 0; i < h.num_inst(); ++i) words.push_back(h.mem_port(i).repair);
  return words;
}

// First cycle of the trace from `from` on with o_fuse_sense high, 0 if none
uint64_t first_strobe(const PinTrace& trace, uint64_t from, uint32_t* addr) {
  for (const PinSample& s : trace.samples()) {
    if (s.cycle >= from && s.fuse_sense) {
      *addr = s.fuse_addr;
      return s.cycle;
    }
  }
  return 0;
}

void wait_fuse_idle(Harness& h) {
  const bool idle = h.run_until([&] { return !(h.reg(Master::kApb, false, kFuseStatus).rdata & kFsBusy); }, 40000);
  check(idle, "fuse controller still busy after the power-on load");
}

// RELEASE
// One pulse per pin, in cycles from the first low cycle, high at `high`
struct LinePulse {
  bool power;
  uint64_t low;
  uint64_t high;
};

struct ReleasePattern {
  std::string case_name;
  std::string name;
  std::vector<LinePulse> pulses;
};

// An APB transfer set up from five cycles before the core leaves reset, or from
// the second reset cycle after a short pulse, to the cycle in which it leaves. An access phase that opens in reset is served in the
// first cycle out of reset, so o_pready is high R cycles after the later of that
// cycle and the first cycle of the access phase. A read returns the reset value,
// and a write is performed once, after the reset.
void release_pattern(uint64_t seed, const ReleasePattern& pattern) {
  auto h = make_harness(seed, case_bound(0));
  const uint64_t lat = reg_lat(*h);
  bool power = false;
  uint64_t first_low = UINT64_MAX;
  uint64_t last_high = 0;
  for (const LinePulse& pulse : pattern.pulses) {
    power |= pulse.power;
    first_low = std::min(first_low, pulse.low);
    last_high = std::max(last_high, pulse.high);
  }
  const uint32_t status_after = kStReady | (power ? kStFuseBusy : kStRepairValid);

  // Set up no earlier than the cycle after the first low cycle
  const int first_offset = -static_cast<int>(std::min<uint64_t>(5, last_high + 1 - first_low));

  enum Kind { kWrite, kReadBudget, kReadStatus };
  for (const Kind kind : {kWrite, kReadBudget, kReadStatus}) {
    for (int offset = first_offset; offset <= 0; ++offset) {
      const char* kind_name =
          kind == kWrite ? "IRQ_EN write" : kind == kReadBudget ? "TOGGLE_BUDGET read" : "STATUS read";
      const std::string label = pattern.name + ", " + kind_name + " set up " + std::to_string(offset) +
                                " from the first cycle out of reset";
      write_ok(*h, Master::kApb, kIrqEn, 0xC);
      write_ok(*h, Master::kApb, kToggleBudget, 0x1234);
      h->apb().clear_results();
      h->clock(4);

      const uint64_t start = h->cycle() + 4;
      const uint64_t out = start + last_high + 2;
      const uint64_t setup = static_cast<uint64_t>(static_cast<int64_t>(out) + offset);
      ApbBfm::Transfer transfer;
      transfer.write = kind == kWrite;
      transfer.addr = kind == kWrite ? kIrqEn : kind == kReadBudget ? kToggleBudget : kStatus;
      transfer.wdata = 0x5;
      size_t index = SIZE_MAX;

      PinTrace trace(*h);
      ResetExpect want;
      want.functional = functional_drive(*h);
      want.kept_repair = repair_pins(*h);
      want.kept_repair_valid = h->repair_valid();
      trace.before_edge = [&](uint64_t cycle) {
        for (const LinePulse& pulse : pattern.pulses) {
          const auto set = pulse.power ? &Harness::set_por_n : &Harness::set_rst_n;
          if (cycle == start + pulse.low) ((*h).*set)(false);
          if (cycle == start + pulse.high) ((*h).*set)(true);
        }
        if (cycle + 1 == setup) index = h->apb().post(transfer);
      };
      trace.until([&] { return index != SIZE_MAX && h->apb().results()[index].done && h->cycle() > out + 12; },
                  out - h->cycle() + 4 * lat + 40);
      trace.before_edge = nullptr;
      check(index != SIZE_MAX, "%s: transfer not posted", label.c_str());
      if (index == SIZE_MAX) continue;
      const ApbBfm::Transfer t = h->apb().results()[index];
      check(trace.core_reset(out - 1) && !trace.core_reset(out) && trace.low(start + first_low) &&
                !trace.low(start + first_low - 1),
            "%s: core reset window of the trace not as planned", label.c_str());

      // The first answer
      const uint64_t expect_end = std::max(out, setup + 1) + lat;
      const uint32_t expect_data = kind == kWrite ? 0 : kind == kReadBudget ? 0xFFFF : status_after;
      check(t.setup_cycle == setup, "%s: setup phase in cycle %lld, aimed at %lld", label.c_str(),
            static_cast<long long>(t.setup_cycle - out), static_cast<long long>(setup - out));
      check(t.done && !t.timeout && t.end_cycle == expect_end,
            "%s: o_pready in cycle %lld from the first cycle out of reset, expected %lld", label.c_str(),
            static_cast<long long>(t.end_cycle - out), static_cast<long long>(expect_end - out));
      check(!t.slverr && t.rdata == expect_data, "%s: o_pslverr %d o_prdata 0x%x, expected 0 and 0x%x",
            label.c_str(), t.slverr, t.rdata, expect_data);
      check_reset_trace(*h, trace, want, label);

      // The power-on load starts in the first cycle out of reset and reads word 0 first
      uint32_t strobe_addr = 0;
      uint64_t strobe = first_strobe(trace, start, &strobe_addr);
      if (power) {
        if (strobe == 0) {
          trace.until([&] { return h->dut().o_fuse_sense; }, 64);
          strobe = first_strobe(trace, start, &strobe_addr);
        }
        check(strobe >= out && strobe <= out + kFuseSenseReset + 1 && strobe_addr == 0,
              "%s: first fuse strobe at word %u in cycle %lld from the first cycle out of reset, expected word 0 "
              "within %u cycles",
              label.c_str(), strobe_addr, static_cast<long long>(strobe - out), kFuseSenseReset + 1);
        if (offset == 0 && kind == kWrite) {
          note("%s: first fuse strobe %lld cycles after the core left reset", pattern.name.c_str(),
               static_cast<long long>(strobe - out));
        }
        const uint32_t fuse = read_ok(*h, Master::kApb, kFuseStatus);
        check((fuse & (kFsBusy | kFsPending)) == (kFsBusy | kFsPending),
              "%s: FUSE_STATUS 0x%x during the power-on load", label.c_str(), fuse);
        wait_fuse_idle(*h);
        check(h->repair_valid(), "%s: o_repair_valid low after the power-on load", label.c_str());
      } else {
        check(strobe == 0, "%s: fuse strobe after i_rst_n alone", label.c_str());
        const uint32_t fuse = read_ok(*h, Master::kApb, kFuseStatus);
        check((fuse & (kFsBusy | kFsPending)) == 0, "%s: FUSE_STATUS 0x%x after i_rst_n alone", label.c_str(), fuse);
      }

      const uint32_t irq_en = read_ok(*h, Master::kApb, kIrqEn);
      const uint32_t expect_irq_en = kind == kWrite ? 0x5u : 0x0u;
      check(irq_en == expect_irq_en, "%s: IRQ_EN 0x%x afterwards, expected 0x%x", label.c_str(), irq_en,
            expect_irq_en);
    }
  }
  check_assertions(*h);
}

std::vector<ReleasePattern> release_patterns() {
  return {
      {"release_rst_alone", "i_rst_n alone", {{false, 0, 10}}},
      {"release_por_alone", "i_por_n alone", {{true, 0, 10}}},
      {"release_both_together", "both together", {{false, 0, 10}, {true, 0, 10}}},
      {"release_rst_shortest", "i_rst_n low for two cycles", {{false, 0, 2}}},
      {"release_por_shortest", "i_por_n low for two cycles", {{true, 0, 2}}},
      {"release_rst_one_before_por", "i_rst_n one cycle before i_por_n", {{false, 0, 9}, {true, 0, 10}}},
      {"release_rst_four_before_por", "i_rst_n four cycles before i_por_n", {{false, 0, 6}, {true, 0, 10}}},
      {"release_por_one_before_rst", "i_por_n one cycle before i_rst_n", {{true, 0, 9}, {false, 0, 10}}},
      {"release_por_four_before_rst", "i_por_n four cycles before i_rst_n", {{true, 0, 6}, {false, 0, 10}}},
      {"release_por_falls_as_rst_rises", "i_por_n falling in the first cycle i_rst_n is high",
       {{false, 0, 6}, {true, 6, 12}}},
      {"release_por_falls_after_rst_rises", "i_por_n falling in the second cycle i_rst_n is high",
       {{false, 0, 6}, {true, 7, 12}}},
      {"release_rst_falls_after_por_rises", "i_rst_n falling in the second cycle i_por_n is high",
       {{true, 0, 6}, {false, 7, 12}}},
  };
}

// ASSERTION IN MID-RUN
// A run is cut by one pin with an applied repair, a fuse result, a program in
// the store and REGACC selected in the TAP. The run stops at the edge at which
// the pin is first low, and every register returns to its reset value. i_rst_n
// keeps the applied repair, o_repair_valid, the fuse load fields, the store and
// the TAP, and i_por_n clears the applied repair and the load fields and sets
// the load-pending flag.
void test_reset_in_run(uint64_t seed, const ResetLine& line) {
  auto h = make_harness(seed, case_bound(0));
  arm(*h, case_bound(4 * march_cm_bound(*h, 0x3)));
  const uint64_t lat = reg_lat(*h);
  const std::string name = line.name;
  const char* text = line.name;

  // Applied repair of one instance
  int inst = -1;
  for (int i = 0; i < h->num_inst() && inst < 0; ++i) {
    if (h->shape(i).spare_rows > 0 && h->shape(i).spare_cols > 0) inst = i;
  }
  check(inst >= 0, "no instance with spare rows and columns");
  if (inst < 0) return;
  RepairWord word;
  word.rows[0].en = true;
  word.rows[0].addr = std::min<uint32_t>(5, h->shape(inst).rows - 1);
  word.cols[0].en = true;
  word.cols[0].bit = std::min<uint32_t>(3, h->shape(inst).width - 1);
  chain_run(*h, kCapture, name + " set-up CAPTURE");
  chain_replace(*h, static_cast<uint32_t>(inst), word);
  chain_run(*h, kChainUpdate, name + " set-up UPDATE");
  h->clock(4);
  std::vector<RepairWord> applied(h->num_inst());
  applied[inst] = word;
  check(repair_pins(*h) == applied && h->repair_valid(), "%s: repair not applied by UPDATE", text);

  // Fuse result of a READ, cleared by core reset
  write_ok(*h, Master::kApb, kFuseAddr, 0x10);
  write_ok(*h, Master::kApb, kFuseCmd, kCmdRead);
  wait_fuse_idle(*h);
  const uint32_t fuse_before = read_ok(*h, Master::kApb, kFuseStatus);
  const uint32_t image_before = read_ok(*h, Master::kApb, kFuseImage);
  check(((fuse_before >> 12) & 7u) == 1u && (fuse_before & kFsBlank), "%s: FUSE_STATUS 0x%x after the set-up READ",
        text, fuse_before);

  // Program in the store, REGACC in the TAP
  const std::vector<uint64_t> program = {rep_begin(3), pause(7), rep_end(), element(false, false, kLinear, 0, {kW1}),
                                         element(true, false, kLinear, 0, {kR1}), end()};
  check(!h->load_ucode(program), "%s: program load", text);
  check(read_ok(*h, Master::kTap, kId) == kIdValue, "%s: TAP read of ID", text);

  // Run in progress with every interrupt enabled and a functional read held
  write_ok(*h, Master::kApb, kIrqEn, 0xF);
  start_march(*h, 0x3);
  h->clock(3000);
  check(h->busy() && h->test_mode(0) && h->test_mode(1), "%s: run not in progress", text);
  FnDrive& fn = h->fn(0);
  fn.ce = true;
  fn.we = false;
  fn.addr = 7;
  h->clock(2);

  PinTrace trace(*h);
  ResetExpect want;
  want.functional = functional_drive(*h);
  want.kept_repair = applied;
  want.kept_repair_valid = true;
  const uint64_t low = h->cycle() + 4;
  const uint64_t high = low + 10;
  const uint64_t out = high + 2;
  size_t index = SIZE_MAX;
  ApbBfm::Transfer read_status;
  read_status.addr = kStatus;
  trace.before_edge = [&](uint64_t cycle) {
    if (cycle == low) ((*h).*line.set)(false);
    if (cycle == high) ((*h).*line.set)(true);
    if (cycle + 2 == out) index = h->apb().post(read_status);
  };
  trace.until([&] { return index != SIZE_MAX && h->apb().results()[index].done && h->cycle() > out + 40; }, 200);
  trace.before_edge = nullptr;
  fn.ce = false;

  // Run until the edge at which the pin is low, stopped from the next cycle
  const PinSample* last_running = trace.at(low - 1);
  check(last_running && last_running->busy && (last_running->test_mode & 0x3) == 0x3,
        "%s: run not in progress in the cycle before the pin fell", text);
  check_reset_trace(*h, trace, want, name + " in mid-run");
  bool done_seen = false;
  bool busy_seen = false;
  for (const PinSample& s : trace.samples()) {
    if (s.cycle <= low) continue;
    done_seen |= s.done;
    busy_seen |= s.busy || s.test_mode != 0;
  }
  check(!done_seen && !busy_seen, "%s: o_done %d or o_busy/o_test_mode %d after the pin fell", text, done_seen,
        busy_seen);

  // First answer out of reset
  check(index != SIZE_MAX, "%s: STATUS read not posted", text);
  if (index == SIZE_MAX) return;
  const ApbBfm::Transfer status = h->apb().results()[index];
  const uint32_t status_after = kStReady | (line.power ? kStFuseBusy : kStRepairValid);
  check(status.done && status.end_cycle == out + lat && !status.slverr && status.rdata == status_after,
        "%s: STATUS read set up in the last reset cycle: o_pready %lld cycles out of reset with 0x%x, "
        "expected %llu with 0x%x",
        text, static_cast<long long>(status.end_cycle - out), status.rdata, static_cast<unsigned long long>(lat),
        status_after);

  // Registers at reset values
  struct Value {
    uint32_t addr;
    uint32_t value;
    const char* name;
  };
  const uint32_t fuse_after = line.power ? (kFsBusy | kFsPending) : (fuse_before & 0xFFCu);
  const std::vector<Value> values = {
      {kMode, 0, "MODE"},
      {kInstSel, h->all_inst_mask(), "INST_SEL"},
      {kIrqEn, 0, "IRQ_EN"},
      {kIrqStatus, 0, "IRQ_STATUS"},
      {kRunCycles, 0, "RUN_CYCLES"},
      {kInstFail, 0, "INST_FAIL"},
      {kSteps, 0, "STEPS"},
      {kPc, 0, "PC"},
      {kGroup, 0, "GROUP"},
      {kUcodeAddr, 0, "UCODE_ADDR"},
      {kUcodeLo, 0, "UCODE_LO"},
      {kFailCount, 0, "FAIL_COUNT[0]"},
      {kFailCount + 1, 0, "FAIL_COUNT[1]"},
      {kChainStatus, 0, "CHAIN_STATUS"},
      {kChainInst, 0, "CHAIN_INST"},
      {kChainWord, 0, "CHAIN_WORD0"},
      {kChainWord + 1, 0, "CHAIN_WORD1"},
      {kChainWord + 2, 0, "CHAIN_WORD2"},
      {kFuseAddr, 0, "FUSE_ADDR"},
      {kFuseRdata, 0, "FUSE_RDATA"},
      {kFuseStatus, fuse_after, "FUSE_STATUS"},
      {kFuseImage, line.power ? 0 : image_before, "FUSE_IMAGE"},
  };
  for (const Value& item : values) {
    const RegResult read = h->reg(Master::kApb, false, item.addr);
    check(read.ok() && read.rdata == item.value, "%s: %s reads 0x%x after the reset, expected 0x%x", text, item.name,
          read.rdata, item.value);
  }
  check(!h->done() && !h->irq(), "%s: o_done %d o_irq %d after the reset", text, h->done(), h->irq());

  // The power-on load runs on the blank array, else nothing is sensed
  auto strobes = std::make_shared<uint64_t>(0);
  h->add_monitor([strobes](Harness& edge) { *strobes += edge.dut().o_fuse_sense; });
  if (line.power) {
    check(!h->repair_valid(), "%s: o_repair_valid high during the power-on load", text);
    wait_fuse_idle(*h);
    const uint32_t fuse = read_ok(*h, Master::kApb, kFuseStatus);
    check((fuse & 0x7FFFu) == (kFsBlank | (1u << 8)), "%s: FUSE_STATUS 0x%x after the power-on load, expected 0x%x",
          text, fuse, kFsBlank | (1u << 8));
    check(read_ok(*h, Master::kApb, kIrqStatus) == kIrqFuse, "%s: IRQ_STATUS after the power-on load", text);
    check(h->repair_valid() && repair_pins(*h) == std::vector<RepairWord>(h->num_inst()),
          "%s: after the blank load o_repair_valid %d, applied repair not 0", text, h->repair_valid());
  } else {
    h->clock(3000);
    check(*strobes == 0, "%s: %llu fuse strobes after i_rst_n, no load pending", text,
          static_cast<unsigned long long>(*strobes));
    check(h->repair_valid() && repair_pins(*h) == applied, "%s: applied repair not kept", text);
  }

  // UPDATE waits for a new CAPTURE and leaves the applied repair as it is
  expect_write_refused(*h, Master::kApb, kChainCtrl, kChainUpdate, "after the reset");
  h->clock(20);
  check(repair_pins(*h) == (line.power ? std::vector<RepairWord>(h->num_inst()) : applied),
        "%s: applied repair changed by a refused UPDATE", text);

  // The store and the TAP instruction are kept
  const RegResult tap = h->tap().reg_access(false, kId, 0);
  check(tap.ok() && tap.rdata == kIdValue, "%s: REGACC without an IR scan after the reset: %s", text,
        response_text(tap).c_str());
  const RunOutcome predicted = predict(*h, make_config(*h, mode_of(kSrcUcode), 0x1, program));
  const RunResult result = h->run(mode_of(kSrcUcode), 0x1);
  check(!result.timeout && (result.status & (kStError | kStFail)) == 0 && result.steps == predicted.steps &&
            result.err_code == predicted.err_code,
        "%s: stored program after the reset: STATUS 0x%x STEPS %u, model STEPS %u", text, result.status,
        result.steps, predicted.steps);
  check_assertions(*h);
}

// i_rst_n in mid-load keeps the load-pending flag, and the load starts again at
// word 0 in the first cycle out of reset
void test_rst_in_power_on_load() {
  auto h = make_harness(177, case_bound(0));
  h->set_por_n(false);
  h->clock(10);
  h->set_por_n(true);
  h->clock(900);
  const uint32_t during = read_ok(*h, Master::kApb, kFuseStatus);
  check((during & (kFsBusy | kFsPending)) == (kFsBusy | kFsPending), "FUSE_STATUS 0x%x in mid-load", during);

  PinTrace trace(*h);
  ResetExpect want;
  want.functional = functional_drive(*h);
  want.kept_repair = repair_pins(*h);
  want.kept_repair_valid = h->repair_valid();
  const uint64_t low = h->cycle() + 4;
  const uint64_t high = low + 10;
  const uint64_t out = high + 2;
  trace.before_edge = [&](uint64_t cycle) {
    if (cycle == low) h->set_rst_n(false);
    if (cycle == high) h->set_rst_n(true);
  };
  trace.until([&] { return h->cycle() > out + kFuseSenseReset + 4; }, 100);
  trace.before_edge = nullptr;
  check_reset_trace(*h, trace, want, "i_rst_n in the power-on load");
  uint32_t addr = 0;
  const uint64_t strobe = first_strobe(trace, low + 1, &addr);
  check(strobe >= out && strobe <= out + kFuseSenseReset + 1 && addr == 0,
        "first fuse strobe %lld cycles out of reset at word %u, expected 0 to %u at word 0",
        static_cast<long long>(strobe - out), addr, kFuseSenseReset + 1);
  const uint32_t after = read_ok(*h, Master::kApb, kFuseStatus);
  check((after & 0x7FFFu) == (kFsBusy | kFsPending), "FUSE_STATUS 0x%x after i_rst_n in mid-load, expected 0x%x",
        after, kFsBusy | kFsPending);
  check(!h->repair_valid(), "o_repair_valid high before the restarted load ended");
  wait_fuse_idle(*h);
  const uint32_t done = read_ok(*h, Master::kApb, kFuseStatus);
  check((done & (kFsBusy | kFsPending | kFsBlank)) == kFsBlank && h->repair_valid(),
        "FUSE_STATUS 0x%x o_repair_valid %d after the restarted load", done, h->repair_valid());
  check_assertions(*h);
}

// DR-7: NO REQUEST REPEATED ACROSS A ONE-SIDED RESET

void test_no_repeat() {
  auto h = make_harness(101, case_bound(0));
  arm(*h, case_bound(3 * march_cm_bound(*h, 0x8)));
  int runs_started = 0;
  bool was_busy = false;
  h->add_monitor([&](Harness& harness) {
    if (harness.busy() && !was_busy) ++runs_started;
    was_busy = harness.busy();
  });

  // Odd number of TAP accesses ending in a START, then Test-Logic-Reset
  write_ok(*h, Master::kTap, kInstSel, 0x8);
  write_ok(*h, Master::kTap, kMode, kMarchCm);
  write_ok(*h, Master::kTap, kCtrl, kStart);
  check(h->run_until([&] { return h->done() && !h->busy(); }, 200000), "run 1");
  check(runs_started == 1, "%d runs after the START", runs_started);
  h->tap().tlr();
  h->clock(2000);
  h->tap().reset_tms();
  h->clock(2000);
  check(runs_started == 1, "START repeated after Test-Logic-Reset");

  // Same with the TAP reset pin
  write_ok(*h, Master::kTap, kCtrl, kStart);
  check(h->run_until([&] { return h->done() && !h->busy(); }, 200000), "run 2");
  h->set_trst_n(false);
  h->clock(100);
  h->set_trst_n(true);
  h->clock(2000);
  h->tap().reset_tms();
  check(runs_started == 2, "START repeated after i_trst_n (%d runs)", runs_started);

  // Odd number of accesses ending in START, Test-Logic-Reset, then a core reset alone
  write_ok(*h, Master::kTap, kInstSel, 0x8);
  write_ok(*h, Master::kTap, kMode, kMarchCm);
  write_ok(*h, Master::kTap, kCtrl, kStart);
  check(h->run_until([&] { return h->done() && !h->busy(); }, 200000), "run 3");
  h->tap().tlr();
  h->clock(300);
  h->set_rst_n(false);
  h->clock(50);
  h->set_rst_n(true);
  h->clock(3000);
  h->tap().reset_tms();
  h->clock(3000);
  check(runs_started == 3, "START repeated after TLR and core reset (%d runs)", runs_started);

  // Counter-like register: three UCODE_HI writes move UCODE_ADDR by exactly three
  write_ok(*h, Master::kApb, kUcodeAddr, 5);
  for (int k = 0; k < 3; ++k) write_ok(*h, Master::kTap, kUcodeHi, k);
  h->tap().tlr();
  h->clock(500);
  h->tap().reset_tms();
  check(read_ok(*h, Master::kApb, kUcodeAddr) == 8, "UCODE_ADDR after three writes and TLR");
  for (int k = 0; k < 3; ++k) write_ok(*h, Master::kTap, kUcodeHi, k);
  h->tap().tlr();
  h->clock(300);
  h->set_rst_n(false);
  h->clock(50);
  h->set_rst_n(true);
  h->clock(200);
  write_ok(*h, Master::kApb, kUcodeAddr, 20);
  h->clock(3000);
  h->tap().reset_tms();
  h->clock(3000);
  check(read_ok(*h, Master::kApb, kUcodeAddr) == 20, "UCODE_HI write repeated after core reset");

  // Core reset with a TAP request in flight: at most once, and the status says so
  write_ok(*h, Master::kApb, kUcodeAddr, 30);
  h->tap().launch(true, kUcodeHi, 0x55);
  h->clock(2);
  h->set_rst_n(false);
  h->clock(30);
  h->set_rst_n(true);
  h->clock(200);
  const RegResult in_flight = TapBfm::decode(poll_response(*h));
  const uint32_t ucode_addr = read_ok(*h, Master::kApb, kUcodeAddr);
  check(ucode_addr == 30 || ucode_addr == 0 || ucode_addr == 1,
        "UCODE_ADDR %u after an interrupted UCODE_HI write", ucode_addr);
  note("request across core reset: done %d met_reset %d core_reset %d, UCODE_ADDR %u",
       in_flight.done, in_flight.met_reset, in_flight.core_reset, ucode_addr);
  check(in_flight.met_reset || in_flight.core_reset || !in_flight.done,
        "interrupted request reported as a clean response");
  check_assertions(*h);
}

// TEST MODE AND THE FUNCTIONAL PORT

void test_test_mode() {
  auto h = make_harness(111, case_bound(0));
  functional_roundtrip(*h, 2, 40, 0xBEEF, "before the run");
  functional_roundtrip(*h, 4, 600, 0x1122334455667788ull, "before the run");

  const uint32_t sel = 0x16;  // instances 1, 2 and 4
  arm(*h, case_bound(march_cm_bound(*h, sel)));
  int violations = 0;
  int unselected_high = 0;
  int bypass_wrong = 0;
  uint64_t busy_cycles = 0;
  int busy_age = 0;
  int idle_age = 0;
  h->add_monitor([&](Harness& harness) {
    busy_age = harness.busy() ? busy_age + 1 : 0;
    idle_age = harness.busy() ? 0 : idle_age + 1;
    if (harness.busy()) ++busy_cycles;
    for (int i = 0; i < harness.num_inst(); ++i) {
      const bool selected = (sel >> i) & 1u;
      const bool mode = harness.test_mode(i);
      if (!selected && mode) ++unselected_high;
      if (selected && busy_age > 3 && !mode) ++violations;
      if (idle_age > 3 && mode) ++violations;
      const bool bypass = harness.mem_port(i).ecc_bypass;
      if (bypass != (harness.shape(i).ecc && harness.mem_port(i).test_mode)) ++bypass_wrong;
    }
  });

  start_march(*h, sel);
  h->clock(2000);
  functional_roundtrip(*h, 0, 1000, 0xCAFEF00Dull, "during a run of other instances");
  functional_roundtrip(*h, 7, 8000, 0x12345, "during a run of other instances");
  const RunResult result = h->wait_done(1000000, h->cycle());
  check(!result.timeout && (result.status & (kStFail | kStError)) == 0, "run status 0x%08x",
        result.status);
  h->clock(10);
  check(busy_cycles > 10000, "run too short to check");
  check(violations == 0, "%d cycles with o_test_mode wrong for a selected instance", violations);
  check(unselected_high == 0, "%d cycles with o_test_mode high on an unselected instance",
        unselected_high);
  check(bypass_wrong == 0, "%d cycles with o_mem_ecc_bypass not equal to test mode on ECC",
        bypass_wrong);
  functional_roundtrip(*h, 2, 41, 0x7777, "after the run");
  functional_roundtrip(*h, 4, 639, 0x0F0F0F0F0F0Full, "after the run");
  check_assertions(*h);
}

// TARGETS

void test_targets() {
  auto h = make_harness(121, case_bound(0));
  uint64_t runs = march_cm_bound(*h, 0xF);
  for (int i = 0; i < 4; ++i) runs += march_cm_bound(*h, 1u << i);
  arm(*h, case_bound(runs));
  uint32_t alone[4] = {};
  uint32_t deepest = 0;
  for (int i = 0; i < 4; ++i) {
    const RunResult result = h->run(kMarchCm, 1u << i);
    alone[i] = result.run_cycles;
    check(!result.timeout && (result.status & (kStFail | kStError)) == 0,
          "March C- on instance %d status 0x%08x", i, result.status);
    note("March C- instance %d (%u words) alone: RUN_CYCLES %u, 10N = %u", i, h->shape(i).depth,
         result.run_cycles, 10 * h->shape(i).depth);
    if (h->shape(i).depth > h->shape(deepest).depth) deepest = i;
  }
  const uint32_t limit0 = 10 * h->shape(0).depth + 64;
  check(alone[0] <= limit0, "March C- on 4096 words took %u, limit %u", alone[0], limit0);

  const RunResult group = h->run(kMarchCm, 0xF);
  const uint32_t group_mask = h->reg_read(kGroup);
  check(group_mask == 0xF, "instances 0-3 not in one group (GROUP 0x%x)", group_mask);
  check(!group.timeout && (group.status & (kStFail | kStError)) == 0, "group status 0x%08x",
        group.status);
  const uint32_t limit = alone[deepest] + 64;
  note("March C- instances 0-3 together: RUN_CYCLES %u, deepest alone %u, limit %u",
       group.run_cycles, alone[deepest], limit);
  check(group.run_cycles <= limit, "group took %u, limit %u", group.run_cycles, limit);
  check_assertions(*h);
}

// FAULT CORNER CASES

void test_garbage() {
  auto h = make_harness(131, case_bound(0));
  arm(*h, case_bound(march_cm_bound(*h, 0x4)));
  h->mem(2).add_fault("GARBAGE");
  const RunOutcome predicted = predict(*h, make_config(*h, kMarchCm, 0x4));
  const RunResult result = h->run(kMarchCm, 0x4);
  const uint32_t reads = 5 * h->shape(2).depth;
  note("garbage on instance 2: FAIL_COUNT %u, model %u, reads %u", result.fail_count[2],
       predicted.fail_count[2], reads);
  check(!result.timeout && (result.status & kStFail) && (result.inst_fail & 0x4),
        "garbage not flagged, status 0x%08x", result.status);
  check(result.fail_count[2] == predicted.fail_count[2], "FAIL_COUNT %u model %u",
        result.fail_count[2], predicted.fail_count[2]);
  check(result.fail_count[2] <= reads && result.fail_count[2] + 4 >= reads,
        "FAIL_COUNT %u for %u reads", result.fail_count[2], reads);
  check_assertions(*h);
}

void test_last_word_down() {
  auto h = make_harness(141, case_bound(0));
  // Instances 4 and 5 have 160 and 384 rows, so their last words sit below a power of two
  h->mem(4).add_fault("<x/1> 639:5");
  h->mem(5).add_fault("<x/0> 1535:140");
  const std::vector<uint64_t> program = {element(false, false, kLinear, 0, {kW0}),
                                         element(true, false, kLinear, 0, {kR0, kW1}),
                                         element(true, false, kLinear, 0, {kR1, kW0}),
                                         element(true, true, kLinear, 0, {kR0, kW1}),
                                         element(true, true, kComplement, 0, {kR1, kW0}),
                                         element(true, false, kPow2, 3, {kR0}), end()};
  check(!h->load_ucode(program), "load");
  for (const uint32_t sel : {0x30u, 0x31u}) {
    const RunOutcome predicted = predict(*h, make_config(*h, mode_of(kSrcUcode), sel, program));
    arm(*h, case_bound(run_bound(predicted)));
    const RunResult result = h->run(mode_of(kSrcUcode), sel);
    check(!result.timeout && (result.status & kStError) == 0, "status 0x%08x", result.status);
    for (const int i : {4, 5}) {
      check(result.fail_count[i] == predicted.fail_count[i],
            "sel 0x%x FAIL_COUNT[%d] %u model %u", sel, i, result.fail_count[i],
            predicted.fail_count[i]);
    }
    check(result.fail_count[0] == 0, "instance 0 fails");
    note("sel 0x%x FAIL_COUNT[4] %u [5] %u (model %u %u)", sel, result.fail_count[4],
         result.fail_count[5], predicted.fail_count[4], predicted.fail_count[5]);

    // Every element visits each word once: three reads expect 0 and two expect 1
    check(result.fail_count[4] == 3 && result.fail_count[5] == 2,
          "sel 0x%x FAIL_COUNT[4] %u expected 3, [5] %u expected 2", sel, result.fail_count[4],
          result.fail_count[5]);
  }
  check_assertions(*h);
}

void test_drdf() {
  auto h = make_harness(151, case_bound(0));
  arm(*h, case_bound(march_cm_bound(*h, 0x8)));
  h->mem(3).add_fault("<rr/~> 200:4");
  const RunOutcome cm_model = predict(*h, make_config(*h, kMarchCm, 0x8));
  const RunResult cm = h->run(kMarchCm, 0x8);
  check(cm.fail_count[3] == 0 && cm_model.fail_count[3] == 0,
        "March C- sees the DRDF: FAIL_COUNT %u model %u", cm.fail_count[3],
        cm_model.fail_count[3]);
  const RunOutcome raw_model = predict(*h, make_config(*h, kMarchRaw, 0x8));
  arm(*h, case_bound(run_bound(raw_model)));
  const RunResult raw = h->run(kMarchRaw, 0x8);
  check(raw.fail_count[3] > 0, "March RAW misses the DRDF");
  check(raw.fail_count[3] == raw_model.fail_count[3], "March RAW FAIL_COUNT %u model %u",
        raw.fail_count[3], raw_model.fail_count[3]);
  note("DRDF: March C- %u, March RAW %u (model %u)", cm.fail_count[3], raw.fail_count[3],
       raw_model.fail_count[3]);
  check_assertions(*h);
}

// OPENOCD OVER REMOTE_BITBANG

void test_openocd(const std::string& config, const std::string& log) {
  auto h = make_harness(161, case_bound(0));
  const OpenOcdRun run = run_openocd(*h, config, log, 200000000ull);
  if (!run.started) return;
  const std::string& text = run.log;
  check(text.find("tap/device found: 0x0c3b5001") != std::string::npos,
        "OpenOCD did not find IDCODE 0x0c3b5001");
  const std::vector<uint64_t> idcode = hex_after(text, "CMB IDCODE");
  check(!idcode.empty() && idcode[0] == kIdcode, "IDCODE scan result missing or wrong");
  const std::vector<uint64_t> regacc = hex_after(text, "CMB REGACC ID");
  const bool found = regacc.size() == 2;
  check(found && regacc[0] == kIdValue && (regacc[1] & 0x1F) == 0x1,
        "REGACC read of ID missing or wrong");
  if (found) {
    note("OpenOCD read IDCODE 0x%08llx, ID 0x%08llx status 0x%03llx over port %d",
         static_cast<unsigned long long>(idcode.empty() ? 0 : idcode[0]),
         static_cast<unsigned long long>(regacc[0]), static_cast<unsigned long long>(regacc[1]),
         run.port);
  }
  check_assertions(*h);
}

}  // namespace

// SUITE

int main(int argc, char** argv) {
  Arguments arguments(argc, argv);
  const std::string config = arguments.option("--openocd-cfg", CMB_TOP_TEST_DIR "/cmb_openocd.cfg");
  const std::string log = arguments.option("--openocd-log", "openocd.log");

  std::vector<Case> cases = {
      {"reg_access_tap", [] { test_reg_access(Master::kTap); }},
      {"reg_access_apb", [] { test_reg_access(Master::kApb); }},
      {"hammer_one_register", test_hammer},
      {"busy_refusals_apb", [] { test_busy_refusals(Master::kApb); }},
      {"busy_refusals_tap", [] { test_busy_refusals(Master::kTap); }},
      {"error_codes", test_error_codes},
      {"abort_restart", test_abort_restart},
      {"reset_in_pause", test_reset_in_pause},
      {"core_reset_alone", test_core_reset_alone},
      {"tap_reset_alone", test_tap_reset_alone},
      {"por_alone", test_por_alone},
      {"no_repeat_across_reset", test_no_repeat},
      {"rst_in_run_cycles", [] { test_reset_in_run(173, kRstLine); }},
      {"por_in_run_cycles", [] { test_reset_in_run(175, kPorLine); }},
      {"rst_in_power_on_load", test_rst_in_power_on_load},
      {"test_mode", test_test_mode},
      {"targets", test_targets},
      {"garbage_memory", test_garbage},
      {"last_word_down", test_last_word_down},
      {"drdf_back_to_back", test_drdf},
      {"openocd", [&] { test_openocd(config, log); }},
  };
  uint64_t seed = 181;
  for (const ReleasePattern& pattern : release_patterns()) {
    cases.push_back({pattern.case_name, [pattern, seed] { release_pattern(seed, pattern); }});
    seed += 2;
  }
  return run_selected(arguments.names(), cases);
}

#include <algorithm>
#include <cstdio>
#include <functional>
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

  const std::vector<Case> cases = {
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
      {"test_mode", test_test_mode},
      {"targets", test_targets},
      {"garbage_memory", test_garbage},
      {"last_word_down", test_last_word_down},
      {"drdf_back_to_back", test_drdf},
      {"openocd", [&] { test_openocd(config, log); }},
  };
  return run_selected(arguments.names(), cases);
}

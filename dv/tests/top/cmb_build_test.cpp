#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <iterator>
#include <string>
#include <type_traits>
#include <vector>

#include "Vcmb_tb_top.h"
#include "cmb_harness.h"
#include "cmb_ref_model.h"
#include "cmb_test_common.h"

using namespace cmb;
using namespace cmb::test;

namespace {

// BUILDS
// Figures of the shipped builds as the specification and the build packages give them
struct BuildFacts {
  std::string name;
  uint32_t num_inst;
  uint32_t num_rom;
  uint32_t options;  // HAS_REPAIR, HAS_DIAG, HAS_ROM, HAS_APB, HAS_TRANSPARENT in bits 0 to 4
  uint32_t fabric_lat;
  std::vector<std::pair<uint32_t, uint32_t>> shapes;  // depth x width of the leading instances
};

const BuildFacts kLean{"lean", 3, 1, 0x0, 1, {{1024, 32}, {384, 16}, {256, 72}}};
const BuildFacts kMax{"max", 32, 4, 0x1F, 2, {{65536, 144}}};
const BuildFacts* build = nullptr;

bool is_lean() { return build == &kLean; }

uint32_t build_value() {
  return (build->num_inst & 0x3F) | ((build->num_rom & 0x7) << 8) | (build->options << 16);
}

uint32_t all_mask() { return build->num_inst >= 32 ? 0xFFFFFFFFu : (1u << build->num_inst) - 1; }

// STATUS expected after a run. Without the repair option bits 17 to 19 are fixed.
// With it ra_valid depends on when the repair search ends, so only repair_valid is
// checked, against its pin.
uint32_t status_mask() {
  return is_lean() ? 0xFFFFFFFFu : ~(kStRaValid | kStFuseBusy | kStRepairValid);
}

uint32_t expected_status(const RunOutcome& want) {
  uint32_t status = kStReady | kStDone;
  if (want.inst_fail) status |= kStFail;
  if (want.err_code) status |= kStError | (want.err_code << 8);
  if (want.overweight) status |= kStOverweight;
  if (is_lean()) status |= kStRepairValid;
  return status;
}

void compare(Harness& h, const RunResult& seen, const RunOutcome& want, const char* label) {
  check(!seen.timeout && !seen.start_refused, "%s: timeout %d, START refused %d", label,
        seen.timeout, seen.start_refused);
  const uint32_t status = expected_status(want);
  check((seen.status & status_mask()) == status, "%s: STATUS 0x%08x expected 0x%08x", label,
        seen.status, status);
  if (!is_lean()) {
    check(((seen.status & kStRepairValid) != 0) == h.repair_valid(),
          "%s: STATUS.repair_valid %d, pin %d", label, (seen.status & kStRepairValid) != 0,
          h.repair_valid());
  }
  check(seen.inst_fail == want.inst_fail, "%s: INST_FAIL 0x%08x model 0x%08x", label,
        seen.inst_fail, want.inst_fail);
  check(seen.steps == want.steps, "%s: STEPS %u model %u", label, seen.steps, want.steps);
  for (int i = 0; i < h.num_inst(); ++i) {
    const uint32_t count = i < static_cast<int>(seen.fail_count.size()) ? seen.fail_count[i] : ~0u;
    check(count == want.fail_count[i], "%s: FAIL_COUNT[%d] %u model %u", label, i, count,
          want.fail_count[i]);
  }
}

void add_faults(Harness& h, int inst, const std::vector<std::string>& faults) {
  for (const std::string& fault : faults) h.mem(inst).add_fault(fault);
}

std::string cell(const InstShape& shape, uint32_t bank, uint32_t row, uint32_t col, uint32_t bit) {
  return std::to_string(shape.pack(bank, row, col)) + ":" + std::to_string(bit);
}

// Two faults per instance from a fixed seed, a stuck-at cell that March C- always
// finds and one transition, coupling or read disturb fault
void seeded_faults(Harness& h, int inst, uint64_t& state) {
  const InstShape& shape = h.shape(inst);
  auto pick = [&](uint32_t limit) {
    state = state * 6364136223846793005ull + 1442695040888963407ull;
    return static_cast<uint32_t>((state >> 33) % limit);
  };
  auto any_cell = [&] {
    const uint32_t bank = pick(shape.banks);
    const uint32_t row = pick(shape.rows);
    const uint32_t col = pick(shape.colmux);
    return cell(shape, bank, row, col, pick(shape.width));
  };
  auto two_cells = [&] {
    const std::string aggressor = any_cell();
    std::string victim = any_cell();
    while (victim == aggressor) victim = any_cell();
    return aggressor + " " + victim;
  };
  h.mem(inst).add_fault(std::string(pick(2) ? "<x/1> " : "<x/0> ") + any_cell());
  switch (pick(5)) {
    case 0: h.mem(inst).add_fault("<^/0> " + any_cell()); break;
    case 1: h.mem(inst).add_fault("<v/1> " + any_cell()); break;
    case 2: h.mem(inst).add_fault("<^/~> " + two_cells()); break;
    case 3: h.mem(inst).add_fault("<1/0> " + two_cells()); break;
    default: h.mem(inst).add_fault("<r/~> " + any_cell()); break;
  }
}

// BUILD AND RUN REGISTERS

void test_build_register() {
  auto h = make_harness(301, case_bound(0));

  // Harness table against the build facts
  check(static_cast<uint32_t>(h->num_inst()) == build->num_inst, "harness sees %d instances",
        h->num_inst());
  check(static_cast<uint32_t>(h->num_rom()) == build->num_rom, "harness sees %d ROMs",
        h->num_rom());
  check(static_cast<uint32_t>(h->fabric_lat()) == build->fabric_lat, "FABRIC_LAT %d",
        h->fabric_lat());
  for (size_t i = 0; i < build->shapes.size() && i < static_cast<size_t>(h->num_inst()); ++i) {
    const InstShape& shape = h->shape(static_cast<int>(i));
    check(shape.depth == build->shapes[i].first && shape.width == build->shapes[i].second,
          "instance %zu is %u x %u", i, shape.depth, shape.width);
  }

  check(read_ok(*h, kId) == kIdValue, "ID");
  const uint32_t value = read_ok(*h, kBuild);
  note("BUILD 0x%08x", value);
  check(value == build_value(), "BUILD 0x%08x expected 0x%08x", value, build_value());

  // Run registers at reset
  uint32_t status = kStReady;
  if (is_lean()) status |= kStRepairValid;
  const uint32_t status_read = read_ok(*h, kStatus);
  check((status_read & status_mask()) == status, "STATUS 0x%08x expected 0x%08x", status_read,
        status);
  check(((status_read & kStRepairValid) != 0) == h->repair_valid(),
        "STATUS.repair_valid %d, pin %d", (status_read & kStRepairValid) != 0, h->repair_valid());
  struct Reset {
    uint32_t addr;
    uint32_t value;
    const char* name;
  };
  const Reset resets[] = {
      {kCtrl, 0, "CTRL"},
      {kMode, 0, "MODE"},
      {kInstSel, all_mask(), "INST_SEL"},
      {kToggleBudget, 0xFFFF, "TOGGLE_BUDGET"},
      {kStepBudget, 0x00100000, "STEP_BUDGET"},
      {kRunCycles, 0, "RUN_CYCLES"},
      {kInstFail, 0, "INST_FAIL"},
      {kUcodeAddr, 0, "UCODE_ADDR"},
      {kUcodeLo, 0, "UCODE_LO"},
      {kUcodeHi, 0, "UCODE_HI"},
      {kIrqEn, 0, "IRQ_EN"},
      // The power-on repair load sets the fuse event when it ends
      {kIrqStatus, h->has_repair() ? 0x8u : 0u, "IRQ_STATUS"},
      {kGroup, 0, "GROUP"},
      {kPc, 0, "PC"},
      {kSteps, 0, "STEPS"},
      {kOverweight, 0, "OVERWEIGHT"},
      {kByteMask, 0x3FFFF, "BYTE_MASK"},
  };
  for (const Reset& reset : resets) {
    const uint32_t read = read_ok(*h, reset.addr);
    check(read == reset.value, "%s reset 0x%08x expected 0x%08x", reset.name, read, reset.value);
  }

  // FAIL_COUNT entries past the instance count read 0
  for (uint32_t i = 0; i < 32; ++i) {
    const uint32_t read = read_ok(*h, kFailCount + i);
    check(read == 0, "FAIL_COUNT[%u] reset 0x%08x", i, read);
  }

  // INST_SEL bits at or above NUM_INST read 0
  write_ok(*h, kInstSel, 0xFFFFFFFF);
  check(read_ok(*h, kInstSel) == all_mask(), "INST_SEL upper bits not 0");
  write_ok(*h, kInstSel, 0x5);
  check(read_ok(*h, kInstSel) == 0x5, "INST_SEL 0x5");
  check(!h->busy() && !h->done() && !h->fail() && !h->irq(), "status pins at reset");
  check_assertions(*h);
}

// APB ABSENT

void test_apb_absent() {
  auto h = make_harness(311, case_bound(0));
  h->master = Master::kTap;
  uint64_t wrong_pins = 0;
  uint64_t busy_cycles = 0;
  h->add_monitor([&](Harness& harness) {
    if (!harness.rst_n()) return;
    Vcmb_tb_top& dut = harness.dut();
    if (!dut.o_pready || !dut.o_pslverr || dut.o_prdata != 0) ++wrong_pins;
    if (harness.busy()) ++busy_cycles;
  });

  // Values the TAP sees before the stray traffic
  write_ok(*h, kIrqEn, 0x5);
  write_ok(*h, kUcodeLo, 0x13572468);
  const uint32_t addrs[] = {kMode,  kInstSel,   kToggleBudget, kStepBudget,
                            kIrqEn, kUcodeAddr, kUcodeLo,      kByteMask};
  uint32_t before[std::size(addrs)];
  for (size_t k = 0; k < std::size(addrs); ++k) before[k] = read_ok(*h, addrs[k]);

  // Reads, writes, a partial strobe, START and microcode writes
  ApbBfm& apb = h->apb();
  apb.clear_results();
  const uint32_t words[] = {kId, kBuild, kStatus, kMode, kInstSel, kIrqEn, kUcodeLo, 0x3FF};
  for (const uint32_t addr : words) {
    ApbBfm::Transfer read;
    read.addr = addr;
    apb.post(read);
  }
  for (size_t k = 0; k < std::size(addrs); ++k) {
    ApbBfm::Transfer write;
    write.write = true;
    write.addr = addrs[k];
    write.wdata = ~before[k];
    apb.post(write);
  }
  ApbBfm::Transfer partial;
  partial.write = true;
  partial.addr = kIrqEn;
  partial.wdata = 0xA;
  partial.pstrb = 0x3;
  apb.post(partial);
  ApbBfm::Transfer start;
  start.write = true;
  start.addr = kCtrl;
  start.wdata = kStart;
  apb.post(start);
  ApbBfm::Transfer ucode_hi;
  ucode_hi.write = true;
  ucode_hi.addr = kUcodeHi;
  ucode_hi.wdata = 0x6000;
  apb.post(ucode_hi);

  // Back-to-back transfers while the TAP reads, so both hosts meet
  for (int k = 0; k < 3000; ++k) {
    ApbBfm::Transfer write;
    write.write = true;
    write.addr = kIrqEn;
    write.wdata = static_cast<uint32_t>(k);
    apb.post(write);
  }
  const RegResult tap_read = h->tap().reg_access(false, kIrqEn, 0);
  check(tap_read.ok() && tap_read.rdata == 0x5, "TAP read of IRQ_EN during APB writes 0x%x",
        tap_read.rdata);
  check(!apb.idle(), "APB traffic ended before the TAP read");
  apb.wait_idle();

  int refused = 0;
  for (const ApbBfm::Transfer& transfer : apb.results()) {
    check(transfer.done && !transfer.timeout, "APB transfer to 0x%03x did not complete",
          transfer.addr);
    check(transfer.waits == 0, "APB transfer to 0x%03x waited %u cycles", transfer.addr,
          transfer.waits);
    check(transfer.rdata == 0, "APB transfer to 0x%03x returned 0x%08x", transfer.addr,
          transfer.rdata);
    refused += transfer.slverr;
  }
  check(refused == static_cast<int>(apb.results().size()), "%d of %zu transfers with PSLVERR",
        refused, apb.results().size());

  // Nothing changed
  h->clock(200);
  for (size_t k = 0; k < std::size(addrs); ++k) {
    const uint32_t after = read_ok(*h, addrs[k]);
    check(after == before[k], "register 0x%03x changed to 0x%08x by APB (was 0x%08x)", addrs[k],
          after, before[k]);
  }
  const uint32_t status = read_ok(*h, kStatus);
  check((status & (kStBusy | kStDone)) == 0, "STATUS 0x%08x after an APB START", status);
  check(busy_cycles == 0, "a run started from APB (%llu busy cycles)",
        static_cast<unsigned long long>(busy_cycles));
  check(wrong_pins == 0, "%llu cycles out of reset with o_pready, o_pslverr or o_prdata wrong",
        static_cast<unsigned long long>(wrong_pins));
  note("%zu APB transfers, each done in its access cycle with PSLVERR", apb.results().size());

  // Pins while the core is in reset are given by the ports table only, so they are printed
  h->set_rst_n(false);
  h->clock(4);
  note("in core reset: o_pready %d o_pslverr %d o_prdata 0x%x", h->dut().o_pready,
       h->dut().o_pslverr, h->dut().o_prdata);
  h->set_rst_n(true);
  h->clock(10);
  check_assertions(*h);
}

// REGISTERS OF OPTIONS LEFT OUT

void check_functional_rom(Harness& h) {
  // Only the mux is in series, so the ROM port follows its functional inputs at once
  Vcmb_tb_top& dut = h.dut();
  for (int r = 0; r < h.num_rom(); ++r) {
    for (const uint32_t addr : {0x0000u, 0x00A5u, 0x5A5Au}) {
      using CePins = std::remove_reference_t<decltype(dut.i_fn_rom_ce)>;
      using AddrPins = std::remove_reference_t<decltype(dut.i_fn_rom_addr)>;
      dut.i_fn_rom_ce = static_cast<CePins>(1u << r);
      dut.i_fn_rom_addr = static_cast<AddrPins>(uint64_t(addr) << (16 * r));
      dut.eval();
      const uint32_t ce = (dut.o_rom_ce >> r) & 1u;
      const uint32_t seen = static_cast<uint32_t>((uint64_t(dut.o_rom_addr) >> (16 * r)) & 0xFFFF);
      check(ce == 1 && seen == addr, "ROM %d: o_rom_ce %u o_rom_addr 0x%04x for 0x%04x", r, ce,
            seen, addr);
      check(((dut.o_rom_test_mode >> r) & 1u) == 0, "ROM %d in test mode", r);
    }
  }
  for (size_t w = 0; w < std::size(dut.i_rom_rdata.m_storage); ++w) {
    dut.i_rom_rdata[w] = 0x9E3779B9u * static_cast<uint32_t>(w + 1);
  }
  dut.eval();
  for (size_t w = 0; w < std::size(dut.i_rom_rdata.m_storage); ++w) {
    check(dut.o_fn_rom_rdata[w] == dut.i_rom_rdata[w], "o_fn_rom_rdata word %zu 0x%08x", w,
          dut.o_fn_rom_rdata[w]);
  }
  dut.i_fn_rom_ce = 0;
  dut.i_fn_rom_addr = 0;
  dut.eval();
}

void test_unbuilt_registers() {
  auto h = make_harness(321, case_bound(0));
  if (!is_lean()) {
    // Every option is built, so MODE keeps its option fields
    write_ok(*h, kMode, 0x0001F805);
    check(read_ok(*h, kMode) == 0x0001F805, "MODE option fields not kept");
    write_ok(*h, kMode, 0);
    expect_write_refused(*h, kCtrl, kResume);
    check_assertions(*h);
    return;
  }

  // Repair, diagnostics and ROM blocks are unmapped
  const uint32_t unmapped[] = {
      0x040, 0x041, 0x042, 0x05F,                                     // diagnostics
      0x060, 0x061, 0x070, 0x074, 0x0C0, 0x0C1, 0x0C2, 0x0C4, 0x0DF,  // repair and fuse
      0x0E0, 0x0E1, 0x0E2, 0x0E8, 0x0EC, 0x0FF,                       // ROM test
      0x100, 0x17F, 0x1FF,                                            // fail log
      0x200, 0x23C, 0x27F,                                            // repair words
  };
  for (const uint32_t addr : unmapped) {
    expect_read_refused(*h, addr);
    expect_write_refused(*h, addr, 0xFFFFFFFF);
  }

  // MODE option fields read 0, src and alg are kept
  write_ok(*h, kMode, 0x0001F80D);
  uint32_t mode = read_ok(*h, kMode);
  check(mode == 0xD, "MODE 0x%08x after writing 0x0001F80D, expected 0xD", mode);
  write_ok(*h, kMode, 0x00010000);
  mode = read_ok(*h, kMode);
  check(mode == 0, "MODE 0x%08x after writing retest alone", mode);

  // RESUME always refused, idle and busy
  expect_write_refused(*h, kCtrl, kResume, "(RESUME while idle)");
  const std::vector<uint64_t> program = {pause(20000), end()};
  check(!h->load_ucode(program), "load");
  RunSpec spec;
  spec.mode = kSrcUcode | (1u << 11);  // stop_en has no effect without diagnostics
  spec.inst_sel = 0x1;
  arm(*h, case_bound(run_bound(predict(*h, spec, program)) + march_cm_bound(*h, all_mask())));
  check(!h->start(spec), "START refused");
  check(h->run_until([&] { return h->busy(); }, 2000), "run did not start");
  expect_write_refused(*h, kCtrl, kResume, "(RESUME while busy)");
  check(h->busy(), "run ended by RESUME");
  const RunResult paused = h->wait_done(100000, h->cycle());
  check(!paused.timeout && (paused.status & (kStError | kStAborted)) == 0,
        "pause run status 0x%08x", paused.status);

  // START with MODE.src = ROM test is refused and changes nothing
  write_ok(*h, kMode, kSrcRom);
  expect_write_refused(*h, kCtrl, kStart, "(START with MODE.src = ROM test)");
  h->clock(50);
  const uint32_t status = read_ok(*h, kStatus);
  check((status & kStBusy) == 0 && status == paused.status,
        "STATUS 0x%08x after a refused ROM START (was 0x%08x)", status, paused.status);
  check(!h->busy(), "ROM START ran");

  // Outputs of the missing units
  uint64_t repair_wrong = 0;
  uint64_t fuse_wrong = 0;
  h->add_monitor([&](Harness& harness) {
    for (int i = 0; i < harness.num_inst(); ++i) {
      if (!(harness.mem_port(i).repair == RepairWord{})) ++repair_wrong;
    }
    Vcmb_tb_top& dut = harness.dut();
    if (dut.o_fuse_addr || dut.o_fuse_sense || dut.o_fuse_pgm || dut.o_fuse_bit) ++fuse_wrong;
    if (harness.rst_n() && harness.por_n() && !harness.repair_valid()) ++repair_wrong;
  });
  write_ok(*h, kMode, kMarchCm);
  const RunResult run = h->run(kMarchCm, all_mask());
  check(!run.timeout && (run.status & kStError) == 0, "March C- status 0x%08x", run.status);
  check(repair_wrong == 0, "%llu cycles with o_mem_repair not 0 or o_repair_valid low",
        static_cast<unsigned long long>(repair_wrong));
  check(fuse_wrong == 0, "%llu cycles with fuse outputs not 0",
        static_cast<unsigned long long>(fuse_wrong));
  check_functional_rom(*h);

  // o_repair_valid follows the power-on reset alone
  h->set_por_n(false);
  h->clock(3);
  check(!h->repair_valid(), "o_repair_valid high in power-on reset");
  h->set_por_n(true);
  h->clock(4);
  check(h->repair_valid(), "o_repair_valid low after power-on reset");
  h->set_rst_n(false);
  h->clock(3);
  check(h->repair_valid(), "o_repair_valid dropped by i_rst_n");
  h->set_rst_n(true);
  h->clock(10);
  const uint32_t status_after = read_ok(*h, kStatus);
  check(status_after == (kStReady | kStRepairValid), "STATUS 0x%08x after resets", status_after);
  check_assertions(*h);
}

// BUILT-IN SET ON EVERY LEAN INSTANCE

void test_builtin_all() {
  auto h = make_harness(331, case_bound(0));
  add_faults(*h, 0, {"<x/0> 1023:31", "<^/~> 5:0 9:0", "<rr/~> 300:12", "AF alias 17 18"});
  add_faults(*h, 1, {"<v/1> 383:15", "<1/0> 100:3 101:3", "ADOF 64 3", "<00/1> 200:7"});
  add_faults(*h, 2, {"<x/1> 0:71", "<00/1> 200:40", "<^/1> 10:5 10:6", "<r/~> 255:0"});

  RunSpec spec;
  spec.mode = kSrcSet;
  spec.inst_sel = all_mask();
  const RunOutcome want = predict(*h, spec);
  arm(*h, case_bound(run_bound(want)));
  const RunResult seen = h->run(spec);
  compare(*h, seen, want, "faulty");
  check(want.inst_fail == all_mask(), "model INST_FAIL 0x%x, every instance has a stuck-at cell",
        want.inst_fail);
  note("faulty run: RUN_CYCLES %u STEPS %u FAIL_COUNT %u %u %u (model %u %u %u)", seen.run_cycles,
       seen.steps, seen.fail_count[0], seen.fail_count[1], seen.fail_count[2], want.fail_count[0],
       want.fail_count[1], want.fail_count[2]);

  // Same run without faults, then one instance in several groups
  for (int i = 0; i < h->num_inst(); ++i) h->mem(i).clear_faults();
  const RunOutcome clean_want = predict(*h, spec);
  arm(*h, case_bound(run_bound(clean_want)));
  const RunResult clean = h->run(spec);
  compare(*h, clean, clean_want, "clean");
  check(clean.inst_fail == 0, "clean run INST_FAIL 0x%x", clean.inst_fail);

  h->mem(1).add_fault("<x/1> 0:0");
  spec.toggle_budget = 6;
  const RunOutcome split_want = predict(*h, spec);
  arm(*h, case_bound(run_bound(split_want)));
  const RunResult split = h->run(spec);
  compare(*h, split, split_want, "budget 6");
  check(split_want.groups.size() == 2, "model forms %zu groups", split_want.groups.size());
  const uint32_t group = read_ok(*h, kGroup);
  const uint32_t last_group = split_want.groups.empty() ? 0 : split_want.groups.back();
  check(group == last_group, "GROUP 0x%x, model last group 0x%x", group, last_group);
  check(split.steps == 2 * clean.steps, "STEPS %u over two groups, one group %u", split.steps,
        clean.steps);
  note("budget 6: groups %zu, RUN_CYCLES %u", split_want.groups.size(), split.run_cycles);
  check_assertions(*h);
}

// MAX BUILD: 64K x 144 WITH SMALL INSTANCES

void test_max_big_instance() {
  auto h = make_harness(341, case_bound(0));
  // Instance 0 is 4096 rows x 16 columns, packed {row, col}
  add_faults(*h, 0, {"<x/0> 65535:143", "<x/1> 0:0", "<^/~> 4096:70 4097:70", "<v/1> 32768:1",
                     "<1/0> 1000:7 1001:7", "ADOF 12345 15"});
  add_faults(*h, 1, {"<x/0> 47:15"});
  add_faults(*h, 5, {"<rr/~> 100:39", "<^/0> 127:0"});
  add_faults(*h, 10, {"<x/1> 39:7"});
  add_faults(*h, 16, {"<^/0> 31:63"});

  RunSpec spec;
  spec.mode = kMarchCm;
  spec.inst_sel = (1u << 0) | (1u << 1) | (1u << 5) | (1u << 10) | (1u << 16);
  arm(*h, case_bound(march_cm_bound(*h, spec.inst_sel)));
  const RunOutcome want = predict(*h, spec);
  const auto begin = std::chrono::steady_clock::now();
  const RunResult seen = h->run(spec);
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  compare(*h, seen, want, "March C-");
  check(want.groups.size() == 1, "model forms %zu groups", want.groups.size());
  const uint32_t group = read_ok(*h, kGroup);
  check(group == spec.inst_sel, "GROUP 0x%08x expected 0x%08x", group, spec.inst_sel);
  check(want.inst_fail == 0x10423, "model INST_FAIL 0x%x", want.inst_fail);

  const uint32_t depth = h->shape(0).depth;
  const uint32_t limit = 10 * depth + 64;
  note("March C- on %u x %u with 4 small instances: RUN_CYCLES %u, 10N + 64 = %u, %.1f s",
       depth, h->shape(0).width, seen.run_cycles, limit, seconds);
  note("FAIL_COUNT[0] %u (model %u), [1] %u [5] %u [10] %u [16] %u", seen.fail_count[0],
       want.fail_count[0], seen.fail_count[1], seen.fail_count[5], seen.fail_count[10],
       seen.fail_count[16]);
  check(seen.run_cycles <= limit, "RUN_CYCLES %u over %u", seen.run_cycles, limit);
  check_assertions(*h);
}

// MAX BUILD: MARCH C- ON EVERY INSTANCE

void test_max_all_march() {
  auto h = make_harness(351, case_bound(0));
  uint64_t state = 0x5EED0351ull;
  for (int i = 0; i < h->num_inst(); ++i) seeded_faults(*h, i, state);
  // Corners of the non-power-of-two instances: the last word seen in a down pass
  h->mem(4).add_fault("<v/1> " + cell(h->shape(4), 3, 99, 15, 35));
  h->mem(20).add_fault("<^/0> 99:7");

  // Instance 0 is left out because its 64K words would set the element length of
  // the whole group, five times that of the next deepest. max_big_instance runs it.
  RunSpec spec;
  spec.mode = kMarchCm;
  spec.inst_sel = all_mask() & ~1u;
  arm(*h, case_bound(march_cm_bound(*h, spec.inst_sel)));
  const RunOutcome want = predict(*h, spec);
  const RunResult seen = h->run(spec);
  compare(*h, seen, want, "instances 1 to 31");
  check(want.inst_fail == spec.inst_sel, "model INST_FAIL 0x%08x", want.inst_fail);

  uint32_t weight = 0;
  uint32_t depth = 0;
  for (int i = 1; i < h->num_inst(); ++i) {
    weight += h->shape(i).weight;
    depth = std::max(depth, h->shape(i).depth);
  }
  const uint32_t group = read_ok(*h, kGroup);
  const uint32_t overweight = read_ok(*h, kOverweight);
  check(want.groups.size() == 1, "total weight %u, model groups %zu", weight, want.groups.size());
  check(group == spec.inst_sel, "GROUP 0x%08x with the default budget", group);
  check(overweight == 0, "OVERWEIGHT 0x%08x", overweight);
  note("instances 1 to 31, weight %u, one group: RUN_CYCLES %u (10N + 64 = %u for N = %u)",
       weight, seen.run_cycles, 10 * depth + 64, depth);
  check(seen.run_cycles <= 10 * depth + 64, "RUN_CYCLES %u", seen.run_cycles);

  // A budget of 8 splits the shallow instances into groups and leaves two overweight
  uint32_t shallow = 0;
  for (int i = 1; i < h->num_inst(); ++i) {
    if (h->shape(i).depth <= 512) shallow |= 1u << i;
  }
  spec.inst_sel = shallow;
  spec.toggle_budget = 8;
  arm(*h, case_bound(march_cm_bound(*h, spec.inst_sel, spec.toggle_budget)));
  const RunOutcome split_want = predict(*h, spec);
  const RunResult split = h->run(spec);
  compare(*h, split, split_want, "budget 8");
  const uint32_t split_group = read_ok(*h, kGroup);
  const uint32_t split_overweight = read_ok(*h, kOverweight);
  check(split_want.groups.size() > 2, "model forms %zu groups", split_want.groups.size());
  check(!split_want.groups.empty() && split_group == split_want.groups.back(),
        "GROUP 0x%08x, model last group 0x%08x", split_group,
        split_want.groups.empty() ? 0 : split_want.groups.back());
  check(split_overweight == split_want.overweight && split_overweight == ((1u << 8) | (1u << 18)),
        "OVERWEIGHT 0x%08x model 0x%08x", split_overweight, split_want.overweight);
  note("budget 8 on 0x%08x: %zu groups, OVERWEIGHT 0x%08x, RUN_CYCLES %u", shallow,
       split_want.groups.size(), split_overweight, split.run_cycles);
  check_assertions(*h);
}

// TAP ACCESS AND A CORE RESET IN MID-RUN

void test_tap_and_reset() {
  auto h = make_harness(361, case_bound(0));
  h->master = Master::kTap;
  const uint32_t sel = is_lean() ? all_mask() : ((1u << 1) | (1u << 3) | (1u << 6) | (1u << 17));
  for (int i = 0; i < h->num_inst(); ++i) {
    if (!((sel >> i) & 1u)) continue;
    const InstShape& shape = h->shape(i);
    h->mem(i).add_fault("<x/1> " + cell(shape, shape.banks - 1, shape.rows - 1, shape.colmux - 1,
                                         shape.width - 1));
    h->mem(i).add_fault("<^/0> 3:0");
  }

  // Plain TAP accesses
  check(read_ok(*h, kId) == kIdValue, "ID through the TAP");
  check(read_ok(*h, kBuild) == build_value(), "BUILD through the TAP");
  write_ok(*h, kIrqEn, 0x3);
  write_ok(*h, kToggleBudget, 0x00C3);
  write_ok(*h, kByteMask, 0x2AAAA);
  check(read_ok(*h, kIrqEn) == 0x3, "IRQ_EN");
  check(read_ok(*h, kToggleBudget) == 0x00C3, "TOGGLE_BUDGET");
  check(read_ok(*h, kByteMask) == 0x2AAAA, "BYTE_MASK");
  write_ok(*h, kToggleBudget, 0xFFFF);
  write_ok(*h, kByteMask, 0x3FFFF);
  expect_write_refused(*h, kId, 0);
  expect_read_refused(*h, 0x015);

  // Microcode through the TAP: it survives the core reset
  const std::vector<uint64_t> program = {
      element(false, false, kLinear, 0, {kW0}),
      element(false, true, kLinear, 0, {kR0, kW1}),
      pause(3000),
      element(true, false, kLinear, 0, {kR1, kW0}),
      element(true, true, kComplement, 0, {kR0, kW1, kR1}),
      element(false, false, kPow2, 2, {kR1}),
      end()};
  check(!h->load_ucode(program), "microcode load through the TAP");
  check(read_ok(*h, kUcodeAddr) == program.size(), "UCODE_ADDR after the load");
  check(read_ok(*h, kUcodeLo) == static_cast<uint32_t>(program.back()) &&
            read_ok(*h, kUcodeHi) == static_cast<uint32_t>(program.back() >> 32),
        "holding registers after the load");

  // Runs start from the TAP. The max build reads the results back over APB to keep
  // the suite short, because one REGACC access costs about 1,000 core cycles.
  const Master collect_via = h->has_apb() ? Master::kApb : Master::kTap;
  const auto run = [&](const RunSpec& run_spec) {
    h->master = Master::kTap;
    const bool refused = h->start(run_spec);
    h->master = collect_via;
    RunResult result = h->wait_done(run_spec.timeout_cycles, h->cycle());
    result.start_refused = refused;
    h->master = Master::kTap;
    return result;
  };

  RunSpec spec;
  spec.mode = kSrcUcode;
  spec.inst_sel = sel;
  const RunOutcome first_want = predict(*h, spec, program);
  arm(*h, case_bound(5 * run_bound(first_want)));  // five starts, two of them cut short
  const RunResult first = run(spec);
  compare(*h, first, first_want, "first run");
  check(h->irq(), "done interrupt with IRQ_EN.done");

  // Core reset in mid-run, inside the second element
  check(!h->start(spec), "START through the TAP");
  check(h->run_until([&] { return h->busy(); }, 2000), "run did not start");
  uint32_t length = 0;
  for (int i = 0; i < h->num_inst(); ++i) {
    if ((sel >> i) & 1u) length = std::max(length, h->shape(i).depth);
  }
  h->clock(length + 300);
  check(h->busy(), "run ended before the reset");
  h->set_rst_n(false);
  h->clock(3);
  check(!h->busy() && !h->done() && !h->irq(), "busy %d done %d irq %d in core reset", h->busy(),
        h->done(), h->irq());
  bool any_test_mode = false;
  for (int i = 0; i < h->num_inst(); ++i) any_test_mode |= h->test_mode(i);
  check(!any_test_mode, "an instance stays in test mode in core reset");
  const RegResult in_reset = h->tap().reg_access(true, kIrqEn, 0xF);
  check(in_reset.done && in_reset.core_reset && in_reset.error && in_reset.rdata == 0,
        "TAP in core reset: done %d core_reset %d error %d rdata 0x%x", in_reset.done,
        in_reset.core_reset, in_reset.error, in_reset.rdata);
  h->set_rst_n(true);
  h->clock(10);

  // Registers are back at reset values
  uint32_t status = kStReady;
  if (is_lean()) status |= kStRepairValid;
  const uint32_t status_read = read_ok(*h, kStatus);
  check((status_read & status_mask()) == status, "STATUS 0x%08x after core reset", status_read);
  check(read_ok(*h, kMode) == 0, "MODE after core reset");
  check(read_ok(*h, kInstSel) == all_mask(), "INST_SEL after core reset");
  check(read_ok(*h, kIrqEn) == 0, "IRQ_EN after core reset");
  check(read_ok(*h, kRunCycles) == 0, "RUN_CYCLES after core reset");
  check(read_ok(*h, kInstFail) == 0, "INST_FAIL after core reset");
  check(read_ok(*h, kSteps) == 0, "STEPS after core reset");
  check(read_ok(*h, kUcodeAddr) == 0, "UCODE_ADDR after core reset");
  check(read_ok(*h, kFailCount + 1) == 0, "FAIL_COUNT[1] after core reset");

  // Clean run on the kept microcode
  const RunOutcome want = predict(*h, spec, program);
  const RunResult after = run(spec);
  compare(*h, after, want, "run after core reset");
  check(after.run_cycles == first.run_cycles, "RUN_CYCLES %u, before the reset %u",
        after.run_cycles, first.run_cycles);
  note("RUN_CYCLES %u before and %u after the core reset, FAIL_COUNT[1] %u (model %u)",
       first.run_cycles, after.run_cycles, after.fail_count[1], want.fail_count[1]);

  // ABORT through the TAP, then the same run again
  check(!h->start(spec), "START");
  h->clock(2000);
  write_ok(*h, kCtrl, kAbort);
  check(h->run_until([&] { return h->done() && !h->busy(); }, 1000), "ABORT slow");
  const uint32_t aborted = read_ok(*h, kStatus);
  check((aborted & (kStDone | kStAborted)) == (kStDone | kStAborted), "STATUS 0x%08x after ABORT",
        aborted);
  const RunOutcome again_want = predict(*h, spec, program);
  const RunResult again = run(spec);
  compare(*h, again, again_want, "run after abort");
  check(again.run_cycles == first.run_cycles, "RUN_CYCLES %u after abort", again.run_cycles);
  check_assertions(*h);
}

}  // namespace

// SUITE

int main(int argc, char** argv) {
  Arguments arguments(argc, argv);
  std::string build_name = arguments.flag("max") ? "max" : "";
  if (arguments.flag("lean")) build_name = "lean";

  // The build comes from the command line, or from the instance count
  if (build_name.empty()) {
    Harness probe(1);
    build_name = probe.num_inst() == 32 ? "max" : "lean";
  }
  build = build_name == "max" ? &kMax : &kLean;
  std::printf("build %s\n", build->name.c_str());

  std::vector<Case> cases = {{"build_register", test_build_register}};
  if (is_lean()) {
    cases.push_back({"apb_absent", test_apb_absent});
    cases.push_back({"unbuilt_registers", test_unbuilt_registers});
    cases.push_back({"builtin_all", test_builtin_all});
  } else {
    cases.push_back({"unbuilt_registers", test_unbuilt_registers});
    cases.push_back({"max_big_instance", test_max_big_instance});
    cases.push_back({"max_all_march", test_max_all_march});
  }
  cases.push_back({"tap_and_reset", test_tap_and_reset});
  return run_selected(arguments.names(), cases);
}

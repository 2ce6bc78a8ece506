#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

#include "Vcmb_tb_top.h"
#include "cmb_harness.h"
#include "cmb_ref_model.h"
#include "cmb_test_common.h"
#include "verilated.h"

using namespace cmb;
using namespace cmb::test;

namespace {

// MODE fields of the options
constexpr uint32_t kStopEn = 1u << 11;
constexpr uint32_t kStopN = 0xFu << 12;
constexpr uint32_t kRetest = 1u << 16;
constexpr uint32_t kTransparent = 1u << 17;
constexpr uint32_t kStartErr = 0x014;

// Default build, BUILD with every option: 8 instances, 1 ROM
constexpr uint32_t kBuildAll = 0x001F0108;

// OPTIONS
enum Option { kRepair = 0, kDiag = 1, kRom = 2, kApb = 3, kTrans = 4 };
const char* const kVariantNames[5] = {"no_repair", "no_diag", "no_rom", "no_apb", "no_transparent"};

struct Range {
  uint32_t first;
  uint32_t last;
};

// Register ranges that each option removes
const std::vector<Range> kUnmapped[5] = {
    {{0x060, 0x0DF}},
    {{0x040, 0x05F}, {0x100, 0x1FF}},
    {{0x0E0, 0x0FF}},
    {},
    {{0x200, 0x3FF}},
};

// PORT WATCH
// Counts, after every i_clk edge, the cycles in which an absent option's outputs
// leave the values of the option table.
struct PortWatch {
  uint64_t apb_wrong = 0;     // o_pready 1, o_pslverr 1, o_prdata 0
  uint64_t repair_wrong = 0;  // o_mem_repair and fuse outputs 0
  uint64_t valid_wrong = 0;   // o_repair_valid follows the synchronized i_por_n
  uint64_t rom_wrong = 0;     // ROM test mode 0, o_fn_rom_rdata = i_rom_rdata
  uint64_t edges = 0;
  uint32_t por_high_edges = 0;  // edges since i_por_n was last seen low
  bool por_seen_low = false;

  void sample(Harness& h) {
    Vcmb_tb_top& dut = h.dut();
    ++edges;
    if (!h.has_apb() && (!dut.o_pready || !dut.o_pslverr || dut.o_prdata != 0)) ++apb_wrong;
    if (!h.has_repair()) {
      // The repair ports are sampled ahead of the edge, so the first sample shows
      // the power-up state before any reset edge and is skipped
      bool wrong = dut.o_fuse_addr || dut.o_fuse_sense || dut.o_fuse_pgm || dut.o_fuse_bit;
      for (int i = 0; i < h.num_inst() && edges > 1; ++i) {
        wrong |= !(h.mem_port(i).repair == RepairWord{});
      }
      if (wrong) ++repair_wrong;

      // Low from the first edge of the power-on reset, high from the third edge
      // after its release, once the two-stage synchronizer has passed it
      if (!h.por_n()) {
        if (por_seen_low && h.repair_valid()) ++valid_wrong;
        por_seen_low = true;
        por_high_edges = 0;
      } else {
        ++por_high_edges;
        if (por_seen_low && por_high_edges >= 3 && !h.repair_valid()) ++valid_wrong;
      }
    }
    if (!h.has_rom()) {
      if (pin(dut.o_rom_test_mode, 0, h.num_rom()) != 0) ++rom_wrong;
      if (!wide_equal(dut.o_fn_rom_rdata, dut.i_rom_rdata)) ++rom_wrong;
    }
  }
};

// BENCH
struct Bench {
  std::unique_ptr<Harness> h;
  PortWatch watch;
  uint64_t watchdog = 0;
  uint64_t assertions_at_reset = 0;

  Bench(uint64_t seed, uint64_t watchdog_cycles) : h(std::make_unique<Harness>(seed)) {
    watchdog = watchdog_cycles;
    add_watchdog(*h, &watchdog);
    h->add_monitor([this](Harness& harness) { watch.sample(harness); });
    h->reset_all();
    assertions_at_reset = note_reset_assertions(*h);
  }

  ~Bench() {
    check_assertions(*h, assertions_at_reset);
    check(watch.apb_wrong == 0, "%llu cycles with APB outputs not 1, 1, 0",
          static_cast<unsigned long long>(watch.apb_wrong));
    check(watch.repair_wrong == 0, "%llu cycles with o_mem_repair or fuse outputs not 0",
          static_cast<unsigned long long>(watch.repair_wrong));
    check(watch.valid_wrong == 0, "%llu cycles with o_repair_valid not following i_por_n",
          static_cast<unsigned long long>(watch.valid_wrong));
    check(watch.rom_wrong == 0, "%llu cycles with a ROM port not functional",
          static_cast<unsigned long long>(watch.rom_wrong));
  }

  Harness& operator*() { return *h; }
};

// Two faults per instance from a fixed seed: a stuck-at cell that March C- always
// finds, then a transition, coupling or read disturb fault
void seeded_faults(Harness& h, uint64_t seed) {
  uint64_t state = seed;
  auto pick = [&](uint32_t limit) {
    state = state * 6364136223846793005ull + 1442695040888963407ull;
    return static_cast<uint32_t>((state >> 33) % limit);
  };
  for (int i = 0; i < h.num_inst(); ++i) {
    const InstShape& shape = h.shape(i);
    auto any_cell = [&] {
      const uint32_t addr = shape.pack(pick(shape.banks), pick(shape.rows), pick(shape.colmux));
      return std::to_string(addr) + ":" + std::to_string(pick(shape.width));
    };
    h.mem(i).add_fault(std::string(pick(2) ? "<x/1> " : "<x/0> ") + any_cell());
    const std::string aggressor = any_cell();
    std::string victim = any_cell();
    while (victim == aggressor) victim = any_cell();
    switch (pick(4)) {
      case 0: h.mem(i).add_fault("<^/0> " + aggressor); break;
      case 1: h.mem(i).add_fault("<^/~> " + aggressor + " " + victim); break;
      case 2: h.mem(i).add_fault("<1/0> " + aggressor + " " + victim); break;
      default: h.mem(i).add_fault("<r/~> " + aggressor); break;
    }
  }
}

bool rom_passes(Harness& h, int r, uint32_t addr) {
  Vcmb_tb_top& dut = h.dut();
  return pin(dut.o_rom_ce, r, 1) == 1 &&
         pin(dut.o_rom_addr, r * kPortAddrW, kPortAddrW) == addr &&
         pin(dut.o_rom_test_mode, r, 1) == 0;
}

Option absent_option(Harness& h) {
  if (!h.has_repair()) return kRepair;
  if (!h.has_diag()) return kDiag;
  if (!h.has_rom()) return kRom;
  if (!h.has_transparent()) return kTrans;
  return kApb;
}

uint32_t option_bit(Option option) { return 1u << (16 + option); }

// STATUS bits that a run decides. With repair, ra_valid depends on when the search
// ends, so it is left out, and repair_valid is checked against its pin.
uint32_t status_mask(const Harness& h) {
  return h.has_repair() ? ~(kStRaValid | kStFuseBusy | kStRepairValid) : ~0u;
}

// CASES

// March C- on every instance against the reference model, with stray traffic on
// the absent option's registers and ports while it runs
void test_march(uint64_t seed) {
  Bench b(seed, 400000);
  Harness& h = *b;
  const Option option = absent_option(h);
  seeded_faults(h, seed * 0x9E3779B97F4A7C15ull + 1);

  // Without diagnostics stop_en and stop_n read 0, so a stop mode write runs to the end
  RunSpec spec;
  spec.mode = option == kDiag ? (kMarchCm | kStopEn) : kMarchCm;
  spec.inst_sel = h.all_inst_mask();
  RunSpec model_spec = spec;
  model_spec.mode = kMarchCm;
  const RunOutcome want = predict(h, model_spec);
  check(want.inst_fail == h.all_inst_mask(),
        "model INST_FAIL 0x%x, every instance has a stuck cell", want.inst_fail);

  write_ok(h, kInstSel, spec.inst_sel);
  write_ok(h, kMode, spec.mode);
  write_ok(h, kCtrl, kStart);
  check(h.run_until([&] { return h.busy(); }, 1000), "run did not start");
  h.clock(500);
  uint64_t rom_cycles = 0;
  int rom_wrong = 0;
  switch (option) {
    case kDiag:
      expect_write_refused(h, kCtrl, kResume, "(RESUME while busy)");
      break;
    case kRom:
      // Functional ROM reads pass through while the SRAMs run
      while (rom_cycles < 3000) {
        const uint32_t addr = static_cast<uint32_t>(h.random64() & 0xFFFF);
        present_fn_read(h, 0, addr);
        if (!rom_passes(h, 0, addr)) ++rom_wrong;
        h.clock(1);
        ++rom_cycles;
      }
      check(rom_wrong == 0, "%d of %llu functional ROM reads not passed through during the run",
            rom_wrong, static_cast<unsigned long long>(rom_cycles));
      break;
    case kApb: {
      // A stray ABORT and START over APB change nothing
      ApbBfm& apb = h.apb();
      for (const uint32_t data : {kAbort, kStart}) {
        ApbBfm::Transfer write;
        write.write = true;
        write.addr = kCtrl;
        write.wdata = data;
        apb.post(write);
      }
      apb.wait_idle();
      break;
    }
    default:
      expect_write_refused(h, kRaStatus, 0, "(RA_STATUS while busy)");
      break;
  }
  check(h.busy(), "run ended early");
  const RunResult seen = h.wait_done(spec.timeout_cycles, h.cycle());

  check(!seen.timeout, "run timed out");
  uint32_t status = kStReady | kStDone;
  if (want.inst_fail) status |= kStFail;
  if (want.err_code) status |= kStError | (want.err_code << 8);
  if (want.overweight) status |= kStOverweight;
  if (!h.has_repair()) status |= kStRepairValid;
  check((seen.status & status_mask(h)) == status, "STATUS 0x%08x expected 0x%08x", seen.status,
        status);
  check(((seen.status & kStRepairValid) != 0) == h.repair_valid(), "STATUS.repair_valid %d, pin %d",
        (seen.status & kStRepairValid) != 0, h.repair_valid());
  check(seen.inst_fail == want.inst_fail, "INST_FAIL 0x%08x model 0x%08x", seen.inst_fail,
        want.inst_fail);
  check(seen.steps == want.steps, "STEPS %u model %u", seen.steps, want.steps);
  for (int i = 0; i < h.num_inst(); ++i) {
    const uint32_t count = i < static_cast<int>(seen.fail_count.size()) ? seen.fail_count[i] : ~0u;
    check(count == want.fail_count[i], "FAIL_COUNT[%d] %u model %u", i, count, want.fail_count[i]);
  }
  note("March C- on 0x%02x: RUN_CYCLES %u, INST_FAIL 0x%02x, FAIL_COUNT %u %u %u %u %u %u %u %u",
       spec.inst_sel, seen.run_cycles, seen.inst_fail, want.fail_count[0], want.fail_count[1],
       want.fail_count[2], want.fail_count[3], want.fail_count[4], want.fail_count[5],
       want.fail_count[6], want.fail_count[7]);
}

// Registers and ports of the absent option as the option table gives them
void test_absent(uint64_t seed) {
  Bench b(seed, 600000);
  Harness& h = *b;
  const Option option = absent_option(h);

  // BUILD clears the option bit alone
  const uint32_t build = read_ok(h, kBuild);
  check(build == (kBuildAll & ~option_bit(option)), "BUILD 0x%08x expected 0x%08x", build,
        kBuildAll & ~option_bit(option));

  // Every word of the removed ranges is refused, reads and writes
  for (const Range& range : kUnmapped[option]) {
    int wrong = 0;
    for (uint32_t addr = range.first; addr <= range.last; ++addr) {
      if (!read_refused(h, addr)) {
        if (++wrong <= 4) check(false, "read of 0x%03x not refused", addr);
      }
      const RegResult write = h.reg(true, addr, 0xFFFFFFFF);
      if (!(write.done && write.error && !write.core_reset)) {
        if (++wrong <= 4) check(false, "write to 0x%03x not refused", addr);
      }
    }
    check(wrong == 0, "%d accesses in 0x%03x to 0x%03x not refused", wrong, range.first,
          range.last);
  }

  // The blocks of the options that remain answer
  const uint32_t present[4] = {kRaStatus, kLogCount, kRomStatus, 0};
  for (int other = 0; other < 3; ++other) {
    if (other == option) continue;
    const RegResult result = h.reg(false, present[other]);
    check(result.ok(), "read of 0x%03x (%s present) refused", present[other],
          kVariantNames[other] + 3);
  }
  if (option != kRepair) {
    write_ok(h, kFuseRetry, 0x0101);
    check(read_ok(h, kFuseRetry) == 0x0101, "FUSE_RETRY not kept");
  }
  if (option != kRom) {
    write_ok(h, kMisrPoly, 0x12345678);
    check(read_ok(h, kMisrPoly) == 0x12345678, "MISR_POLY not kept");
  }

  // MODE keeps the fields of the options that remain
  const uint32_t mode_all = kMarchCm | kStopEn | kStopN | kRetest | kTransparent;
  uint32_t mode_want = mode_all;
  if (option == kRepair) mode_want &= ~kRetest;
  if (option == kDiag) mode_want &= ~(kStopEn | kStopN);
  if (option == kTrans) mode_want &= ~kTransparent;
  write_ok(h, kMode, mode_all);
  const uint32_t mode = read_ok(h, kMode);
  check(mode == mode_want, "MODE 0x%08x after writing 0x%08x, expected 0x%08x", mode, mode_all,
        mode_want);
  write_ok(h, kMode, kMarchCm);

  switch (option) {
    case kRepair: {
      // o_repair_valid follows the power-on reset and is kept through i_rst_n
      check(h.repair_valid(), "o_repair_valid low after the first reset");
      const uint32_t status = read_ok(h, kStatus);
      check((status & (kStRaValid | kStFuseBusy | kStRepairValid)) == kStRepairValid,
            "STATUS 0x%08x: ra_valid, fuse_busy, repair_valid", status);
      h.set_por_n(false);
      h.clock(5);
      check(!h.repair_valid(), "o_repair_valid high in power-on reset");
      h.set_por_n(true);
      h.clock(1);
      const bool first_edge = h.repair_valid();
      h.clock(4);
      check(h.repair_valid(), "o_repair_valid low after the power-on reset");
      note("o_repair_valid %d at the first edge after i_por_n rises", first_edge);
      h.set_rst_n(false);
      h.clock(4);
      check(h.repair_valid(), "o_repair_valid dropped by i_rst_n");
      h.set_rst_n(true);
      h.clock(4);

      // No power-on load, so fuse_busy stays low and START is taken at once
      h.set_por_n(false);
      h.clock(4);
      h.set_por_n(true);
      const uint32_t after_por = read_ok(h, kStatus);
      check((after_por & kStFuseBusy) == 0, "STATUS 0x%08x after the power-on reset", after_por);
      write_ok(h, kInstSel, 0x8);
      write_ok(h, kMode, kMarchCm);
      const RegResult start = h.reg(true, kCtrl, kStart);
      check(start.ok(), "START after the power-on reset refused");
      const RunResult run = h.wait_done(200000, h.cycle());
      check(!run.timeout && (run.status & (kStError | kStFuseBusy)) == 0,
            "run after the power-on reset: STATUS 0x%08x", run.status);
      break;
    }
    case kDiag: {
      expect_write_refused(h, kCtrl, kResume, "(RESUME while idle)");
      const RunResult run = h.run(kMarchCm, 0x8);
      expect_write_refused(h, kCtrl, kResume, "(RESUME after a run)");
      check(!run.timeout && (run.status & kStError) == 0, "March C- STATUS 0x%08x", run.status);
      break;
    }
    case kRom: {
      // A ROM run START is refused and changes nothing
      const RunResult run = h.run(kMarchCm, 0x8);
      check(!run.timeout && (run.status & kStError) == 0, "March C- STATUS 0x%08x", run.status);
      write_ok(h, kMode, kSrcRom);
      check(read_ok(h, kMode) == kSrcRom, "MODE.src = ROM test not kept");
      expect_write_refused(h, kCtrl, kStart, "(START with MODE.src = ROM test)");
      h.clock(50);
      const uint32_t status = read_ok(h, kStatus);
      check(!h.busy() && (status & status_mask(h)) == (run.status & status_mask(h)),
            "STATUS 0x%08x after a refused ROM START, was 0x%08x", status, run.status);

      // Functional ROM port while idle and in core reset
      int wrong = 0;
      for (const bool reset : {false, true}) {
        if (reset) h.set_rst_n(false);
        h.clock(2);
        for (const uint32_t addr : {0x0000u, 0x00A5u, 0x5A5Au, 0xFFFFu}) {
          present_fn_read(h, 0, addr);
          if (!rom_passes(h, 0, addr)) ++wrong;
          h.clock(1);
        }
      }
      h.set_rst_n(true);
      h.clock(10);
      check(wrong == 0, "%d functional ROM reads not passed through, idle or in reset", wrong);
      break;
    }
    case kTrans: {
      // Bit 17 reads 0, so a START that would be refused for a transparent
      // run with stop mode and retest runs as an ordinary one
      check(read_ok(h, kStartErr) == 0, "START_ERR not 0");
      write_ok(h, kInstSel, 0x8);
      write_ok(h, kMode, kMarchCm | kStopEn | kTransparent);
      check(read_ok(h, kMode) == (kMarchCm | kStopEn), "MODE keeps bit 17");
      const RegResult start = h.reg(true, kCtrl, kStart);
      check(start.ok(), "START with MODE bit 17 written refused");
      const RunResult run = h.wait_done(200000, h.cycle());
      check(!run.timeout && (run.status & kStError) == 0, "March C- STATUS 0x%08x", run.status);
      check(read_ok(h, kStartErr) == 0, "START_ERR not 0 after the run");
      break;
    }
    case kApb: {
      // Stray APB traffic: every transfer ends in its access cycle with an error
      const uint32_t before_irq = read_ok(h, kIrqEn);
      const uint32_t before_mode = read_ok(h, kMode);
      const uint32_t before_ucode = read_ok(h, kUcodeLo);
      ApbBfm& apb = h.apb();
      apb.clear_results();
      for (const uint32_t addr : {kBuild, kStatus, kMode, kIrqEn, kRomStatus, 0x3FFu}) {
        ApbBfm::Transfer read;
        read.addr = addr;
        apb.post(read);
      }
      for (const uint32_t addr : {kIrqEn, kMode, kUcodeLo, kInstSel, kCtrl}) {
        ApbBfm::Transfer write;
        write.write = true;
        write.addr = addr;
        write.wdata = addr == kCtrl ? kStart : 0x5A5A5A5A;
        apb.post(write);
      }
      apb.wait_idle();
      int wrong = 0;
      for (const ApbBfm::Transfer& transfer : apb.results()) {
        if (!transfer.done || transfer.timeout || !transfer.slverr || transfer.rdata != 0 ||
            transfer.waits != 0) {
          ++wrong;
        }
      }
      check(wrong == 0, "%d of %zu APB transfers not ended at once with PSLVERR and 0", wrong,
            apb.results().size());
      h.clock(50);
      check(!h.busy() && !h.done(), "APB START ran");
      check(read_ok(h, kIrqEn) == before_irq && read_ok(h, kMode) == before_mode &&
                read_ok(h, kUcodeLo) == before_ucode,
            "a register changed by APB");

      // In core reset and in power-on reset as well, which the port watch covers
      h.set_rst_n(false);
      h.clock(6);
      h.set_rst_n(true);
      h.set_por_n(false);
      h.clock(6);
      h.set_por_n(true);
      h.clock(20);
      break;
    }
  }
  note("%llu edges watched", static_cast<unsigned long long>(b.watch.edges));
}

}  // namespace

// SUITE

int main(int argc, char** argv) {
  const Option option = [] {
    Harness probe(1);
    const int absent = !probe.has_repair() + !probe.has_diag() + !probe.has_rom() +
                       !probe.has_apb() + !probe.has_transparent();
    if (absent != 1 || probe.num_inst() != 8) {
      std::printf("FAIL option_build (%d options absent, %d instances; expected the default build "
                  "with one option left out)\n0 passed, 1 failed\n",
                  absent, probe.num_inst());
      std::exit(1);
    }
    return absent_option(probe);
  }();
  const std::string variant = kVariantNames[option];
  std::printf("default build without %s\n", variant.c_str() + 3);

  const uint64_t seed = 601 + 10 * static_cast<uint64_t>(option);
  const std::vector<Case> cases = {
      {variant + "_march", [seed] { test_march(seed); }},
      {variant + "_absent", [seed] { test_absent(seed + 1); }},
  };
  return run_selected(Arguments(argc, argv).names(), cases);
}

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <iterator>
#include <memory>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

#include "Vcmb_tb_top.h"
#include "cmb_harness.h"
#include "cmb_test_common.h"
#include "verilated.h"

using namespace cmb;
using namespace cmb::test;

namespace {

constexpr uint32_t kPolyReset = 0x04C11DB7;
constexpr uint32_t kMaxRom = 4;
constexpr int kPortDataW = 144;

// PIN ACCESS
template <std::size_t W>
DataWord wide_word(const VlWide<W>& signal, int index) {
  DataWord word;
  for (int b = 0; b < kPortDataW; ++b) {
    const int bit = index * kPortDataW + b;
    word.set(b, (signal[bit / 32] >> (bit % 32)) & 1u);
  }
  return word;
}

bool rom_ce(Harness& h, int r) { return pin(h.dut().o_rom_ce, r, 1); }
uint32_t rom_addr(Harness& h, int r) {
  return static_cast<uint32_t>(pin(h.dut().o_rom_addr, r * kPortAddrW, kPortAddrW));
}
bool rom_test_mode(Harness& h, int r) { return pin(h.dut().o_rom_test_mode, r, 1); }
DataWord fn_rom_rdata(Harness& h, int r) { return wide_word(h.dut().o_fn_rom_rdata, r); }
DataWord rom_rdata_in(Harness& h, int r) { return wide_word(h.dut().i_rom_rdata, r); }

// REFERENCE SIGNATURE
uint32_t fold(const DataWord& word) {
  uint32_t folded = 0;
  for (int k = 0; k < 5; ++k) {
    const int lsb = 32 * k;
    folded ^= static_cast<uint32_t>(word.w[lsb / 64] >> (lsb % 64));
  }
  return folded;
}

uint32_t misr_step(uint32_t misr, uint32_t folded, uint32_t poly) {
  return ((misr << 1) ^ ((misr >> 31) ? poly : 0u)) ^ folded;
}

// Signature of the first `words` words, of the faulty contents when asked
uint32_t signature(const Harness& h, int r, uint32_t poly, bool faulty, uint32_t words = ~0u) {
  const RomShape& shape = h.rom_shape(r);
  const DataWord mask = DataWord::ones(static_cast<int>(shape.width));
  uint32_t misr = 0xFFFFFFFFu;
  for (uint32_t a = 0; a < shape.depth && a < words; ++a) {
    const DataWord word = (faulty ? h.rom_read(r, a) : h.rom_data(r, a)) & mask;
    misr = misr_step(misr, fold(word), poly);
  }
  return misr;
}

// SWEEP TRACE
// Pins seen after every i_clk edge. Cycle c is the cycle that the edge counted
// as c opens, so a rise seen first after edge S is a rise in cycle S.
struct Trace {
  uint64_t busy_rise = 0;
  uint64_t done_rise = 0;
  std::vector<uint64_t> mode_rise;
  std::vector<uint64_t> mode_fall;
  std::vector<std::vector<std::pair<uint64_t, uint32_t>>> reads;  // in test mode
  uint64_t sram_test_mode = 0;  // cycles with any o_test_mode high
  uint64_t sram_port_wrong = 0;  // cycles with an SRAM port not following its functional drive
  uint64_t fn_rdata_wrong = 0;  // cycles with o_fn_rom_rdata not equal to i_rom_rdata
  bool busy_prev = false;
  bool done_prev = false;
  std::vector<bool> mode_prev;

  void clear(Harness& h) {
    const int roms = h.num_rom();
    busy_rise = 0;
    done_rise = 0;
    mode_rise.assign(roms, 0);
    mode_fall.assign(roms, 0);
    reads.assign(roms, {});
    sram_test_mode = 0;
    sram_port_wrong = 0;
    fn_rdata_wrong = 0;
    busy_prev = h.busy();
    done_prev = h.done();
    mode_prev.assign(roms, false);
    for (int r = 0; r < roms; ++r) mode_prev[r] = rom_test_mode(h, r);
  }

  void sample(Harness& h) {
    const uint64_t cycle = h.cycle();
    const bool busy = h.busy();
    const bool done = h.done();
    if (busy && !busy_prev && busy_rise == 0) busy_rise = cycle;
    if (done && !done_prev && done_rise == 0 && busy_rise != 0) done_rise = cycle;
    busy_prev = busy;
    done_prev = done;
    for (int r = 0; r < h.num_rom(); ++r) {
      const bool mode = rom_test_mode(h, r);
      if (mode && !mode_prev[r] && mode_rise[r] == 0) mode_rise[r] = cycle;
      if (!mode && mode_prev[r] && mode_fall[r] == 0) mode_fall[r] = cycle;
      mode_prev[r] = mode;
      if (mode && rom_ce(h, r)) reads[r].push_back({cycle, rom_addr(h, r)});
      if (fn_rom_rdata(h, r) != rom_rdata_in(h, r)) ++fn_rdata_wrong;
    }
    if (pin(h.dut().o_test_mode, 0, h.num_inst()) != 0) ++sram_test_mode;

    // Ports as presented in the cycle that this edge closed
    bool wrong = false;
    for (int i = 0; i < h.num_inst(); ++i) {
      const MemPort& port = h.mem_port(i);
      const FnDrive& drive = h.fn(i);
      wrong |= port.ce != drive.ce || port.test_mode;
      wrong |= drive.ce && (port.we != drive.we || port.addr != drive.addr);
    }
    if (wrong) ++sram_port_wrong;
  }
};

// BENCH
// A harness with a watchdog, assertion counting and the sweep trace.
struct Bench {
  std::unique_ptr<Harness> h;
  Trace trace;
  uint64_t watchdog = 0;
  uint64_t assertions_at_reset = 0;
  uint64_t start_written = 0;  // cycle in which the START write completed

  Bench(uint64_t seed, uint64_t watchdog_cycles) : h(std::make_unique<Harness>(seed)) {
    watchdog = watchdog_cycles;
    trace.clear(*h);
    add_watchdog(*h, &watchdog);
    h->add_monitor([this](Harness& harness) { trace.sample(harness); });
    h->reset_all();
    assertions_at_reset = note_reset_assertions(*h);
  }

  ~Bench() { check_assertions(*h, assertions_at_reset); }

  Harness& operator*() { return *h; }
};

uint32_t all_roms(const Harness& h) { return (1u << h.num_rom()) - 1; }

struct RomRegs {
  uint32_t status = 0;
  std::array<uint32_t, kMaxRom> sig{};
  std::array<uint32_t, kMaxRom> exp{};
};

RomRegs read_rom_regs(Harness& h) {
  RomRegs regs;
  regs.status = read_ok(h, kRomStatus);
  for (uint32_t r = 0; r < kMaxRom; ++r) {
    regs.sig[r] = read_ok(h, kRomSig + r);
    regs.exp[r] = read_ok(h, kRomExp + r);
  }
  return regs;
}

// ROM RUN
struct RomRun {
  RunResult result;
  RomRegs regs;
  uint64_t start = 0;  // cycle S, o_busy rises
  uint64_t done = 0;   // cycle D, o_done rises
};

void start_rom(Bench& b, uint32_t rom_sel, uint32_t inst_sel = 0xFFFFFFFF) {
  Harness& h = *b;
  write_ok(h, kRomSel, rom_sel);
  RunSpec spec;
  spec.mode = kSrcRom;
  spec.inst_sel = inst_sel;
  b.trace.clear(h);
  check(!h.start(spec), "ROM run START refused");
  b.start_written = h.cycle();
}

RomRun finish_rom(Bench& b) {
  Harness& h = *b;
  RomRun run;
  run.result = h.wait_done(400000, h.cycle());
  check(!run.result.timeout, "ROM run did not end");
  h.clock(3);
  run.regs = read_rom_regs(h);
  run.start = b.trace.busy_rise;
  run.done = b.trace.done_rise;
  return run;
}

RomRun rom_run(Bench& b, uint32_t rom_sel, uint32_t inst_sel = 0xFFFFFFFF) {
  start_rom(b, rom_sel, inst_sel);
  return finish_rom(b);
}

// Pins of a sweep that ran to its end: test mode from S + 2 to D + 1, address a
// of every selected ROM read in S + FABRIC_LAT + 4 + a, nothing else read in test
// mode, unselected ROMs and every SRAM functional.
void check_sweep(Bench& b, const RomRun& run, uint32_t rom_sel, const char* label) {
  Harness& h = *b;
  const Trace& trace = b.trace;
  const uint64_t s = run.start;
  const uint64_t d = run.done;
  check(s != 0 && d > s, "%s: o_busy rise %llu, o_done rise %llu", label,
        static_cast<unsigned long long>(s), static_cast<unsigned long long>(d));
  const uint64_t first_read = s + h.fabric_lat() + 4;
  for (int r = 0; r < h.num_rom(); ++r) {
    const RomShape& shape = h.rom_shape(r);
    if (!((rom_sel >> r) & 1u)) {
      check(trace.mode_rise[r] == 0 && trace.reads[r].empty(),
            "%s: unselected ROM %d in test mode (rise %llu, %zu reads)", label, r,
            static_cast<unsigned long long>(trace.mode_rise[r]), trace.reads[r].size());
      continue;
    }
    check(trace.mode_rise[r] == s + 2, "%s: ROM %d o_rom_test_mode rose in S + %lld", label, r,
          static_cast<long long>(trace.mode_rise[r] - s));
    check(trace.mode_fall[r] == d + 1, "%s: ROM %d o_rom_test_mode fell in D + %lld", label, r,
          static_cast<long long>(trace.mode_fall[r] - d));
    check(trace.reads[r].size() == shape.depth, "%s: ROM %d read %zu words in test mode, depth %u",
          label, r, trace.reads[r].size(), shape.depth);
    int wrong = 0;
    for (size_t k = 0; k < trace.reads[r].size(); ++k) {
      const auto& read = trace.reads[r][k];
      if (read.first == first_read + k && read.second == k) continue;
      if (++wrong <= 3) {
        check(false, "%s: ROM %d read %zu in S + %lld at 0x%04x, expected S + %llu at 0x%04zx",
              label, r, k, static_cast<long long>(read.first - s), read.second,
              static_cast<unsigned long long>(first_read + k - s), k);
      }
    }
    check(wrong == 0, "%s: ROM %d has %d reads off their cycle or address", label, r, wrong);
  }
  check(trace.sram_test_mode == 0, "%s: %llu cycles with an SRAM instance in test mode", label,
        static_cast<unsigned long long>(trace.sram_test_mode));
  check(trace.sram_port_wrong == 0, "%s: %llu cycles with an SRAM port not functional", label,
        static_cast<unsigned long long>(trace.sram_port_wrong));
  check(trace.fn_rdata_wrong == 0, "%s: %llu cycles with o_fn_rom_rdata not i_rom_rdata", label,
        static_cast<unsigned long long>(trace.fn_rdata_wrong));
}

uint32_t deepest(const Harness& h, uint32_t rom_sel) {
  uint32_t depth = 0;
  for (int r = 0; r < h.num_rom(); ++r) {
    if ((rom_sel >> r) & 1u) depth = std::max(depth, h.rom_shape(r).depth);
  }
  return depth;
}

// RUN_CYCLES counts from the cycle START is accepted (o_busy rises, S) to the cycle
// done rises (D). The sweep reads address a in S + FABRIC_LAT + 4 + a and ends
// 12 cycles after its last read, so D - S = deepest depth + FABRIC_LAT + 15.
uint32_t expected_run_cycles(const Harness& h, uint32_t rom_sel) {
  return deepest(h, rom_sel) + static_cast<uint32_t>(h.fabric_lat()) + 15;
}

// Results of a run that ended normally. `faulty` selects the ROM model contents
// with their faults, `poly` the MISR constant and `old_sig` the values kept by
// unselected ROMs.
void check_results(Bench& b, const RomRun& run, uint32_t rom_sel, uint32_t poly,
                   const std::array<uint32_t, kMaxRom>& old_sig, const char* label) {
  Harness& h = *b;
  uint32_t differ = 0;
  for (int r = 0; r < h.num_rom(); ++r) {
    const bool selected = (rom_sel >> r) & 1u;
    const uint32_t want = selected ? signature(h, r, poly, true) : old_sig[r];
    check(run.regs.sig[r] == want, "%s: ROM_SIG[%d] 0x%08x expected 0x%08x", label, r,
          run.regs.sig[r], want);
    if (selected && want != run.regs.exp[r]) differ |= 1u << r;
  }
  for (uint32_t r = h.num_rom(); r < kMaxRom; ++r) {
    check(run.regs.sig[r] == 0 && run.regs.exp[r] == 0, "%s: ROM_SIG/ROM_EXP[%u] past the count",
          label, r);
  }
  const uint32_t rom_status = (rom_sel & all_roms(h)) | (differ << 8);
  check(run.regs.status == rom_status, "%s: ROM_STATUS 0x%03x expected 0x%03x", label,
        run.regs.status, rom_status);
  uint32_t status = kStReady | kStDone | (differ ? kStFail : 0u);
  check((run.result.status & kStRunBits) == status, "%s: STATUS 0x%08x expected 0x%08x", label,
        run.result.status, status);
  check(h.fail() == (differ != 0), "%s: o_fail %d", label, h.fail());
  check(run.result.inst_fail == 0, "%s: INST_FAIL 0x%x", label, run.result.inst_fail);
  const uint32_t cycles = expected_run_cycles(h, rom_sel);
  check(run.result.run_cycles == cycles, "%s: RUN_CYCLES %u expected %u", label,
        run.result.run_cycles, cycles);
  check(run.done - run.start == run.result.run_cycles, "%s: D - S = %lld, RUN_CYCLES %u", label,
        static_cast<long long>(run.done - run.start), run.result.run_cycles);
  check_sweep(b, run, rom_sel, label);
}

std::array<uint32_t, kMaxRom> current_sig(Harness& h) {
  std::array<uint32_t, kMaxRom> sig{};
  for (uint32_t r = 0; r < kMaxRom; ++r) sig[r] = read_ok(h, kRomSig + r);
  return sig;
}

void set_expected(Harness& h, uint32_t poly, bool faulty) {
  for (int r = 0; r < h.num_rom(); ++r) write_ok(h, kRomExp + r, signature(h, r, poly, faulty));
}

// One functional read on ROM r: the port follows the functional inputs in the same
// cycle and the data comes back read_lat cycles later on o_fn_rom_rdata.
void check_fn_read(Harness& h, int r, uint32_t addr, const char* label) {
  present_fn_read(h, r, addr);
  check(rom_ce(h, r) && rom_addr(h, r) == addr && !rom_test_mode(h, r),
        "%s: ROM %d functional read at 0x%04x seen as ce %d addr 0x%04x test mode %d", label, r,
        addr, rom_ce(h, r), rom_addr(h, r), rom_test_mode(h, r));
  h.clock(h.rom_shape(r).read_lat);
  const DataWord want = h.rom_read(r, addr);
  const DataWord seen = fn_rom_rdata(h, r);
  check(seen == want, "%s: ROM %d functional data at 0x%04x %s expected %s", label, r, addr,
        seen.hex(kPortDataW).c_str(), want.hex(kPortDataW).c_str());
}

void check_fn_reads(Harness& h, const char* label) {
  for (int r = 0; r < h.num_rom(); ++r) {
    const uint32_t depth = h.rom_shape(r).depth;
    for (const uint32_t addr : {0u, depth - 1, depth / 3, 0x5u}) check_fn_read(h, r, addr, label);
  }
}

// CASES: DEFAULT BUILD

void test_rom_registers() {
  Bench b(501, 200000);
  Harness& h = *b;
  const RomRegs regs = read_rom_regs(h);
  check(regs.status == 0, "ROM_STATUS reset 0x%x", regs.status);
  for (uint32_t r = 0; r < kMaxRom; ++r) {
    check(regs.sig[r] == 0 && regs.exp[r] == 0, "ROM_SIG/ROM_EXP[%u] reset 0x%x 0x%x", r,
          regs.sig[r], regs.exp[r]);
  }
  check(read_ok(h, kMisrPoly) == kPolyReset, "MISR_POLY reset");
  check(read_ok(h, kRomSel) == all_roms(h), "ROM_SEL reset 0x%x", read_ok(h, kRomSel));

  // Widths, entries past the ROM count
  write_ok(h, kMisrPoly, 0xFFFFFFFF);
  check(read_ok(h, kMisrPoly) == 0xFFFFFFFF, "MISR_POLY all ones");
  write_ok(h, kMisrPoly, kPolyReset);
  write_ok(h, kRomSel, 0xFFFFFFFF);
  check(read_ok(h, kRomSel) == all_roms(h), "ROM_SEL 0x%x after writing all ones",
        read_ok(h, kRomSel));
  for (uint32_t r = 0; r < kMaxRom; ++r) {
    write_ok(h, kRomExp + r, 0xA5A50000 | r);
    const uint32_t want = r < static_cast<uint32_t>(h.num_rom()) ? (0xA5A50000 | r) : 0u;
    check(read_ok(h, kRomExp + r) == want, "ROM_EXP[%u] reads 0x%08x", r,
          read_ok(h, kRomExp + r));
  }

  // Read-only and unmapped words of the ROM block
  expect_write_refused(h, kRomStatus, 0xF0F, "(ROM_STATUS)");
  for (uint32_t r = 0; r < kMaxRom; ++r) expect_write_refused(h, kRomSig + r, 0x1234, "(ROM_SIG)");
  for (uint32_t addr = 0x0E3; addr <= 0x0E7; ++addr) {
    expect_read_refused(h, addr);
    expect_write_refused(h, addr, 0, "(unmapped)");
  }
  for (uint32_t addr = 0x0F0; addr <= 0x0FF; ++addr) {
    expect_read_refused(h, addr);
    expect_write_refused(h, addr, 0, "(unmapped)");
  }
  check(read_ok(h, kRomStatus) == 0, "ROM_STATUS changed by a refused write");
  check(read_ok(h, kRomSig) == 0, "ROM_SIG[0] changed by a refused write");
}

void test_rom_clean() {
  Bench b(502, 400000);
  Harness& h = *b;
  const uint32_t sel = all_roms(h);

  // Clean ROM against its own signature, with INST_SEL empty because a ROM run
  // does not use it, and a functional SRAM read held on instance 0 throughout
  write_ok(h, kIrqEn, kIrqDone | kIrqError);
  set_expected(h, kPolyReset, false);
  h.fn(0).ce = true;
  h.fn(0).addr = 5;
  const RomRun clean = rom_run(b, sel, 0);
  check_results(b, clean, sel, kPolyReset, {}, "clean");
  h.fn(0).ce = false;
  const uint32_t irq = read_ok(h, kIrqStatus);
  check((irq & (kIrqDone | kIrqError)) == kIrqDone && h.irq(), "IRQ_STATUS 0x%x, o_irq %d", irq,
        h.irq());
  for (int i = 0; i < h.num_inst(); ++i) {
    check(read_ok(h, kFailCount + i) == 0, "FAIL_COUNT[%d] after a ROM run", i);
  }
  note("ROM 0 (%u x %u) signature 0x%08x, RUN_CYCLES %u", h.rom_shape(0).depth,
       h.rom_shape(0).width, clean.regs.sig[0], clean.result.run_cycles);
  write_ok(h, kIrqStatus, 0xF);

  // Another MISR constant, with the expected value of the first one
  const uint32_t poly = 0xEDB88320;
  write_ok(h, kMisrPoly, poly);
  check(signature(h, 0, poly, false) != clean.regs.sig[0], "both constants give one signature");
  const RomRun other = rom_run(b, sel);
  check_results(b, other, sel, poly, {}, "MISR_POLY 0xEDB88320");
  check((other.regs.status >> 8) == sel, "expected value of the other constant not flagged");

  // Data bits at or above the ROM width are ignored
  write_ok(h, kMisrPoly, kPolyReset);
  for (int r = 0; r < h.num_rom(); ++r) h.rom_faults[r].push_back({RomFault::kHighBits});
  const RomRun high = rom_run(b, sel);
  check_results(b, high, sel, kPolyReset, {}, "bits above the width");
  check(high.regs.sig[0] == clean.regs.sig[0], "bits above the width change the signature");
}

void test_rom_faults() {
  Bench b(503, 400000);
  Harness& h = *b;
  const RomShape& shape = h.rom_shape(0);
  set_expected(h, kPolyReset, false);
  const uint32_t clean = signature(h, 0, kPolyReset, false);

  struct Case {
    const char* name;
    RomFault fault;
  };
  const Case cases[] = {
      {"flip in the last word", {RomFault::kFlip, shape.depth - 1, shape.width - 1, 0}},
      {"flip in the first word", {RomFault::kFlip, 0, 0, 0}},
      {"data bit 7 stuck at 1", {RomFault::kStuck1, 0, 7, 0}},
      {"data bit 20 stuck at 0", {RomFault::kStuck0, 0, 20, 0}},
      // Address bit 3 not decoded at one address
      {"0x2A5 reads 0x2AD", {RomFault::kAlias, 0x2A5, 0, 0x2AD}},
      {"last word reads word 0", {RomFault::kAlias, shape.depth - 1, 0, 0}},
  };
  for (const Case& item : cases) {
    h.rom_faults[0] = {item.fault};
    const uint32_t faulty = signature(h, 0, kPolyReset, true);
    check(faulty != clean, "%s: fault leaves the signature unchanged", item.name);
    const RomRun run = rom_run(b, 1);
    check_results(b, run, 1, kPolyReset, {}, item.name);
    check(run.regs.status == 0x101 && (run.result.status & kStFail) != 0,
          "%s: ROM_STATUS 0x%03x STATUS 0x%08x", item.name, run.regs.status, run.result.status);
  }

  // Faulty contents against their own signature pass
  h.rom_faults[0] = {cases[2].fault};
  set_expected(h, kPolyReset, true);
  const RomRun own = rom_run(b, 1);
  check_results(b, own, 1, kPolyReset, {}, "stuck bit, own signature");
}

void test_rom_sel_zero() {
  Bench b(504, 200000);
  Harness& h = *b;
  set_expected(h, kPolyReset, false);
  const RomRun clean = rom_run(b, all_roms(h));
  check_results(b, clean, all_roms(h), kPolyReset, {}, "clean run ahead");
  write_ok(h, kIrqEn, kIrqDone | kIrqError);

  // ROM_SEL = 0, then a value whose bits all lie past the ROM count
  std::vector<uint32_t> selections = {0};
  if (h.num_rom() < static_cast<int>(kMaxRom)) selections.push_back(0xF & ~all_roms(h));
  for (const uint32_t sel : selections) {
    write_ok(h, kIrqStatus, 0xF);
    const RomRun run = rom_run(b, sel);
    char label[64];
    std::snprintf(label, sizeof(label), "ROM_SEL 0x%x", sel);
    const uint32_t status = kStReady | kStDone | kStError | (6u << 8);
    check(!run.result.start_refused, "%s: START refused", label);
    check((run.result.status & kStRunBits) == status, "%s: STATUS 0x%08x expected 0x%08x", label,
          run.result.status, status);
    check(run.regs.status == 0, "%s: ROM_STATUS 0x%x", label, run.regs.status);
    check(run.regs.sig[0] == clean.regs.sig[0], "%s: ROM_SIG[0] 0x%08x changed", label,
          run.regs.sig[0]);
    check(!h.fail(), "%s: o_fail", label);
    for (int r = 0; r < h.num_rom(); ++r) {
      check(b.trace.mode_rise[r] == 0 && b.trace.reads[r].empty(),
            "%s: ROM %d entered test mode or was read", label, r);
    }
    const uint32_t irq = read_ok(h, kIrqStatus);
    check((irq & (kIrqDone | kIrqError)) == (kIrqDone | kIrqError), "%s: IRQ_STATUS 0x%x", label,
          irq);
    note("%s: error 6, RUN_CYCLES %u", label, run.result.run_cycles);
  }
}

// ABORT accepted in cycle `at` of the sweep, counted from S
struct AbortRun {
  RomRun run;
  uint64_t abort_end = 0;  // cycle in which the ABORT write completed
  bool abort_ok = false;
};

AbortRun abort_at(Bench& b, uint32_t rom_sel, uint64_t at) {
  Harness& h = *b;
  AbortRun out;
  start_rom(b, rom_sel);
  check(h.run_until([&] { return b.trace.busy_rise != 0; }, 1000), "ROM run did not start");
  const uint64_t target = b.trace.busy_rise + at;
  if (h.cycle() < target) h.clock(target - h.cycle());
  ApbBfm::Transfer abort;
  abort.write = true;
  abort.addr = kCtrl;
  abort.wdata = kAbort;
  const size_t index = h.apb().post(abort);
  h.apb().wait_idle();
  const ApbBfm::Transfer& result = h.apb().results()[index];
  out.abort_end = result.end_cycle;
  out.abort_ok = result.done && !result.slverr;
  out.run = finish_rom(b);
  return out;
}

// Results of an aborted sweep: a ROM counts as swept when its last word was read
void check_aborted(Bench& b, const AbortRun& aborted, uint32_t rom_sel, uint32_t poly,
                   const std::array<uint32_t, kMaxRom>& old_sig, uint32_t want_swept,
                   const char* label) {
  Harness& h = *b;
  const RomRun& run = aborted.run;
  const uint64_t s = run.start;
  const uint64_t d = run.done;
  check(aborted.abort_ok, "%s: ABORT write refused", label);
  uint32_t swept = 0;
  uint32_t differ = 0;
  for (int r = 0; r < h.num_rom(); ++r) {
    const RomShape& shape = h.rom_shape(r);
    const auto& reads = b.trace.reads[r];
    if (!((rom_sel >> r) & 1u)) continue;
    const bool last_read =
        !reads.empty() && reads.back().second == shape.depth - 1 && reads.size() == shape.depth;
    if (last_read) swept |= 1u << r;
    // Reads that the sweep presented are in order from address 0
    for (size_t k = 0; k < reads.size(); ++k) {
      if (reads[k].second != k || reads[k].first != s + h.fabric_lat() + 4 + k) {
        check(false, "%s: ROM %d read %zu at 0x%04x in S + %lld", label, r, k, reads[k].second,
              static_cast<long long>(reads[k].first - s));
        break;
      }
    }
    // Issue stops at once. The ABORT is taken as many cycles after its write as
    // START was, and a slot issued by then reaches the port FABRIC_LAT + 3 cycles
    // later, one cycle of slack added.
    if (!reads.empty()) {
      const uint64_t taken = aborted.abort_end + (s - b.start_written);
      check(reads.back().first <= taken + h.fabric_lat() + 4,
            "%s: ROM %d read in cycle ABORT + %lld", label, r,
            static_cast<long long>(reads.back().first - taken));
    }
    check(b.trace.mode_rise[r] == s + 2 && b.trace.mode_fall[r] == d + 1,
          "%s: ROM %d test mode from S + %lld to D + %lld", label, r,
          static_cast<long long>(b.trace.mode_rise[r] - s),
          static_cast<long long>(b.trace.mode_fall[r] - d));
    const uint32_t want = last_read ? signature(h, r, poly, true) : old_sig[r];
    check(run.regs.sig[r] == want, "%s: ROM_SIG[%d] 0x%08x expected 0x%08x (%s)", label, r,
          run.regs.sig[r], want, last_read ? "swept" : "not swept");
    if (last_read && want != run.regs.exp[r]) differ |= 1u << r;
  }
  check(swept == want_swept, "%s: ROMs 0x%x read their last word, case planned 0x%x", label, swept,
        want_swept);
  const uint32_t rom_status = swept | (differ << 8);
  check(run.regs.status == rom_status, "%s: ROM_STATUS 0x%03x expected 0x%03x", label,
        run.regs.status, rom_status);
  const uint32_t status = kStReady | kStDone | kStAborted | (differ ? kStFail : 0u);
  check((run.result.status & kStRunBits) == status, "%s: STATUS 0x%08x expected 0x%08x", label,
        run.result.status, status);
  check(run.done - run.start == run.result.run_cycles, "%s: D - S = %lld, RUN_CYCLES %u", label,
        static_cast<long long>(run.done - run.start), run.result.run_cycles);
  note("%s: ABORT done in S + %lld, last read of ROM 0 in S + %lld, D = S + %lld", label,
       static_cast<long long>(aborted.abort_end - s),
       b.trace.reads[0].empty() ? -1ll : static_cast<long long>(b.trace.reads[0].back().first - s),
       static_cast<long long>(d - s));
}

void test_rom_abort() {
  Bench b(505, 400000);
  Harness& h = *b;
  const uint32_t sel = all_roms(h);
  const uint32_t depth = h.rom_shape(0).depth;
  const uint64_t last_read = h.fabric_lat() + 4 + depth - 1;  // from S

  // A clean run leaves signatures that the aborted runs must keep
  set_expected(h, kPolyReset, false);
  const RomRun first = rom_run(b, sel);
  check_results(b, first, sel, kPolyReset, {}, "first run");
  const std::array<uint32_t, kMaxRom> old_sig = current_sig(h);

  // Mid-sweep: nothing swept, signatures kept, another constant in the MISR
  write_ok(h, kMisrPoly, 0x1EDC6F41);
  const AbortRun mid = abort_at(b, sel, depth / 2);
  check_aborted(b, mid, sel, 0x1EDC6F41, old_sig, 0, "mid-sweep");
  check_fn_reads(h, "after the mid-sweep ABORT");

  // After the last read and before done: swept
  const AbortRun late = abort_at(b, sel, last_read + 2);
  check_aborted(b, late, sel, 0x1EDC6F41, old_sig, sel, "after the last read");

  // The next START runs like a clean one
  write_ok(h, kMisrPoly, kPolyReset);
  const RomRun again = rom_run(b, sel);
  check_results(b, again, sel, kPolyReset, {}, "run after ABORT");
  check(again.result.run_cycles == first.result.run_cycles, "RUN_CYCLES %u, first run %u",
        again.result.run_cycles, first.result.run_cycles);
}

void test_rom_reset() {
  Bench b(506, 600000);
  Harness& h = *b;
  const uint32_t sel = all_roms(h);
  set_expected(h, kPolyReset, false);
  const RomRun first = rom_run(b, sel);
  check_results(b, first, sel, kPolyReset, {}, "first run");

  for (const bool por : {false, true}) {
    const char* label = por ? "i_por_n" : "i_rst_n";
    write_ok(h, kMisrPoly, 0x741B8CD7);
    write_ok(h, kRomExp, 0x13579BDF);
    start_rom(b, sel);
    check(h.run_until([&] { return b.trace.busy_rise != 0; }, 1000), "%s: run did not start",
          label);
    h.clock(h.rom_shape(0).depth / 2);
    check(rom_test_mode(h, 0), "%s: ROM 0 not in test mode before the reset", label);

    // Test mode drops at the first edge in reset, the port is functional meanwhile
    if (por) h.set_por_n(false);
    else h.set_rst_n(false);
    h.clock(1);
    for (int r = 0; r < h.num_rom(); ++r) {
      check(!rom_test_mode(h, r), "%s: ROM %d test mode after the first edge in reset", label, r);
    }
    check(!h.busy() && !h.done(), "%s: o_busy %d o_done %d in reset", label, h.busy(), h.done());
    h.clock(2);
    for (int r = 0; r < h.num_rom(); ++r) check_fn_read(h, r, 0x11, label);
    if (por) h.set_por_n(true);
    else h.set_rst_n(true);

    // Reads posted in the first cycle after the reset see reset values
    ApbBfm& apb = h.apb();
    apb.clear_results();
    const uint32_t addrs[] = {kRomSig, kMisrPoly, kRomSel, kRomExp, kRomStatus, kStatus};
    const uint32_t want[] = {0, kPolyReset, all_roms(h), 0, 0, kStReady};
    for (const uint32_t addr : addrs) {
      ApbBfm::Transfer read;
      read.addr = addr;
      apb.post(read);
    }
    apb.wait_idle();
    for (size_t k = 0; k < std::size(addrs); ++k) {
      const ApbBfm::Transfer& read = apb.results()[k];
      const uint32_t mask = addrs[k] == kStatus ? kStRunBits : ~0u;
      check(read.done && !read.slverr && (read.rdata & mask) == want[k],
            "%s: read of 0x%03x after the reset: done %d slverr %d rdata 0x%08x expected 0x%08x",
            label, addrs[k], read.done, read.slverr, read.rdata, want[k]);
    }
    check(!h.fail(), "%s: o_fail after the reset", label);
    check_fn_reads(h, label);

    // The power-on load must end before a START is accepted
    if (por) {
      const bool loaded = h.run_until([&] { return !(h.reg_read(kStatus) & kStFuseBusy); }, 200000);
      check(loaded, "power-on load did not end");
    }
    set_expected(h, kPolyReset, false);
    const RomRun after = rom_run(b, sel);
    char text[64];
    std::snprintf(text, sizeof(text), "run after %s", label);
    check_results(b, after, sel, kPolyReset, {}, text);
    check(after.result.run_cycles == first.result.run_cycles, "%s: RUN_CYCLES %u, first run %u",
          label, after.result.run_cycles, first.result.run_cycles);
  }
}

void test_rom_functional() {
  Bench b(507, 400000);
  Harness& h = *b;
  const uint32_t sel = all_roms(h);

  // Reads before any run, with a flipped bit that the functional path shows too
  h.rom_faults[0] = {{RomFault::kFlip, 0x5, 3, 0}};
  check_fn_reads(h, "before the run");

  // During the run the functional inputs are ignored, the trace checks the sweep
  set_expected(h, kPolyReset, true);
  start_rom(b, sel);
  uint64_t cycles = 0;
  while (!(h.done() && !h.busy() && b.trace.busy_rise != 0) && cycles < 5000) {
    for (int r = 0; r < h.num_rom(); ++r) {
      present_fn_read(h, r, static_cast<uint32_t>(h.random64() % h.rom_shape(r).depth));
    }
    h.clock(1);
    ++cycles;
  }
  const RomRun run = finish_rom(b);
  check_results(b, run, sel, kPolyReset, {}, "functional reads during the run");

  // Reads after the run, and one in the cycle after test mode falls
  check_fn_reads(h, "after the run");
  start_rom(b, sel);
  check(h.run_until([&] { return b.trace.mode_fall[0] != 0; }, 5000), "test mode did not fall");
  check_fn_read(h, 0, 0x3FF & (h.rom_shape(0).depth - 1), "first cycle after test mode");
  finish_rom(b);
}

void test_rom_busy_writes() {
  Bench b(508, 400000);
  Harness& h = *b;
  const uint32_t sel = all_roms(h);
  set_expected(h, kPolyReset, false);
  const RomRun first = rom_run(b, sel);
  check_results(b, first, sel, kPolyReset, {}, "first run");

  // Run-changing writes while busy are refused, ROM_STATUS reads 0, ROM_SIG the old value
  write_ok(h, kMisrPoly, 0x82608EDB);
  set_expected(h, 0x82608EDB, false);
  const RomRegs before = read_rom_regs(h);
  start_rom(b, sel);
  check(h.run_until([&] { return b.trace.busy_rise != 0; }, 1000), "run did not start");
  h.clock(20);
  expect_write_refused(h, kMisrPoly, kPolyReset, "(MISR_POLY while busy)");
  expect_write_refused(h, kRomSel, 0, "(ROM_SEL while busy)");
  for (uint32_t r = 0; r < kMaxRom; ++r) expect_write_refused(h, kRomExp + r, 0xDEAD0000 | r, "(ROM_EXP)");
  expect_write_refused(h, kMode, kMarchCm, "(MODE while busy)");
  expect_write_refused(h, kInstSel, 0x1, "(INST_SEL while busy)");
  expect_write_refused(h, kUcodeLo, 0x1, "(UCODE_LO while busy)");
  expect_write_refused(h, kCtrl, kStart, "(START while busy)");
  write_ok(h, kIrqEn, 0x1);
  check(h.busy(), "run ended during the writes");
  const uint32_t status_busy = read_ok(h, kRomStatus);
  check(status_busy == 0 || !h.busy(), "ROM_STATUS 0x%x while busy", status_busy);
  const uint32_t sig_busy = read_ok(h, kRomSig);
  check(sig_busy == before.sig[0] || !h.busy(), "ROM_SIG[0] 0x%08x while busy, was 0x%08x",
        sig_busy, before.sig[0]);
  check(read_ok(h, kIrqEn) == 0x1, "IRQ_EN write while busy not performed");
  const RomRun run = finish_rom(b);
  check_results(b, run, sel, 0x82608EDB, {}, "run with refused writes");
  check(read_ok(h, kMisrPoly) == 0x82608EDB && read_ok(h, kRomSel) == sel &&
            read_ok(h, kMode) == kSrcRom,
        "MISR_POLY, ROM_SEL or MODE changed by a refused write");
  for (uint32_t r = 0; r < kMaxRom; ++r) {
    check(run.regs.exp[r] == before.exp[r], "ROM_EXP[%u] 0x%08x changed, was 0x%08x", r,
          run.regs.exp[r], before.exp[r]);
  }

  // An SRAM run leaves the ROM registers alone, and ROM_STATUS reads 0 while it runs
  const RomRegs rom_before = read_rom_regs(h);
  RunSpec spec;
  spec.mode = kMarchCm;
  spec.inst_sel = 0x8;  // 512 words
  b.trace.clear(h);
  check(!h.start(spec), "March C- START refused");
  check(h.run_until([&] { return h.busy(); }, 1000), "March C- did not start");
  const uint32_t status_sram = read_ok(h, kRomStatus);
  check(status_sram == 0 || !h.busy(), "ROM_STATUS 0x%x during an SRAM run", status_sram);
  const RunResult sram = h.wait_done(100000, h.cycle());
  check(!sram.timeout && (sram.status & kStError) == 0, "March C- status 0x%08x", sram.status);
  for (int r = 0; r < h.num_rom(); ++r) {
    check(b.trace.mode_rise[r] == 0 && b.trace.reads[r].empty(), "ROM %d swept by an SRAM run", r);
  }
  const RomRegs rom_after = read_rom_regs(h);
  check(rom_after.status == rom_before.status, "ROM_STATUS 0x%x after an SRAM run, was 0x%x",
        rom_after.status, rom_before.status);
  check(rom_after.sig == rom_before.sig && rom_after.exp == rom_before.exp,
        "ROM_SIG or ROM_EXP changed by an SRAM run");
}

void test_rom_tap() {
  Bench b(509, 400000);
  Harness& h = *b;
  h.master = Master::kTap;
  const uint32_t sel = all_roms(h);
  set_expected(h, kPolyReset, false);
  write_ok(h, kRomExp, signature(h, 0, kPolyReset, false) ^ 0x80000000u);
  const RomRun run = rom_run(b, sel);
  check_results(b, run, sel, kPolyReset, {}, "through the TAP");
  check(run.regs.status == (sel | 0x100), "ROM_STATUS 0x%03x through the TAP", run.regs.status);
}

// CASES: MAX BUILD

void test_rom_max_four() {
  Bench b(521, 2000000);
  Harness& h = *b;
  const uint32_t sel = all_roms(h);
  set_expected(h, kPolyReset, false);
  const RomRun run = rom_run(b, sel);
  check_results(b, run, sel, kPolyReset, {}, "four ROMs");
  for (int r = 0; r < h.num_rom(); ++r) {
    note("ROM %d (%u x %u, latency %u) signature 0x%08x, last read in S + %lld", r,
         h.rom_shape(r).depth, h.rom_shape(r).width, h.rom_shape(r).read_lat, run.regs.sig[r],
         b.trace.reads[r].empty() ? -1ll
                                  : static_cast<long long>(b.trace.reads[r].back().first -
                                                           run.start));
  }
  note("RUN_CYCLES %u", run.result.run_cycles);
}

void test_rom_max_faults() {
  Bench b(522, 2000000);
  Harness& h = *b;
  const uint32_t sel = all_roms(h);
  set_expected(h, kPolyReset, false);
  // Noise above the width of ROM 0 must not count, each other ROM has one fault
  // in a different fold word: bit 40 of ROM 1, an alias in ROM 2, bit 140 of ROM 3
  h.rom_faults[0] = {{RomFault::kHighBits}};
  h.rom_faults[1] = {{RomFault::kStuck1, 0, 40, 0}, {RomFault::kHighBits}};
  h.rom_faults[2] = {{RomFault::kAlias, h.rom_shape(2).depth - 1, 0, 127}};
  h.rom_faults[3] = {{RomFault::kFlip, h.rom_shape(3).depth - 1, 140, 0}};
  for (int r = 1; r < h.num_rom(); ++r) {
    check(signature(h, r, kPolyReset, true) != signature(h, r, kPolyReset, false),
          "ROM %d fault leaves the signature unchanged", r);
  }
  const RomRun run = rom_run(b, sel);
  check_results(b, run, sel, kPolyReset, {}, "faults in three ROMs");
  check(run.regs.status == (sel | (0xEu << 8)), "ROM_STATUS 0x%03x expected 0x%03x",
        run.regs.status, sel | (0xEu << 8));
}

void test_rom_max_subset() {
  Bench b(523, 1000000);
  Harness& h = *b;
  set_expected(h, kPolyReset, false);
  const RomRun first = rom_run(b, 0x6);
  check_results(b, first, 0x6, kPolyReset, {}, "ROM_SEL 0x6");

  // ROMs 1 and 3 stay functional while 0 and 2 are swept
  std::array<uint32_t, kMaxRom> old_sig = current_sig(h);
  start_rom(b, 0x5);
  uint64_t cycles = 0;
  int fn_wrong = 0;
  while (!(h.done() && !h.busy() && b.trace.busy_rise != 0) && cycles < 10000) {
    for (const int r : {1, 3}) {
      const uint32_t addr = static_cast<uint32_t>(h.random64() % h.rom_shape(r).depth);
      present_fn_read(h, r, addr);
      if (!rom_ce(h, r) || rom_addr(h, r) != addr || rom_test_mode(h, r)) ++fn_wrong;
    }
    h.clock(1);
    ++cycles;
  }
  const RomRun run = finish_rom(b);
  check(fn_wrong == 0, "%d functional reads of ROM 1 or 3 not passed through during the run",
        fn_wrong);
  check_results(b, run, 0x5, kPolyReset, old_sig, "ROM_SEL 0x5");
  check(run.regs.sig[1] == first.regs.sig[1], "ROM_SIG[1] 0x%08x not kept", run.regs.sig[1]);
}

void test_rom_max_abort() {
  Bench b(524, 1000000);
  Harness& h = *b;
  set_expected(h, kPolyReset, false);
  const RomRun first = rom_run(b, 0x7);
  check_results(b, first, 0x7, kPolyReset, {}, "ROM_SEL 0x7");
  const std::array<uint32_t, kMaxRom> old_sig = current_sig(h);

  // ABORT once ROMs 1 and 2 have read their last word, with a wrong ROM_EXP[2]
  const uint32_t poly = 0x8F6E37A0;
  write_ok(h, kMisrPoly, poly);
  set_expected(h, poly, false);
  write_ok(h, kRomExp + 2, signature(h, 2, poly, false) ^ 1u);
  const AbortRun aborted = abort_at(b, all_roms(h), 2000);
  check_aborted(b, aborted, all_roms(h), poly, old_sig, 0x6, "ABORT at S + 2000");
  check_fn_reads(h, "after the ABORT");
}

}  // namespace

// SUITE

int main(int argc, char** argv) {
  const std::vector<Case> default_cases = {
      {"rom_registers", test_rom_registers}, {"rom_clean", test_rom_clean},
      {"rom_faults", test_rom_faults},       {"rom_sel_zero", test_rom_sel_zero},
      {"rom_abort", test_rom_abort},         {"rom_reset", test_rom_reset},
      {"rom_functional", test_rom_functional}, {"rom_busy_writes", test_rom_busy_writes},
      {"rom_tap", test_rom_tap},
  };
  const std::vector<Case> max_cases = {
      {"rom_max_four", test_rom_max_four},
      {"rom_max_faults", test_rom_max_faults},
      {"rom_max_subset", test_rom_max_subset},
      {"rom_max_abort", test_rom_max_abort},
  };

  // The build decides the case list, arguments pick cases from it
  const bool max = [] {
    Harness probe(1);
    return probe.num_rom() == 4;
  }();
  std::printf("build with %s\n", max ? "four ROMs" : "one ROM");
  return run_selected(Arguments(argc, argv).names(), max ? max_cases : default_cases);
}

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "cmb_harness.h"
#include "cmb_test_common.h"

using namespace cmb;
using namespace cmb::test;

namespace {

// REGISTERS AND FIELDS
constexpr uint32_t kRegFuseAddr = 0x0C5;
constexpr uint32_t kRegFuseRdata = 0x0C6;
constexpr uint32_t kRegFuseRcheck = 0x0C7;
constexpr uint32_t kRegRomSel = 0x0E2;
constexpr uint32_t kFuseLoadPending = 1u << 1;
constexpr uint32_t kFuseBlank = 1u << 2;
constexpr uint32_t kFuseProgram = 1u << 1;
constexpr uint32_t kFuseRead = 1u << 3;
constexpr uint32_t kNotRunVerdicts = 0xFFFFFFFFu;
constexpr uint32_t kRetryReset = 0x0303;
constexpr uint32_t kPolyReset = 0x04C11DB7;
constexpr uint32_t kLoadFields = 0xFFCu;  // FUSE_STATUS bits 2 to 11
constexpr uint32_t kBlankLoad = kFuseBlank | (1u << 8);  // one attempt, blank array
constexpr uint32_t kChainValidFlags = 0xCu;  // captured and valid
constexpr uint64_t kLoadCycles = 4 * 2820;  // four attempts at the reset values

// REGACC RESPONSE FIELDS
constexpr uint64_t kReservedMask = uint64_t(0x7F) << 37;

uint32_t build_value(Harness& h) {
  return static_cast<uint32_t>(h.num_inst()) | (static_cast<uint32_t>(h.num_rom()) << 8) |
         (h.has_repair() ? 1u << 16 : 0u) | (h.has_diag() ? 1u << 17 : 0u) |
         (h.has_rom() ? 1u << 18 : 0u) | (h.has_apb() ? 1u << 19 : 0u) |
         (h.has_transparent() ? 1u << 20 : 0u);
}

bool run_ended(Harness& h, uint64_t cycles) {
  return h.run_until([&h] { return h.done() && !h.busy(); }, cycles);
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string response_fields(uint64_t raw) {
  const RegResult r = TapBfm::decode(raw);
  char text[128];
  std::snprintf(text, sizeof(text), "pending %d met_reset %d core_reset %d error %d done %d rdata 0x%x",
                r.pending, r.met_reset, r.core_reset, r.error, r.done, r.rdata);
  return text;
}

ApbBfm::Transfer transfer_of(bool write, uint32_t addr, uint32_t data = 0, uint32_t pstrb = 0xF) {
  ApbBfm::Transfer item;
  item.write = write;
  item.addr = addr;
  item.wdata = data;
  item.pstrb = pstrb;
  return item;
}

// CYCLE TRACE
// The pins are read between edges, after the harness has driven the inputs of
// the coming cycle, so each sample holds what the next edge will see. Every
// sample is checked against the APB rules of the ports table: nothing but a
// successful read drives o_prdata in an o_pready cycle, and every output of the
// slave is 0 while the core is in reset, which lasts two cycles past the pin.
struct Sample {
  uint64_t edge = 0;
  bool rst_n = true;
  bool por_n = true;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  bool pready = false;
  bool pslverr = false;
  uint32_t prdata = 0;
  bool irq = false;
  bool busy = false;
};

class Tracer {
 public:
  explicit Tracer(Harness& h) : h_(h) {}

  // Pin changes for an edge, applied just before that edge is sampled
  std::function<void(uint64_t)> before_sample;

  void step() {
    const uint64_t edge = h_.cycle() + 1;
    if (before_sample) before_sample(edge);
    Sample s;
    Vcmb_tb_top& dut = h_.dut();
    const ApbBfm::Pins pins = h_.apb().pins();
    s.edge = edge;
    s.rst_n = h_.rst_n();
    s.por_n = h_.por_n();
    s.psel = pins.psel;
    s.penable = pins.penable;
    s.pwrite = pins.pwrite;
    s.pready = dut.o_pready;
    s.pslverr = dut.o_pslverr;
    s.prdata = dut.o_prdata;
    s.irq = dut.o_irq;
    s.busy = dut.o_busy;
    check_sample(s);
    samples_[edge] = s;
    h_.clock(1);
  }

  void steps(uint64_t count) {
    for (uint64_t k = 0; k < count; ++k) step();
  }

  bool until(const std::function<bool()>& predicate, uint64_t max_cycles) {
    for (uint64_t k = 0; k < max_cycles; ++k) {
      if (predicate()) return true;
      step();
    }
    return predicate();
  }

  // Posted now, stepped to its end
  ApbBfm::Transfer run(const ApbBfm::Transfer& item) {
    const size_t index = h_.apb().post(item);
    until([&] { return h_.apb().results()[index].done; }, 4000);
    const ApbBfm::Transfer result = h_.apb().results()[index];
    check(result.done && !result.timeout, "APB transfer to 0x%03x did not end", item.addr);
    return result;
  }

  const Sample* at(uint64_t edge) const {
    const auto found = samples_.find(edge);
    return found == samples_.end() ? nullptr : &found->second;
  }

  uint64_t reset_violations() const { return reset_violations_; }
  uint64_t prdata_violations() const { return prdata_violations_; }
  uint64_t checked() const { return samples_.size(); }

 private:
  Harness& h_;
  std::map<uint64_t, Sample> samples_;
  uint64_t last_edge_ = 0;
  uint32_t low_history_ = 0;  // bit k: a reset pin was low k samples ago
  uint64_t reset_violations_ = 0;
  uint64_t prdata_violations_ = 0;

  void check_sample(const Sample& s) {
    const bool low = !s.rst_n || !s.por_n;
    if (s.edge != last_edge_ + 1) low_history_ = low ? 0x7u : 0u;
    low_history_ = ((low_history_ << 1) | (low ? 1u : 0u)) & 0x7u;
    last_edge_ = s.edge;

    // Core reset
    if (low_history_ != 0 && (s.pready || s.pslverr || s.prdata != 0)) {
      ++reset_violations_;
      check(reset_violations_ > 3, "edge %llu in core reset: o_pready %d o_pslverr %d o_prdata 0x%x",
            static_cast<unsigned long long>(s.edge), s.pready, s.pslverr, s.prdata);
    }

    // Read data only with a successful read
    const bool good_read = s.psel && s.penable && !s.pwrite && !s.pslverr;
    if (s.pready && !good_read && s.prdata != 0) {
      ++prdata_violations_;
      check(prdata_violations_ > 3,
            "edge %llu: o_prdata 0x%x with o_pready, psel %d penable %d pwrite %d pslverr %d",
            static_cast<unsigned long long>(s.edge), s.prdata, s.psel, s.penable, s.pwrite, s.pslverr);
    }
  }
};

void report_trace(const Tracer& trace, const char* label) {
  check(trace.reset_violations() == 0, "%s: %llu cycles with APB outputs not 0 in core reset", label,
        static_cast<unsigned long long>(trace.reset_violations()));
  check(trace.prdata_violations() == 0, "%s: %llu o_pready cycles with o_prdata not 0 outside a good read", label,
        static_cast<unsigned long long>(trace.prdata_violations()));
}

// Wait states of a read of ID with no other traffic
bool strobe_refused(const ApbBfm::Transfer& t) { return t.write && t.pstrb != 0xF; }

uint32_t plain_waits(Harness& h) {
  h.apb().wait_idle();
  h.clock(4);
  Tracer trace(h);
  return trace.run(transfer_of(false, kId)).waits;
}

void wait_load(Harness& h) {
  const bool ended = h.run_until(
      [&] {
        return !(h.reg(Master::kApb, false, kFuseStatus).rdata & kFsBusy);
      },
      kLoadCycles + 20000);
  check(ended, "power-on load did not end");
}

// Pins of a reset, for the cases that pulse both
using ResetSetter = void (Harness::*)(bool);
struct ResetPin {
  const char* name;
  ResetSetter set;
  bool power;
};
const ResetPin kRstPin{"i_rst_n", &Harness::set_rst_n, false};
const ResetPin kPorPin{"i_por_n", &Harness::set_por_n, true};

// CASE 1: APB TIMING WITHOUT OTHER TRAFFIC
// Every transfer takes exactly R wait states, and a write is seen from R - 3
// cycles before its o_pready cycle. o_irq is a function of registers only, so it
// changes in exactly the cycle the write is seen.
void test_apb_timing() {
  auto h = make_harness(5101, case_bound(0));
  Tracer trace(*h);
  h->apb().idle_between = 3;

  const uint32_t base = plain_waits(*h);
  check(base == reg_lat(*h), "uncontended read waited %u cycles, R is %llu", base,
        static_cast<unsigned long long>(reg_lat(*h)));
  note("uncontended transfers take %u wait states", base);

  const ApbBfm::Transfer status = trace.run(transfer_of(false, kIrqStatus));
  check(status.rdata == kIrqFuse && !status.slverr, "IRQ_STATUS 0x%x after the power-on load, expected 0x%x",
        status.rdata, kIrqFuse);

  struct Item {
    ApbBfm::Transfer transfer;
    bool error;
    uint32_t rdata;
    const char* what;
  };
  const std::vector<Item> items = {
      {transfer_of(false, kId), false, kIdValue, "ID read"},
      {transfer_of(false, kBuild), false, build_value(*h), "BUILD read"},
      {transfer_of(true, kIrqEn, 0x5), false, 0, "IRQ_EN write"},
      {transfer_of(false, kIrqEn), false, 0x5, "IRQ_EN read"},
      {transfer_of(false, kCtrl), false, 0, "CTRL read"},
      {transfer_of(true, kUcodeLo, 0xA5A5F00D), false, 0, "UCODE_LO write"},
      {transfer_of(false, kUcodeLo), false, 0xA5A5F00D, "UCODE_LO read"},
      {transfer_of(false, 0x015), true, 0, "unmapped read"},
      {transfer_of(true, kId, 1), true, 0, "ID write"},
      {transfer_of(true, kIrqEn, 0xA, 0x3), true, 0, "IRQ_EN write with PSTRB 0x3"},
      {transfer_of(false, kIrqEn, 0, 0x0), false, 0x5, "IRQ_EN read with PSTRB 0"},
  };
  for (const Item& item : items) {
    const ApbBfm::Transfer t = trace.run(item.transfer);
    check(t.slverr == item.error, "%s: o_pslverr %d, expected %d", item.what, t.slverr, item.error);
    check(t.rdata == item.rdata, "%s: o_prdata 0x%x, expected 0x%x", item.what, t.rdata, item.rdata);
    // A write with a bad strobe is never served and completes with one wait state
    const uint32_t want = strobe_refused(item.transfer) ? 1 : base;
    check(t.waits == want, "%s: %u wait states, expected %u", item.what, t.waits, want);
    check(t.end_cycle == t.setup_cycle + 1 + t.waits, "%s: o_pready at %llu, setup at %llu", item.what,
          static_cast<unsigned long long>(t.end_cycle), static_cast<unsigned long long>(t.setup_cycle));
  }

  // o_irq from the cycle in which the enabling and the clearing writes are seen
  struct Edge {
    ApbBfm::Transfer transfer;
    bool before;
    const char* what;
  };
  const std::vector<Edge> edges = {
      {transfer_of(true, kIrqEn, kIrqFuse), false, "IRQ_EN write of the fuse bit"},
      {transfer_of(true, kIrqEn, 0), true, "IRQ_EN write of 0"},
      {transfer_of(true, kIrqEn, kIrqFuse), false, "IRQ_EN write of the fuse bit again"},
      {transfer_of(true, kIrqStatus, kIrqFuse), true, "IRQ_STATUS clear of the fuse bit"},
  };
  for (const Edge& item : edges) {
    const ApbBfm::Transfer t = trace.run(item.transfer);
    trace.steps(2);
    const uint64_t accepted = apb_accepted(*h, t);
    const Sample* last = trace.at(accepted - 1);
    const Sample* seen = trace.at(accepted);
    check(!t.slverr, "%s refused", item.what);
    check(last && seen && last->irq == item.before && seen->irq == !item.before,
          "%s: o_irq %d in the cycle before the write is seen and %d in that cycle, expected %d then %d",
          item.what, last ? last->irq : -1, seen ? seen->irq : -1, item.before, !item.before);
  }
  check(!h->irq(), "o_irq still high with IRQ_STATUS clear");

  report_trace(trace, "APB timing");
}

// CASE 2: REFUSED TRANSFERS
// Every refusal returns o_pslverr with o_prdata 0 and leaves the watched register
// as it was
struct Refusal {
  ApbBfm::Transfer transfer;
  uint32_t watch;
  std::string what;
};

void expect_refusal(Tracer& trace, const Refusal& item) {
  const ApbBfm::Transfer before = trace.run(transfer_of(false, item.watch));
  const ApbBfm::Transfer t = trace.run(item.transfer);
  const ApbBfm::Transfer after = trace.run(transfer_of(false, item.watch));
  check(t.slverr && t.rdata == 0, "%s: o_pslverr %d o_prdata 0x%x, expected refused with 0", item.what.c_str(),
        t.slverr, t.rdata);
  check(before.rdata == after.rdata, "%s: register 0x%03x changed from 0x%x to 0x%x", item.what.c_str(),
        item.watch, before.rdata, after.rdata);
}

void expect_accepted(Tracer& trace, const ApbBfm::Transfer& item, const std::string& what) {
  const ApbBfm::Transfer t = trace.run(item);
  check(!t.slverr && t.rdata == 0, "%s: o_pslverr %d o_prdata 0x%x, expected accepted with 0", what.c_str(),
        t.slverr, t.rdata);
}

void test_apb_refusals() {
  auto h = make_harness(5102, case_bound(400000));
  Tracer trace(*h);
  uint64_t busy_edges = 0;
  h->add_monitor([&](Harness& edge) { busy_edges += edge.busy(); });

  // Strobes other than 0xF
  write_ok(*h, Master::kApb, kIrqEn, 0x5);
  for (const uint32_t strobe : {0x0u, 0x1u, 0x2u, 0x4u, 0x8u, 0x3u, 0x7u, 0xEu, 0xBu}) {
    const std::string tag = " with PSTRB " + hex(strobe);
    expect_refusal(trace, {transfer_of(true, kIrqEn, 0xA, strobe), kIrqEn, "IRQ_EN write" + tag});
    expect_refusal(trace, {transfer_of(true, kMode, 0x5, strobe), kMode, "MODE write" + tag});
    expect_refusal(trace, {transfer_of(true, kUcodeHi, 0x1, strobe), kUcodeAddr, "UCODE_HI write" + tag});
    expect_refusal(trace, {transfer_of(true, kCtrl, kStart, strobe), kStatus, "START" + tag});
  }

  // Read-only registers
  const std::vector<std::pair<uint32_t, const char*>> read_only = {
      {kId, "ID"},
      {kBuild, "BUILD"},
      {kStatus, "STATUS"},
      {kRunCycles, "RUN_CYCLES"},
      {kInstFail, "INST_FAIL"},
      {kGroup, "GROUP"},
      {kPc, "PC"},
      {kSteps, "STEPS"},
      {kOverweight, "OVERWEIGHT"},
      {kFailCount, "FAIL_COUNT[0]"},
      {kLogCount, "LOG_COUNT"},
      {kLogOverflow, "LOG_OVERFLOW"},
      {kLogTotal, "LOG_TOTAL"},
      {kRaStatus, "RA_STATUS"},
      {kRaVerdictLo, "RA_VERDICT_LO"},
      {kRaVerdictHi, "RA_VERDICT_HI"},
      {kRetestVerdictLo, "RETEST_VERDICT_LO"},
      {kRetestVerdictHi, "RETEST_VERDICT_HI"},
      {kChainStatus, "CHAIN_STATUS"},
      {kFuseStatus, "FUSE_STATUS"},
      {kRegFuseRdata, "FUSE_RDATA"},
      {kRegFuseRcheck, "FUSE_RCHECK"},
      {kFuseImage, "FUSE_IMAGE"},
      {kRomStatus, "ROM_STATUS"},
      {kRomSig, "ROM_SIG[0]"},
      {kLogRec, "LOG_REC[0][0]"},
  };
  for (const auto& [addr, name] : read_only) {
    for (const uint32_t data : {0xFFFFFFFFu, 0x0u}) {
      expect_refusal(trace, {transfer_of(true, addr, data), addr, std::string(name) + " write of " + hex(data)});
    }
  }

  // Unmapped words
  std::vector<uint32_t> holes = {0x015u, 0x01Fu, 0x043u, 0x05Fu, 0x065u, 0x073u, 0x077u,
                                 0x0C9u, 0x0E3u, 0x0F0u, 0x180u};
  if (!h->has_transparent()) holes.insert(holes.end(), {0x200u, 0x3FFu});
  for (const uint32_t addr : holes) {
    expect_refusal(trace, {transfer_of(false, addr), kIrqEn, "read of unmapped " + hex(addr)});
    expect_refusal(trace, {transfer_of(true, addr, 0xFFFFFFFF), kIrqEn, "write of unmapped " + hex(addr)});
  }

  // Commands with more than one bit, and those the state refuses
  for (const uint32_t value : {0x3u, 0x5u, 0x6u, 0x7u, 0xFu}) {
    expect_refusal(trace, {transfer_of(true, kCtrl, value), kStatus, "CTRL write of " + hex(value)});
  }
  expect_refusal(trace, {transfer_of(true, kCtrl, kResume), kStatus, "RESUME while idle"});
  if (h->has_repair()) {
    for (const uint32_t value : {0x3u, 0x6u, 0x9u, 0xFu}) {
      expect_refusal(trace, {transfer_of(true, kChainCtrl, value), kChainStatus, "CHAIN_CTRL write of " + hex(value)});
      expect_refusal(trace, {transfer_of(true, kFuseCmd, value), kFuseStatus, "FUSE_CMD write of " + hex(value)});
    }
    expect_refusal(trace, {transfer_of(true, kChainCtrl, kChainUpdate), kChainStatus,
                           "UPDATE with CHAIN_STATUS.valid 0"});
    expect_refusal(trace, {transfer_of(true, kFuseCmd, kFuseProgram), kFuseStatus, "PROGRAM with RA_STATUS.valid 0"});
    expect_accepted(trace, transfer_of(true, kFuseCmd, 0), "FUSE_CMD write of 0");
    expect_accepted(trace, transfer_of(true, kFuseCmd, 0x10), "FUSE_CMD write of bit 4 only");
  }
  expect_accepted(trace, transfer_of(true, kCtrl, 0), "CTRL write of 0");
  expect_accepted(trace, transfer_of(true, kCtrl, 0x8), "CTRL write of bit 3 only");
  expect_accepted(trace, transfer_of(true, kCtrl, kAbort), "ABORT while idle");
  check(busy_edges == 0, "a refused or empty CTRL write started a run (%llu busy edges)",
        static_cast<unsigned long long>(busy_edges));

  // Run-changing writes while busy
  RunSpec spec;
  spec.mode = kMarchCm;
  check(!h->start(spec), "START refused");
  trace.steps(8);
  check(h->busy(), "no run after START");
  const std::vector<std::pair<uint32_t, const char*>> run_changing = {
      {kMode, "MODE"},
      {kInstSel, "INST_SEL"},
      {kToggleBudget, "TOGGLE_BUDGET"},
      {kStepBudget, "STEP_BUDGET"},
      {kUcodeAddr, "UCODE_ADDR"},
      {kUcodeLo, "UCODE_LO"},
      {kByteMask, "BYTE_MASK"},
      {kRegRomSel, "ROM_SEL"},
      {kMisrPoly, "MISR_POLY"},
      {kRomExp, "ROM_EXP[0]"},
  };
  for (const auto& [addr, name] : run_changing) {
    expect_refusal(trace, {transfer_of(true, addr, 0x5), addr, std::string(name) + " write while busy"});
  }
  expect_refusal(trace, {transfer_of(true, kUcodeHi, 0x5), kUcodeAddr, "UCODE_HI write while busy"});
  expect_refusal(trace, {transfer_of(true, kCtrl, kStart), kMode, "START while busy"});
  expect_refusal(trace, {transfer_of(true, kCtrl, kResume), kMode, "RESUME while running"});
  if (h->has_repair()) {
    expect_refusal(trace, {transfer_of(true, kFuseCmd, kFuseRead), kFuseStatus, "READ while busy"});
    expect_refusal(trace, {transfer_of(true, kChainCtrl, kCapture), kChainStatus, "CAPTURE while busy"});
  }
  expect_accepted(trace, transfer_of(true, kIrqEn, 0x3), "IRQ_EN write while busy");
  check(h->busy(), "run ended during the refusals, too short for the case");
  expect_accepted(trace, transfer_of(true, kCtrl, kAbort), "ABORT while busy");
  check(run_ended(*h, 1000), "no done after ABORT");
  const uint32_t status = read_ok(*h, Master::kApb, kStatus);
  check((status & (kStDone | kStAborted)) == (kStDone | kStAborted), "STATUS 0x%x after ABORT", status);

  report_trace(trace, "refusals");
  note("%llu cycles traced", static_cast<unsigned long long>(trace.checked()));
}

// CASE 3: BACK-TO-BACK TRANSFERS
// Each setup phase follows the previous o_pready cycle at once, and each transfer
// sees the writes before it
void test_apb_back_to_back() {
  auto h = make_harness(5103, case_bound(0));
  Tracer trace(*h);
  const uint32_t base = plain_waits(*h);
  h->apb().idle_between = 0;

  struct Item {
    ApbBfm::Transfer transfer;
    bool error;
    uint32_t rdata;
  };
  std::vector<Item> items;
  for (uint32_t k = 0; k < 8; ++k) {
    const uint32_t enable = (k * 5 + 1) & 0xF;
    items.push_back({transfer_of(true, kIrqEn, enable), false, 0});
    items.push_back({transfer_of(false, kIrqEn), false, enable});
    items.push_back({transfer_of(false, kId), false, kIdValue});
    items.push_back({transfer_of(true, kId, 0), true, 0});
    items.push_back({transfer_of(false, 0x015), true, 0});
    items.push_back({transfer_of(true, kIrqEn, ~enable & 0xF, 0x7), true, 0});
    items.push_back({transfer_of(false, kIrqEn), false, enable});
    items.push_back({transfer_of(true, kUcodeLo, 0x1000 + k), false, 0});
    items.push_back({transfer_of(false, kUcodeLo), false, 0x1000 + k});
    items.push_back({transfer_of(false, kCtrl), false, 0});
  }
  std::vector<size_t> index;
  for (const Item& item : items) index.push_back(h->apb().post(item.transfer));
  trace.until([&] { return h->apb().idle(); }, 4000);

  uint64_t previous_end = 0;
  for (size_t k = 0; k < items.size(); ++k) {
    const ApbBfm::Transfer& t = h->apb().results()[index[k]];
    const Item& item = items[k];
    const char* kind = item.transfer.write ? "write" : "read";
    check(t.done && t.slverr == item.error && t.rdata == item.rdata,
          "transfer %zu (%s of 0x%03x): o_pslverr %d o_prdata 0x%x, expected %d and 0x%x", k, kind,
          item.transfer.addr, t.slverr, t.rdata, item.error, item.rdata);
    const uint32_t want = strobe_refused(item.transfer) ? 1 : base;
    check(t.waits == want, "transfer %zu (%s of 0x%03x): %u wait states, expected %u", k, kind,
          item.transfer.addr, t.waits, want);
    check(k == 0 || t.setup_cycle == previous_end + 1, "transfer %zu: setup at %llu, previous o_pready at %llu", k,
          static_cast<unsigned long long>(t.setup_cycle), static_cast<unsigned long long>(previous_end));
    previous_end = t.end_cycle;
  }
  report_trace(trace, "back to back");
}

// CASE 4: APB AGAINST TAP REQUESTS
// Back-to-back APB reads run while the TAP writes the register they read. The
// register file is free for two cycles between them, and the TAP access that is
// served there or that meets a read in the same cycle keeps the next read waiting
// until R cycles after the TAP access. So exactly one read per round waits longer
// than an uncontended one, by 1 to R cycles, and the reads switch from the old
// value to the new one exactly once.
void launch_queued(Harness& h, bool write, uint32_t addr, uint32_t wdata) {
  const uint64_t command = (uint64_t(1) << 43) | (uint64_t(write) << 42) | (uint64_t(addr & 0x3FF) << 32) | wdata;
  TapBfm& tap = h.tap();
  tap.push(true, false);
  tap.push(false, false);
  tap.push(false, false);
  for (int i = 0; i < 44; ++i) tap.push(i == 43, (command >> i) & 1u);
  tap.push(true, false);
  tap.push(false, false);
}

void test_apb_meets_tap() {
  auto h = make_harness(5104, case_bound(0));
  Tracer trace(*h);
  const uint32_t base = plain_waits(*h);
  h->apb().idle_between = 0;
  h->tap().ir_scan(0x8);

  uint32_t met = 0;
  for (uint32_t round = 0; round < 16; ++round) {
    const uint32_t old_value = round & 0xF;
    const uint32_t new_value = (round + 1) & 0xF;
    write_ok(*h, Master::kApb, kIrqEn, old_value);
    h->apb().clear_results();
    trace.steps(round % 5);
    for (int k = 0; k < 300; ++k) h->apb().post(transfer_of(false, kIrqEn));
    trace.steps(40);
    launch_queued(*h, true, kIrqEn, new_value);
    trace.until([&] { return h->tap().idle_queue() && h->apb().idle(); }, 10000);
    trace.steps(4);

    int switches = 0;
    int held = 0;
    uint32_t last = old_value;
    for (const ApbBfm::Transfer& t : h->apb().results()) {
      if (!t.done) continue;
      check(!t.slverr, "round %u: read refused", round);
      check(t.waits >= base && t.waits <= 2 * base, "round %u: read with %u wait states, uncontended %u", round,
            t.waits, base);
      check(t.waits <= 2 * reg_lat(*h), "round %u: read with %u wait states", round, t.waits);
      met += t.waits > base;
      held += t.waits > base;
      check(t.rdata == old_value || t.rdata == new_value, "round %u: read 0x%x, written 0x%x then 0x%x", round,
            t.rdata, old_value, new_value);
      switches += t.rdata != last;
      last = t.rdata;
    }
    check(switches == 1 && last == new_value, "round %u: reads switched %d times and end at 0x%x", round, switches,
          last);
    check(held == 1, "round %u: %d reads waited for the TAP write", round, held);
    const RegResult response = TapBfm::decode(poll_response(*h));
    check(response.done && !response.error && !response.met_reset && !response.core_reset && response.rdata == 0,
          "round %u: TAP write response %s", round, response_fields(response.raw).c_str());
  }
  check(met > 0, "no APB transfer met a TAP request in 16 rounds");
  note("%u APB reads waited for the TAP once", met);
  report_trace(trace, "APB against TAP");
}

// CASE 5: TRANSFERS AROUND THE END OF A RESET
// A transfer set up in the last cycles of the pin low, or in the two cycles in
// which the synchronizer still holds the core, waits and is performed against
// reset values once the core is out of reset
void apb_at_reset_end(const ResetPin& pin) {
  auto h = make_harness(pin.power ? 5106 : 5105, case_bound(40 * kLoadCycles));
  Tracer trace(*h);
  const uint32_t base = plain_waits(*h);
  const uint32_t status_after = kStReady | (pin.power ? kStFuseBusy : kStRepairValid);

  for (const bool write : {true, false}) {
    for (int offset = -3; offset <= 2; ++offset) {
      const std::string when = std::string(pin.name) + (write ? ", IRQ_EN write" : ", STATUS read") +
                               " set up " + std::to_string(offset) + " cycles from the first high cycle";
      const char* text = when.c_str();
      write_ok(*h, Master::kApb, kIrqEn, 0xC);
      h->apb().clear_results();
      const uint64_t low = h->cycle() + 6;
      const uint64_t high = low + 10;
      const uint64_t setup = static_cast<uint64_t>(static_cast<int64_t>(high) + offset);
      size_t index = SIZE_MAX;
      trace.before_sample = [&](uint64_t edge) {
        if (edge == low) ((*h).*pin.set)(false);
        if (edge == high) ((*h).*pin.set)(true);
        if (edge == setup - 1) index = h->apb().post(write ? transfer_of(true, kIrqEn, 0x5) : transfer_of(false, kStatus));
      };
      trace.until([&] { return index != SIZE_MAX && h->apb().results()[index].done; }, 400);
      trace.steps(4);
      trace.before_sample = nullptr;
      if (index == SIZE_MAX) {
        check(false, "%s: transfer not posted", text);
        continue;
      }
      const ApbBfm::Transfer t = h->apb().results()[index];
      check(t.setup_cycle == setup, "%s: setup at %llu, aimed at %llu", text,
            static_cast<unsigned long long>(t.setup_cycle), static_cast<unsigned long long>(setup));
      check(t.done && !t.slverr, "%s: refused", text);
      if (!write) {
        check(t.rdata == status_after, "%s: STATUS 0x%x, expected 0x%x", text, t.rdata, status_after);
      }
      check(t.end_cycle >= high + 2, "%s: o_pready at %lld from the first high cycle, core still in reset", text,
            static_cast<long long>(t.end_cycle - high));
      const uint64_t latest = std::max<uint64_t>(high + 2, setup + 1) + base + 1;
      check(t.end_cycle <= latest, "%s: o_pready at %lld from the first high cycle, expected by %lld", text,
            static_cast<long long>(t.end_cycle - high), static_cast<long long>(latest - high));
      if (offset == 2) {
        check(t.waits == base, "%s: %u wait states out of reset, uncontended %u", text, t.waits, base);
      }
      if (offset == -1 && write) {
        note("%s: o_pready %lld cycles after the first high cycle", pin.name, static_cast<long long>(t.end_cycle - high));
      }
      if (pin.power) wait_load(*h);
      const uint32_t irq_en = read_ok(*h, Master::kApb, kIrqEn);
      check(irq_en == (write ? 0x5u : 0x0u), "%s: IRQ_EN 0x%x afterwards, expected 0x%x", text, irq_en,
            write ? 0x5u : 0x0u);
    }
  }
  report_trace(trace, pin.name);
}

// CASE 6: TRANSFERS OPEN WHEN A RESET ARRIVES
// The first low cycle of the pin is swept from the setup phase to past o_pready.
// A reset that arrives while the access phase is open holds o_pready low and the
// transfer then ends with o_pslverr and o_prdata 0 and is not performed. One whose
// access phase opens in the reset is performed once the core is out of it.
// Because i_por_n also clears the slave's record of the case, an open transfer
// may end either way for that pin. Only a consistent outcome is required there,
// and the outcome is printed.
void apb_open_at_reset(const ResetPin& pin) {
  auto h = make_harness(pin.power ? 5108 : 5107, case_bound(40 * kLoadCycles));
  Tracer trace(*h);
  const uint32_t base = plain_waits(*h);

  for (const bool write : {true, false}) {
    for (int offset = -1; offset <= static_cast<int>(base) + 2; ++offset) {
      const std::string when = std::string(pin.name) + (write ? ", IRQ_EN write" : ", ID read") +
                               ", first low cycle " + std::to_string(offset) + " from the setup phase";
      const char* text = when.c_str();
      write_ok(*h, Master::kApb, kIrqEn, 0);
      h->apb().clear_results();
      const uint64_t setup = h->cycle() + 6;
      const uint64_t low = static_cast<uint64_t>(static_cast<int64_t>(setup) + offset);
      const uint64_t high = low + 10;
      size_t index = SIZE_MAX;
      trace.before_sample = [&](uint64_t edge) {
        if (edge == setup - 1) index = h->apb().post(write ? transfer_of(true, kIrqEn, 0x5) : transfer_of(false, kId));
        if (edge == low) ((*h).*pin.set)(false);
        if (edge == high) ((*h).*pin.set)(true);
      };
      trace.until([&] { return h->cycle() > high && index != SIZE_MAX && h->apb().results()[index].done; }, 400);
      trace.steps(4);
      trace.before_sample = nullptr;
      if (index == SIZE_MAX) {
        check(false, "%s: transfer not posted", text);
        continue;
      }
      const ApbBfm::Transfer t = h->apb().results()[index];
      if (pin.power) wait_load(*h);
      const uint32_t irq_en = read_ok(*h, Master::kApb, kIrqEn);
      const bool ended_before = offset > static_cast<int>(base) + 1;
      const bool open = offset >= 1 && !ended_before;
      const bool performed = !t.slverr && (write ? irq_en == 0x5 : t.rdata == kIdValue);
      const bool refused = t.slverr && t.rdata == 0 && irq_en == 0;

      check(t.done && !t.timeout, "%s: transfer did not end", text);
      if (ended_before) {
        check(!t.slverr && t.end_cycle < low && (write || t.rdata == kIdValue) && irq_en == 0,
              "%s: ended before the reset with o_pslverr %d o_prdata 0x%x, IRQ_EN 0x%x afterwards", text, t.slverr,
              t.rdata, irq_en);
        continue;
      }
      check(t.end_cycle >= high + 2, "%s: o_pready %lld cycles from the first high cycle", text,
            static_cast<long long>(t.end_cycle - high));
      if (!open) {
        check(performed, "%s: access phase opened in the reset, o_pslverr %d o_prdata 0x%x IRQ_EN 0x%x, expected performed",
              text, t.slverr, t.rdata, irq_en);
      } else if (!pin.power) {
        check(refused, "%s: access phase open at the reset, o_pslverr %d o_prdata 0x%x IRQ_EN 0x%x, expected refused",
              text, t.slverr, t.rdata, irq_en);
      } else {
        check(performed || refused, "%s: o_pslverr %d o_prdata 0x%x IRQ_EN 0x%x, neither performed nor refused", text,
              t.slverr, t.rdata, irq_en);
        note("%s: %s", text, performed ? "performed" : "refused");
      }
    }
  }
  report_trace(trace, pin.name);
}

// CASE 7: REGACC CORE_RESET BIT
// A status poll shows core_reset while either pin is low, and 0 again once both are
// high and no request was refused
void test_tap_core_reset_bit() {
  auto h = make_harness(5109, case_bound(20 * kLoadCycles));
  uint64_t wrong_pins = 0;
  h->add_monitor([&](Harness& edge) {
    Vcmb_tb_top& dut = edge.dut();
    if ((!edge.rst_n() || !edge.por_n()) && (dut.o_pready || dut.o_pslverr || dut.o_prdata != 0)) ++wrong_pins;
  });

  const auto poll_expect = [&](bool core_reset, const std::string& when) {
    const uint64_t raw = h->tap().poll();
    const RegResult r = TapBfm::decode(raw);
    check(r.core_reset == core_reset, "%s: core_reset %d, expected %d (%s)", when.c_str(), r.core_reset, core_reset,
          response_fields(raw).c_str());
    check(r.done || (!r.error && r.rdata == 0), "%s: error or rdata set with done 0 (%s)", when.c_str(),
          response_fields(raw).c_str());
    check((raw & kReservedMask) == 0, "%s: reserved bits set (%s)", when.c_str(), hex(raw).c_str());
    check(!r.pending, "%s: pending without a request (%s)", when.c_str(), response_fields(raw).c_str());
  };

  poll_expect(false, "after power-up");
  struct Pattern {
    const char* name;
    bool rst;
    bool por;
  };
  for (const Pattern& pattern : {Pattern{"i_rst_n", true, false}, Pattern{"i_por_n", false, true},
                                 Pattern{"both", true, true}}) {
    const std::string name = pattern.name;
    if (pattern.rst) h->set_rst_n(false);
    if (pattern.por) h->set_por_n(false);
    h->clock(100);
    poll_expect(true, name + " low");
    h->tap().idle(20);
    poll_expect(true, name + " low, second poll");
    if (pattern.rst && pattern.por) {
      h->set_rst_n(true);
      h->clock(100);
      poll_expect(true, "i_rst_n high, i_por_n still low");
      h->set_rst_n(false);
      h->set_por_n(true);
      h->clock(100);
      poll_expect(true, "i_por_n high, i_rst_n low");
    }
    h->set_rst_n(true);
    h->set_por_n(true);
    h->clock(40);
    poll_expect(false, name + " released");
    if (pattern.por) wait_load(*h);
    poll_expect(false, name + " released, load over");
  }
  const RegResult read = h->tap().reg_access(false, kId, 0);
  check(read.ok() && read.rdata == kIdValue, "ID through the TAP after the resets: %s", response_fields(read.raw).c_str());
  check(wrong_pins == 0, "%llu edges with APB outputs not 0 while a pin was low",
        static_cast<unsigned long long>(wrong_pins));
}

// CASE 8: REGACC COMMAND ISSUED IN RESET
// Nothing is launched, the response is done, core_reset and error with rdata 0,
// and it still says so after the reset because it describes the last request
void test_tap_command_in_reset() {
  auto h = make_harness(5110, case_bound(20 * kLoadCycles));
  for (const ResetPin& pin : {kRstPin, kPorPin}) {
    for (const bool write : {true, false}) {
      const std::string when = std::string(pin.name) + (write ? ", write" : ", read");
      const char* text = when.c_str();
      write_ok(*h, Master::kApb, kIrqEn, 0);
      ((*h).*pin.set)(false);
      h->clock(100);
      h->tap().launch(write, write ? kIrqEn : kId, 0x5);
      h->tap().idle(8);
      uint64_t raw = h->tap().poll();
      RegResult r = TapBfm::decode(raw);
      check(r.done && r.core_reset && r.error && r.rdata == 0 && !r.pending, "%s: response in reset %s", text,
            response_fields(raw).c_str());
      h->clock(200);
      ((*h).*pin.set)(true);
      h->clock(40);
      if (pin.power) wait_load(*h);
      raw = h->tap().poll();
      r = TapBfm::decode(raw);
      check(r.done && r.core_reset && r.error && r.rdata == 0 && !r.pending, "%s: response after the reset %s", text,
            response_fields(raw).c_str());
      const uint32_t irq_en = read_ok(*h, Master::kApb, kIrqEn);
      check(irq_en == 0, "%s: IRQ_EN 0x%x after the reset, the refused request was performed", text, irq_en);
      const RegResult next = h->tap().reg_access(false, kIrqEn, 0);
      check(next.ok() && next.rdata == 0, "%s: next request %s", text, response_fields(next.raw).c_str());
      raw = h->tap().poll();
      check(!TapBfm::decode(raw).core_reset, "%s: core_reset still set after a good request (%s)", text,
            response_fields(raw).c_str());
    }
  }
}

// CASE 9: TAP RESET DURING A PENDING COMMAND
// The first capture after a TAP reset shows done 0 and met_reset 1, pending clears
// once the core has dropped its acknowledge, the old request was performed at most
// once, and the next request is performed normally
void after_tap_reset(Harness& h, uint32_t old_value, uint32_t new_value, const std::string& when,
                     std::map<std::string, int>& outcomes) {
  const char* text = when.c_str();
  const uint32_t ir = h.tap().ir_scan(0x8);
  check(ir == 0x5, "%s: IR captured 0x%x", text, ir);
  uint64_t raw = h.tap().poll();
  RegResult r = TapBfm::decode(raw);
  check(!r.done && r.met_reset && !r.error && !r.core_reset && r.rdata == 0, "%s: first capture %s", text,
        response_fields(raw).c_str());
  for (int k = 0; k < 16 && r.pending; ++k) {
    h.tap().idle(8);
    raw = h.tap().poll();
    r = TapBfm::decode(raw);
  }
  check(!r.pending && !r.done, "%s: capture after the handshake %s", text, response_fields(raw).c_str());
  const uint32_t irq_en = read_ok(h, Master::kApb, kIrqEn);
  check(irq_en == old_value || irq_en == new_value, "%s: IRQ_EN 0x%x, neither 0x%x nor 0x%x", text, irq_en,
        old_value, new_value);
  ++outcomes[irq_en == new_value ? "performed" : "dropped"];
  const RegResult next = h.tap().reg_access(false, kIrqEn, 0);
  check(next.ok() && next.rdata == irq_en, "%s: next request %s, IRQ_EN 0x%x", text,
        response_fields(next.raw).c_str(), irq_en);
}

void note_outcomes(const std::map<std::string, int>& outcomes, const char* what) {
  std::string text;
  for (const auto& [name, count] : outcomes) text += (text.empty() ? "" : ", ") + name + " " + std::to_string(count);
  note("%s: %s", what, text.c_str());
}

void test_tap_trst_pending() {
  auto h = make_harness(5111, case_bound(0));
  std::map<std::string, int> outcomes;
  uint32_t value = 0;
  for (const uint64_t offset : {0u, 2u, 4u, 6u, 8u, 10u, 12u, 14u, 17u, 20u, 25u, 30u, 36u, 45u, 55u, 70u, 90u,
                                120u, 160u}) {
    const uint32_t old_value = value & 0xF;
    const uint32_t new_value = (value + 1) & 0xF;
    ++value;
    write_ok(*h, Master::kApb, kIrqEn, old_value);
    h->tap().launch(true, kIrqEn, new_value);
    h->clock(offset);
    h->set_trst_n(false);
    h->clock(45);
    h->set_trst_n(true);
    h->tap().idle(2);
    after_tap_reset(*h, old_value, new_value, "TRST " + std::to_string(offset) + " cycles after Update-DR",
                    outcomes);
  }
  note_outcomes(outcomes, "write at TRST");
}

// Five TMS ones right after the command, or after some cycles in Run-Test/Idle,
// and once from Pause-DR so that Update-DR is among them
void test_tap_tlr_pending() {
  auto h = make_harness(5112, case_bound(0));
  std::map<std::string, int> outcomes;
  uint32_t value = 0;
  for (int idle = -1; idle <= 12; ++idle) {
    const uint32_t old_value = value & 0xF;
    const uint32_t new_value = (value + 1) & 0xF;
    ++value;
    write_ok(*h, Master::kApb, kIrqEn, old_value);
    std::string when;
    if (idle < 0) {
      h->tap().launch_parked(true, kIrqEn, new_value);
      for (int k = 0; k < 5; ++k) h->tap().push(true, false);
      h->tap().push(false, false);
      h->tap().wait_queue();
      h->tap().forget_ir();
      when = "five TMS ones from Pause-DR";
    } else {
      h->tap().launch(true, kIrqEn, new_value);
      if (idle > 0) h->tap().idle(idle);
      h->tap().reset_tms();
      when = "five TMS ones " + std::to_string(idle) + " TCK after Update-DR";
    }
    after_tap_reset(*h, old_value, new_value, when, outcomes);
  }
  note_outcomes(outcomes, "write at Test-Logic-Reset");
  const uint32_t idcode = h->tap().idcode();
  check(idcode == kIdcode, "IDCODE 0x%08x", idcode);
}

// CASE 10: REGISTER VALUES AFTER RESET PULSES
// Every writable register is moved off its reset value and every result register
// holds a result, then the pins are pulsed. i_rst_n keeps the fuse load fields,
// FUSE_IMAGE and o_repair_valid, and every pattern with i_por_n runs the power-on
// load on the blank array, which ends with IRQ_STATUS.fuse set.
struct PinEvent {
  uint64_t at;
  bool por;
  bool level;
};

struct PulsePattern {
  std::string name;
  std::vector<PinEvent> events;
  bool power;
};

// One pin held low from low to high
struct Pulse {
  bool por;
  uint64_t low;
  uint64_t high;
};

// Events in time order, pulse by pulse where they meet in one cycle
PulsePattern pulse_pattern(const std::string& name, const std::vector<Pulse>& pulses) {
  PulsePattern pattern{name, {}, false};
  for (const Pulse& pulse : pulses) {
    pattern.events.push_back({pulse.low, pulse.por, false});
    pattern.events.push_back({pulse.high, pulse.por, true});
    pattern.power |= pulse.por;
  }
  std::stable_sort(pattern.events.begin(), pattern.events.end(),
                   [](const PinEvent& a, const PinEvent& b) { return a.at < b.at; });
  return pattern;
}

std::vector<PulsePattern> pulse_patterns() {
  std::vector<PulsePattern> patterns;
  for (const uint64_t length : {2u, 3u, 12u}) {
    const std::string cycles = " for " + std::to_string(length) + " cycles";
    patterns.push_back(pulse_pattern("i_rst_n" + cycles, {{false, 0, length}}));
    patterns.push_back(pulse_pattern("i_por_n" + cycles, {{true, 0, length}}));
    patterns.push_back(pulse_pattern("both" + cycles, {{false, 0, length}, {true, 0, length}}));
  }
  patterns.push_back(pulse_pattern("i_rst_n then i_por_n, overlapping", {{false, 0, 6}, {true, 3, 9}}));
  patterns.push_back(pulse_pattern("i_por_n then i_rst_n, overlapping", {{true, 0, 6}, {false, 3, 9}}));
  patterns.push_back(pulse_pattern("i_por_n inside i_rst_n", {{false, 0, 10}, {true, 3, 5}}));
  patterns.push_back(pulse_pattern("i_rst_n inside i_por_n", {{true, 0, 10}, {false, 3, 5}}));
  patterns.push_back(pulse_pattern("i_rst_n released as i_por_n falls", {{false, 0, 4}, {true, 4, 8}}));
  patterns.push_back(pulse_pattern("i_rst_n during the power-on load", {{true, 0, 4}, {false, 600, 603}}));
  patterns.push_back(pulse_pattern("i_rst_n twice, two cycles apart", {{false, 0, 2}, {false, 4, 6}}));
  return patterns;
}

void dirty_registers(Harness& h) {
  const RunResult run = h.run(kMarchCm, 0x1);
  check(!run.timeout && (run.status & kStDone), "set-up run: STATUS 0x%x", run.status);
  if (h.has_repair()) {
    write_ok(h, Master::kApb, kRegFuseAddr, 0x10);
    write_ok(h, Master::kApb, kFuseCmd, kFuseRead);
    check(h.run_until([&] { return !(h.reg(Master::kApb, false, kFuseStatus).rdata & kFsBusy); }, 5000),
          "set-up READ did not end");
    chain_run(h, kCapture, "set-up CAPTURE");
  }
  const std::vector<std::pair<uint32_t, uint32_t>> writes = {
      {kIrqEn, 0xF},           {kMode, mode_of(kSrcOne, 1)}, {kInstSel, 0x3},       {kToggleBudget, 0x1234},
      {kStepBudget, 0x777},    {kByteMask, 0x1},             {kUcodeAddr, 5},       {kUcodeLo, 0xDEADBEEF},
      {kUcodeHi, 0x1234},      {kFuseRetry, 0x0105},         {kFuseSense, 3},       {kFusePulse, 77},
      {kRegFuseAddr, 0x12},       {kMisrPoly, 0x1},             {kRegRomSel, 0},          {kRomExp, 0xABCD},
      {kChainInst, 3},         {kChainWord, 1},              {kChainWord + 1, 2},   {kChainWord + 2, 3},
  };
  for (const auto& [addr, data] : writes) {
    if (!h.has_repair() && (addr >= kChainCtrl && addr < kRomStatus)) continue;
    if (!h.has_rom() && addr >= kRomStatus && addr < kLogRec) continue;
    write_ok(h, Master::kApb, addr, data);
  }
}

std::map<uint32_t, uint32_t> expected_values(Harness& h, bool power, uint32_t fuse_fields, uint32_t fuse_image) {
  std::map<uint32_t, uint32_t> values = {
      {kId, kIdValue},
      {kBuild, build_value(h)},
      {kCtrl, 0},
      {kMode, 0},
      {kStatus, kStReady | kStRepairValid},
      {kInstSel, h.all_inst_mask()},
      {kToggleBudget, 0xFFFF},
      {kStepBudget, 0x00100000},
      {kRunCycles, 0},
      {kInstFail, 0},
      {kUcodeAddr, 0},
      {kUcodeLo, 0},
      {kUcodeHi, 0},
      {kIrqEn, 0},
      {kIrqStatus, power ? kIrqFuse : 0},
      {kGroup, 0},
      {kPc, 0},
      {kSteps, 0},
      {kOverweight, 0},
      {kByteMask, 0x3FFFF},
      {kLogCount, 0},
      {kLogOverflow, 0},
      {kLogTotal, 0},
  };
  for (int i = 0; i < h.num_inst(); ++i) values[kFailCount + i] = 0;
  for (uint32_t w = 0; w < 8; ++w) values[kLogRec + w] = 0;
  if (h.has_repair()) {
    values[kRaStatus] = 0;
    for (uint32_t addr = kRaVerdictLo; addr <= kRetestVerdictHi; ++addr) values[addr] = kNotRunVerdicts;
    values[kChainStatus] = 0;
    values[kChainInst] = 0;
    for (uint32_t w = 0; w < 3; ++w) values[kChainWord + w] = 0;
    values[kFuseStatus] = power ? kBlankLoad : fuse_fields;
    values[kFuseRetry] = kRetryReset;
    values[kFuseSense] = kFuseSenseReset;
    values[kFusePulse] = kFusePulseReset;
    values[kRegFuseAddr] = 0;
    values[kRegFuseRdata] = 0;
    values[kRegFuseRcheck] = 0;
    values[kFuseImage] = power ? 0 : fuse_image;
  }
  if (h.has_rom()) {
    values[kRomStatus] = 0;
    values[kMisrPoly] = kPolyReset;
    values[kRegRomSel] = (1u << h.num_rom()) - 1;
    for (int r = 0; r < h.num_rom(); ++r) {
      values[kRomSig + r] = 0;
      values[kRomExp + r] = 0;
    }
  }
  return values;
}

void test_reset_pulses() {
  auto h = make_harness(5113, case_bound(40 * kLoadCycles + 20 * 50000));
  Tracer trace(*h);
  for (const PulsePattern& pattern : pulse_patterns()) {
    const char* text = pattern.name.c_str();
    dirty_registers(*h);
    const uint32_t irq_en = read_ok(*h, Master::kApb, kIrqEn);
    const uint32_t chain_status = h->has_repair() ? read_ok(*h, Master::kApb, kChainStatus) : kChainValidFlags;
    check(irq_en == 0xF && (chain_status & kChainValidFlags) == kChainValidFlags && h->irq(),
          "%s: set-up values not taken, IRQ_EN 0x%x CHAIN_STATUS 0x%x o_irq %d", text, irq_en, chain_status, h->irq());
    const uint32_t fuse_status = h->has_repair() ? read_ok(*h, Master::kApb, kFuseStatus) : 0;
    const uint32_t fuse_image = h->has_repair() ? read_ok(*h, Master::kApb, kFuseImage) : 0;
    check(!h->has_repair() || (fuse_status & 0x7000u) == 0x1000u, "%s: FUSE_STATUS 0x%x after the set-up READ",
          text, fuse_status);

    // The pulse, traced so the APB outputs are checked in every cycle of it
    const uint64_t start = h->cycle() + 4;
    uint64_t last_event = 0;
    for (const PinEvent& event : pattern.events) last_event = std::max(last_event, event.at);
    trace.before_sample = [&](uint64_t edge) {
      for (const PinEvent& event : pattern.events) {
        if (edge != start + event.at) continue;
        if (event.por) h->set_por_n(event.level);
        else h->set_rst_n(event.level);
      }
    };
    trace.until([&] { return h->cycle() > start + last_event + 3; }, last_event + 20);
    trace.before_sample = nullptr;

    // The first reads out of reset, while the power-on load runs
    const uint32_t status = read_ok(*h, Master::kApb, kStatus);
    if (pattern.power) {
      const uint32_t fuse_now = read_ok(*h, Master::kApb, kFuseStatus);
      const uint32_t irq_now = read_ok(*h, Master::kApb, kIrqStatus);
      check(status == (kStReady | kStFuseBusy), "%s: STATUS 0x%x during the load, expected 0x%x", text, status,
            kStReady | kStFuseBusy);
      check(fuse_now == (kFsBusy | kFuseLoadPending), "%s: FUSE_STATUS 0x%x during the load, expected 0x%x", text,
            fuse_now, kFsBusy | kFuseLoadPending);
      check(irq_now == 0, "%s: IRQ_STATUS 0x%x during the load", text, irq_now);
      check(!h->repair_valid(), "%s: o_repair_valid high during the power-on load", text);
      const uint64_t released = h->cycle();
      wait_load(*h);
      note("%s: load over %llu cycles after the release", text, static_cast<unsigned long long>(h->cycle() - released));
    } else {
      check(status == (kStReady | kStRepairValid), "%s: STATUS 0x%x after the reset, expected 0x%x", text, status,
            kStReady | kStRepairValid);
    }

    // Every register against the table
    const std::map<uint32_t, uint32_t> want =
        expected_values(*h, pattern.power, fuse_status & kLoadFields, fuse_image);
    int wrong = 0;
    for (const auto& [addr, value] : want) {
      const RegResult read = h->reg(Master::kApb, false, addr);
      if (!read.ok() || read.rdata != value) {
        ++wrong;
        check(false, "%s: register 0x%03x reads 0x%08x%s, reset value 0x%08x", text, addr, read.rdata,
              read.ok() ? "" : " with an error", value);
      }
    }
    check(h->repair_valid(), "%s: o_repair_valid low after the reset", text);
    check(!h->irq() && !h->busy() && !h->done() && !h->fail(), "%s: o_irq %d o_busy %d o_done %d o_fail %d", text,
          h->irq(), h->busy(), h->done(), h->fail());

    // The TAP keeps REGACC selected, so no IR scan is needed
    const RegResult tap = h->tap().reg_access(false, kStatus, 0);
    check(tap.ok() && tap.rdata == want.at(kStatus), "%s: STATUS through the TAP without an IR scan: %s", text,
          response_fields(tap.raw).c_str());
    if (wrong == 0) note("%s: %zu registers at their reset values", text, want.size());
  }
  report_trace(trace, "reset pulses");
}

}  // namespace

// SUITE

int main(int argc, char** argv) {
  const std::vector<Case> cases = {
      {"apb_timing", test_apb_timing},
      {"apb_refusals", test_apb_refusals},
      {"apb_back_to_back", test_apb_back_to_back},
      {"apb_meets_tap", test_apb_meets_tap},
      {"apb_rst_end", [] { apb_at_reset_end(kRstPin); }},
      {"apb_por_end", [] { apb_at_reset_end(kPorPin); }},
      {"apb_rst_open", [] { apb_open_at_reset(kRstPin); }},
      {"apb_por_open", [] { apb_open_at_reset(kPorPin); }},
      {"tap_core_reset_bit", test_tap_core_reset_bit},
      {"tap_command_in_reset", test_tap_command_in_reset},
      {"tap_trst_pending", test_tap_trst_pending},
      {"tap_tlr_pending", test_tap_tlr_pending},
      {"reset_pulses", test_reset_pulses},
  };
  CaseHooks hooks;
  hooks.before = [] { harness_assertions = 0; };
  hooks.after = [] {
    check(harness_assertions == 0, "%llu assertion errors", static_cast<unsigned long long>(harness_assertions));
  };
  return run_selected(Arguments(argc, argv).names(), cases, {}, hooks);
}

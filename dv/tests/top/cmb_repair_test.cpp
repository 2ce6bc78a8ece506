#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "cmb_harness.h"
#include "cmb_ra_model.h"
#include "cmb_ref_model.h"
#include "cmb_repair_common.h"
#include "cmb_test_common.h"

using namespace cmb;
using namespace cmb::test;

namespace {

// FIELDS
constexpr uint32_t kRaSearching = 1u << 1;

constexpr uint32_t kModeMarchCm = 1;         // one built-in algorithm, March C-
constexpr uint32_t kModeBuiltinSet = 0;      // the whole built-in set
constexpr uint32_t kModeUcode = 2;           // microcode store

class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed) {}
  uint64_t next() { return splitmix(state_); }
  uint32_t below(uint32_t n) { return n == 0 ? 0 : static_cast<uint32_t>(next() % n); }
  bool chance(uint32_t percent) { return below(100) < percent; }

 private:
  uint64_t state_;
};

// REPAIR WORDS
// Legal word with random spares of the instance enabled
RepairWord random_word(const InstShape& shape, Random& random) {
  RepairWord word;
  std::set<uint32_t> rows;
  std::set<uint32_t> bits;
  for (uint32_t k = 0; k < shape.spare_rows; ++k) {
    if (!random.chance(70)) continue;
    const uint32_t addr = (random.below(shape.banks) << 16) | random.below(shape.rows);
    if (!rows.insert(addr).second) continue;
    word.rows[k] = {true, addr};
  }
  for (uint32_t k = 0; k < shape.spare_cols; ++k) {
    if (!random.chance(70)) continue;
    const uint32_t bit = random.below(std::min<uint32_t>(shape.width, 144));
    if (!bits.insert(bit).second) continue;
    word.cols[k] = {true, bit};
  }
  return word;
}

// FAULT MAPS
// A map is a list of faults per instance in the memory model notation, built from
// row lines, column lines and single cells.
struct FaultMap {
  std::vector<std::vector<std::string>> faults;
  std::string scenario;
};

const char* const kCellFaults[] = {"<x/0>", "<x/1>", "<x/0>", "<x/1>", "<^/0>", "<v/1>"};

std::vector<std::string> random_faults(const InstShape& shape, Random& random, int scenario) {
  std::vector<std::string> out;
  std::set<std::pair<uint32_t, uint32_t>> used;
  const uint32_t width = std::min<uint32_t>(shape.width, 144);
  auto cell = [&](uint32_t bank, uint32_t row, uint32_t col, uint32_t bit) {
    const uint32_t addr = shape.pack(bank, row, col);
    if (!used.insert({addr, bit}).second) return;
    out.push_back(std::string(kCellFaults[random.below(6)]) + " " + std::to_string(addr) + ":" +
                  std::to_string(bit));
  };
  auto row_line = [&]() {
    const uint32_t bank = random.below(shape.banks);
    const uint32_t row = random.below(shape.rows);
    const uint32_t cells = 1 + random.below(4);
    for (uint32_t k = 0; k < cells; ++k) cell(bank, row, random.below(shape.colmux), random.below(width));
  };
  auto col_line = [&]() {
    const uint32_t bit = random.below(width);
    const uint32_t cells = 1 + random.below(4);
    for (uint32_t k = 0; k < cells; ++k)
      cell(random.below(shape.banks), random.below(shape.rows), random.below(shape.colmux), bit);
  };
  auto single = [&]() {
    cell(random.below(shape.banks), random.below(shape.rows), random.below(shape.colmux),
        random.below(width));
  };

  const uint32_t r = shape.spare_rows;
  const uint32_t c = shape.spare_cols;
  switch (scenario) {
    case 0:  // clean
      break;
    case 1:  // lines within the spares
      for (uint32_t k = 0, n = random.below(r + 1); k < n; ++k) row_line();
      for (uint32_t k = 0, n = random.below(c + 1); k < n; ++k) col_line();
      if (out.empty()) single();
      break;
    case 2:  // one line more than the spares
      for (uint32_t k = 0; k < r + c + 1; ++k) {
        if (random.chance(50)) row_line();
        else col_line();
      }
      break;
    default:  // scattered cells around the limit
      for (uint32_t k = 0, n = 1 + random.below(r + c + 2); k < n; ++k) single();
      break;
  }
  return out;
}

FaultMap random_map(Harness& h, Random& random) {
  FaultMap map;
  map.faults.resize(h.num_inst());
  for (int i = 0; i < h.num_inst(); ++i) {
    const uint32_t draw = random.below(100);
    const int scenario = draw < 15 ? 0 : draw < 60 ? 1 : draw < 80 ? 2 : 3;
    map.faults[i] = random_faults(h.shape(i), random, scenario);
    map.scenario += std::to_string(scenario);
  }
  return map;
}

// BENCH
// A default-build harness with a watchdog, assertion counting and a record of every
// cycle in which any o_mem_repair changed, with the instances that changed in it.
class Bench {
 public:
  Bench(uint64_t seed, uint64_t watchdog_cycles) : h(std::make_unique<Harness>(seed)) {
    Harness& harness = *h;
    watchdog_ = watchdog_cycles;
    add_watchdog(harness, &watchdog_);
    last_.resize(harness.num_inst());
    harness.add_monitor([this](Harness& edge) {
      const uint32_t changed = changed_instances(edge, last_);
      if (changed) changes.push_back({edge.cycle(), changed});
      done_rises += (edge.done() && !done_last_) ? 1 : 0;
      done_last_ = edge.done();
    });
    harness.fuse().clear();
    harness.fuse().sense_cycles = kFuseSenseReset;
    harness.fuse().pulse_cycles = kFusePulseReset;
    harness.clock(4);
    harness.reset_all();
    wait_fuse_idle();
    assertions_ = note_reset_assertions(harness);
    applied.assign(harness.num_inst(), RepairWord{});
    changes.clear();
  }

  ~Bench() {
    case_cycles = h->cycle();
    check_assertions(*h, assertions_);
  }

  std::unique_ptr<Harness> h;
  std::vector<RepairWord> applied;                   // expected o_mem_repair
  std::vector<std::pair<uint64_t, uint32_t>> changes;  // cycle, instances changed
  uint64_t done_rises = 0;

  void arm(uint64_t cycles) { watchdog_ = h->cycle() + cycles; }

  uint32_t rd(uint32_t addr, Master via = Master::kApb) { return read_ok(*h, via, addr); }
  void wr(uint32_t addr, uint32_t data, Master via = Master::kApb) { write_ok(*h, via, addr, data); }
  bool refused(uint32_t addr, uint32_t data, Master via = Master::kApb) {
    return write_refused(*h, via, addr, data);
  }

  // APB write that returns the cycle in which PREADY was sampled, or 0 when refused
  uint64_t apb_write_at(uint32_t addr, uint32_t data) { return apb_write_cycle(*h, addr, data); }

  void wait_fuse_idle() {
    for (int k = 0; k < 400; ++k) {
      const RegResult result = h->reg(Master::kApb, false, kFuseStatus);
      if (result.ok() && !(result.rdata & kFsBusy)) return;
      h->clock(100);
    }
    check(false, "FUSE_STATUS.busy still set");
  }

  // Polls CHAIN_STATUS over APB until busy falls, returns the cycle of the first idle read
  uint64_t wait_chain_idle(uint64_t limit = 20000) { return poll_chain_idle(*h, limit); }

  // One CHAIN_CTRL command over APB, waited out
  void chain(uint32_t command) {
    wr(kChainCtrl, command);
    wait_chain_idle();
  }

  void replace(uint32_t inst, const RepairWord& word) {
    wr(kChainInst, inst);
    const std::array<uint32_t, 3> words = words_of(word);
    for (uint32_t w = 0; w < 3; ++w) wr(kChainWord + w, words[w]);
    chain(kChainReplace);
  }

  std::vector<MemModel> snapshot() { return cmb::test::snapshot(*h); }

  void clear_faults() {
    for (int i = 0; i < h->num_inst(); ++i) h->mem(i).clear_faults();
  }

  void add_faults(const FaultMap& map) {
    for (int i = 0; i < h->num_inst(); ++i)
      for (const std::string& fault : map.faults[i]) h->mem(i).add_fault(fault);
  }

  // o_mem_repair against the expected applied words
  void check_applied(const std::string& when) {
    for (int i = 0; i < h->num_inst(); ++i) {
      check(h->mem_port(i).repair == applied[i], "%s: o_mem_repair[%d] %s, expected %s", when.c_str(), i,
            text_of(h->mem_port(i).repair).c_str(), text_of(applied[i]).c_str());
    }
  }

  // CHAIN COMMANDS
  // UPDATE with the segments, checked for one change cycle of all instances that differ
  void update(const std::vector<RepairWord>& segments, const std::string& when, Master via = Master::kApb) {
    uint32_t differ = 0;
    for (int i = 0; i < h->num_inst(); ++i)
      if (!(segments[i] == applied[i])) differ |= 1u << i;
    const size_t before = changes.size();
    uint64_t accepted = 0;
    if (via == Master::kApb) {
      accepted = apb_write_at(kChainCtrl, kChainUpdate);
      check(accepted != 0, "%s: UPDATE refused", when.c_str());
    } else {
      wr(kChainCtrl, kChainUpdate, Master::kTap);
    }
    h->clock(8);
    wait_chain_idle();
    const size_t seen = changes.size() - before;
    if (differ) {
      check(seen == 1, "%s: o_mem_repair changed in %zu cycles for UPDATE, expected one", when.c_str(), seen);
      if (seen >= 1) {
        check(changes[before].second == differ,
              "%s: UPDATE changed instances 0x%02x, expected 0x%02x together", when.c_str(),
              changes[before].second, differ);
        if (accepted) {
          const int64_t offset = int64_t(changes[before].first) - int64_t(accepted);
          update_offsets.insert(offset);
          check(offset >= 1 && offset <= static_cast<int64_t>(chain::kUpdateApply),
                "%s: o_mem_repair changed %lld cycles after the APB write ended", when.c_str(), (long long)offset);
        }
      }
    } else {
      check(seen == 0, "%s: o_mem_repair changed on an UPDATE with equal segments", when.c_str());
    }
    applied = segments;
    check_applied(when + " after UPDATE");
  }
  std::set<int64_t> update_offsets;

  // SHIFT of one instance, returns the window
  RepairWord shift_window(uint32_t inst, Master via = Master::kApb) {
    wr(kChainInst, inst, via);
    wr(kChainCtrl, kChainShift, via);
    h->clock(2);
    wait_chain_idle();
    std::array<uint32_t, 3> words{};
    for (uint32_t w = 0; w < 3; ++w) words[w] = rd(kChainWord + w, via);
    return word_from(words);
  }

 private:
  uint64_t watchdog_ = 0;
  uint64_t assertions_ = 0;
  std::vector<RepairWord> last_;
  bool done_last_ = false;
};

// Every instance but the last, the deepest of the default build, to keep the runs short
uint32_t quick_sel(Harness& h) { return h.all_inst_mask() & ~(1u << (h.num_inst() - 1)); }

// PASS RUNS
struct PassRun {
  bool refused = false;
  bool timeout = false;
  uint64_t start_cycle = 0;     // APB START transfer ended
  uint64_t done_cycle = 0;      // o_done seen high with o_busy low
  uint64_t ra_valid_cycle = 0;  // first APB read with RA_STATUS.valid set
  uint32_t searching_reads = 0;  // RA_STATUS reads with searching set before valid
  uint32_t run_cycles = 0;
  uint32_t status = 0;
  uint32_t inst_fail = 0;
  std::vector<uint32_t> fail_count;
  // Reads made while the search ran: the verdict register, and a CAPTURE between two
  // RA_STATUS reads whose segment of one instance is read by SHIFT afterwards
  std::vector<uint32_t> early_verdicts;
  int early_inst = -1;
  bool early_accepted = false;
  bool early_valid = false;  // either RA_STATUS read around the CAPTURE saw valid
  RepairWord early_word;
};

// Starts over APB, waits for o_done, then polls RA_STATUS.valid over APB
PassRun run_pass(Bench& bench, uint32_t mode, uint32_t sel, uint64_t limit, int watch_inst = -1) {
  Harness& h = *bench.h;
  PassRun run;
  bench.wr(kInstSel, sel & h.all_inst_mask());
  bench.wr(kMode, mode);
  const uint64_t rises = bench.done_rises;
  run.start_cycle = bench.apb_write_at(kCtrl, kStart);
  run.refused = run.start_cycle == 0;
  if (run.refused) return run;
  h.clock(2);
  run.timeout = !wait_run_end(h, limit);
  if (run.timeout) return run;
  run.done_cycle = h.cycle();
  check(bench.done_rises - rises == 1, "o_done rose %llu times in one run",
      (unsigned long long)(bench.done_rises - rises));

  if (watch_inst >= 0) {
    const size_t before = h.apb().post({false, kRaStatus});
    const size_t capture = h.apb().post({true, kChainCtrl, kCapture});
    const size_t after = h.apb().post({false, kRaStatus});
    h.apb().wait_idle();
    const auto& results = h.apb().results();
    run.early_inst = watch_inst;
    run.early_accepted = results[capture].done && !results[capture].slverr;
    run.early_valid = ((results[before].rdata | results[after].rdata) & kRaValid) != 0;
  }
  for (int k = 0; k < 2000; ++k) {
    const size_t index = h.apb().post({false, kRaStatus});
    h.apb().wait_idle();
    const ApbBfm::Transfer& transfer = h.apb().results()[index];
    check(!((transfer.rdata & kRaValid) && (transfer.rdata & kRaSearching)),
          "RA_STATUS 0x%x valid and searching", transfer.rdata);
    run.searching_reads += (transfer.rdata & kRaSearching) ? 1 : 0;
    if (transfer.rdata & kRaValid) {
      run.ra_valid_cycle = transfer.end_cycle;
      break;
    }
    if (k % 2 == 0) run.early_verdicts.push_back(bench.rd(kRaVerdictLo));
  }
  if (run.early_accepted) run.early_word = bench.shift_window(static_cast<uint32_t>(watch_inst));
  run.status = bench.rd(kStatus);
  run.run_cycles = bench.rd(kRunCycles);
  run.inst_fail = bench.rd(kInstFail);
  for (int i = 0; i < h.num_inst(); ++i) run.fail_count.push_back(bench.rd(kFailCount + i));
  return run;
}

// Result registers of the analysis, read through one master
struct RaReadout {
  uint32_t ra_status = 0;
  uint32_t verdict_lo = 0;
  uint32_t verdict_hi = 0;
  uint32_t retest_lo = 0;
  uint32_t retest_hi = 0;
  uint32_t chain_status = 0;         // read ahead of the CAPTURE below
  std::vector<RepairWord> word;      // CAPTURE and SHIFT of every instance
  std::vector<RaVerdict> latest;     // verdict of the latest pass
};

RaReadout read_ra(Bench& bench, Master via) {
  RaReadout out;
  out.ra_status = bench.rd(kRaStatus, via);
  out.verdict_lo = bench.rd(kRaVerdictLo, via);
  out.verdict_hi = bench.rd(kRaVerdictHi, via);
  out.retest_lo = bench.rd(kRetestVerdictLo, via);
  out.retest_hi = bench.rd(kRetestVerdictHi, via);
  out.chain_status = bench.rd(kChainStatus, via);
  out.word = captured_words(*bench.h, via);
  for (int i = 0; i < bench.h->num_inst(); ++i) {
    const uint32_t reg = (out.ra_status & kRaRetest) ? (i < 16 ? out.retest_lo : out.retest_hi)
                                                     : (i < 16 ? out.verdict_lo : out.verdict_hi);
    out.latest.push_back(static_cast<RaVerdict>(verdict_field(reg, i)));
  }
  return out;
}

// Verdicts and words of the latest pass against the prediction. The choice of spares
// is fixed, so words are compared exactly, and every repairable word is also checked
// to cover each faulty cell with spares of the instance.
void check_pass(Bench& bench, const PassPrediction& p, const std::vector<RepairWord>& seed,
                uint32_t verdict_lo, const std::string& tag) {
  Harness& h = *bench.h;
  for (int i = 0; i < h.num_inst(); ++i) {
    const InstShape& shape = h.shape(i);
    const uint32_t seen = verdict_field(verdict_lo, i);
    check(seen == static_cast<uint32_t>(p.verdict[i]), "%s inst %d: verdict %s, model %s", tag.c_str(), i,
          ra_verdict_name(static_cast<RaVerdict>(seen)), ra_verdict_name(p.verdict[i]));
    if (p.verdict[i] == RaVerdict::kNotRun) continue;

    // Exhaustive check of the model verdict
    const RaExhaustive exhaustive = ra_exhaustive(p.cells[i], shape.spare_rows, shape.spare_cols,
                                                  ra_shape_of(shape).seeded(seed[i]));
    if (p.verdict[i] == RaVerdict::kRepairable) {
      check(exhaustive.repairable, "%s inst %d: model repairable but no cover exists", tag.c_str(), i);
    }
    if (p.verdict[i] == RaVerdict::kUnrepairable && exhaustive.repairable) {
      check(false, "%s inst %d: model unrepairable but a cover exists (%s)", tag.c_str(), i,
            text_of(exhaustive.word).c_str());
    }
  }
}

// The captured word of every instance: the merged word where the latest verdict is
// clean or repairable, the applied word elsewhere
void check_words(Bench& bench, const PassPrediction& p, const std::vector<RepairWord>& seed,
                 const RaReadout& ra, const std::string& tag) {
  Harness& h = *bench.h;
  for (int i = 0; i < h.num_inst(); ++i) {
    const InstShape& shape = h.shape(i);
    check(ra.word[i] == p.captured[i], "%s inst %d: captured word %s, model %s", tag.c_str(), i,
          text_of(ra.word[i]).c_str(), text_of(p.captured[i]).c_str());
    check(ra.latest[i] == p.verdict[i], "%s inst %d: latest verdict %s, model %s", tag.c_str(), i,
          ra_verdict_name(ra.latest[i]), ra_verdict_name(p.verdict[i]));
    if (p.verdict[i] == RaVerdict::kRepairable) {
      const std::string problem = ra_word_problem(p.cells[i], shape.spare_rows, shape.spare_cols,
                                                  ra_shape_of(shape).seeded(seed[i]), ra.word[i]);
      check(problem.empty(), "%s inst %d: captured word %s is no repair: %s", tag.c_str(), i,
            text_of(ra.word[i]).c_str(), problem.c_str());
    }
  }
}

// Verdict fields of instances past the build's count read "not run"
void check_fields_past(const RaReadout& ra, int inst_count, const std::string& tag) {
  const uint32_t regs[4] = {ra.verdict_lo, ra.verdict_hi, ra.retest_lo, ra.retest_hi};
  for (int i = inst_count; i < 32; ++i) {
    const uint32_t lo_hi = static_cast<uint32_t>(i / 16);
    check(verdict_field(regs[lo_hi], i) == 3 && verdict_field(regs[2 + lo_hi], i) == 3,
          "%s: verdict fields of instance %d past the build read %u and %u", tag.c_str(), i,
          verdict_field(regs[lo_hi], i), verdict_field(regs[2 + lo_hi], i));
  }
}

// Early verdict reads during the search read "not run" or the final value. A CAPTURE
// while RA_STATUS.valid is 0 takes the applied word, and one that may have met the
// rise of valid takes either that or the merged word.
void check_early(const PassRun& run, const PassPrediction& p, const std::vector<RepairWord>& seed, int inst_count,
                 const std::string& tag) {
  for (uint32_t reg : run.early_verdicts) {
    for (int i = 0; i < inst_count; ++i) {
      const uint32_t seen = verdict_field(reg, i);
      check(seen == 3 || seen == static_cast<uint32_t>(p.verdict[i]),
            "%s inst %d: verdict %u read before RA_STATUS.valid, neither not run nor final", tag.c_str(), i,
            seen);
    }
  }
  if (run.early_inst < 0) return;
  const int i = run.early_inst;
  check(run.early_accepted, "%s: CAPTURE right after done refused", tag.c_str());
  if (!run.early_accepted) return;
  if (run.early_valid) {
    check(run.early_word == seed[i] || run.early_word == p.captured[i],
          "%s inst %d: CAPTURE as RA_STATUS.valid rose took %s, neither the applied %s nor the merged %s",
          tag.c_str(), i, text_of(run.early_word).c_str(), text_of(seed[i]).c_str(), text_of(p.captured[i]).c_str());
  } else {
    check(run.early_word == seed[i], "%s inst %d: CAPTURE during the search took %s, applied word %s", tag.c_str(), i,
          text_of(run.early_word).c_str(), text_of(seed[i]).c_str());
  }
}

uint32_t search_bound_of(Harness& h, uint32_t sel) {
  uint32_t bound = 0;
  for (int i = 0; i < h.num_inst(); ++i)
    if ((sel >> i) & 1u) bound = std::max(bound, ra_shape_of(h.shape(i)).search_bound());
  return bound;
}

// Slack between the seal of the analysis and the done cycle, plus the APB read of
// RA_STATUS that observes the valid bit
constexpr uint32_t kValidSlack = 16;

// i_por_n alone clears the applied repair, the power-on load of the blank array follows
void power_on_reset(Bench& bench) {
  bench.h->set_por_n(false);
  bench.h->clock(4);
  bench.h->set_por_n(true);
  bench.applied.assign(bench.h->num_inst(), RepairWord{});
  bench.h->clock(4);
  bench.wait_fuse_idle();
  bench.check_applied("after i_por_n");
}

// RANDOM FAULT MAPS WITH THE TEST PASS ONLY
// Each batch runs a clean reference pass, then maps in pairs on one harness. After
// every map the captured words are applied with UPDATE, so the second map of a pair
// runs seeded with the repair of the first. i_por_n clears the repair between pairs.
struct Tally {
  std::map<std::string, int> verdicts;
  uint64_t max_valid_delay = 0;
  uint64_t searching_reads = 0;
  int early_captures = 0;  // CAPTUREs that met no valid analysis
  int maps = 0;
};

void ra_batch(uint64_t seed, int maps, Tally& tally, bool builtin_set) {
  Bench bench(seed, 4000000);
  Harness& h = *bench.h;
  Random random(seed * 7919 + 17);
  // The built-in set leaves out instances 0 and 7, whose address decoder pass alone
  // takes 2^18 and 2^19 slots
  const uint32_t all = builtin_set ? h.all_inst_mask() & ~0x81u : h.all_inst_mask();
  const uint32_t mode = builtin_set ? kModeBuiltinSet : kModeMarchCm;
  const uint64_t limit = builtin_set ? 600000 : 200000;

  // Clean pass for RUN_CYCLES and the clean verdicts
  bench.arm(limit + 100000);
  std::vector<MemModel> copies = bench.snapshot();
  PassPrediction clean = predict_pass(h, copies, mode, all, bench.applied);
  PassRun reference = run_pass(bench, mode, all, limit);
  check(!reference.refused && !reference.timeout, "clean pass refused or timed out");
  if (reference.refused || reference.timeout) return;
  const RaReadout clean_ra = read_ra(bench, Master::kApb);
  for (uint32_t inst : {0u, 1u, static_cast<uint32_t>(h.num_inst()), 31u}) {
    for (uint32_t w = 0; w < 4; ++w) expect_read_refused(h, kRepairWord + 4 * inst + w);
  }
  check_pass(bench, clean, bench.applied, clean_ra.verdict_lo, "clean");
  check_words(bench, clean, bench.applied, clean_ra, "clean");

  for (int m = 0; m < maps; ++m) {
    const std::string tag = "seed " + std::to_string(seed) + " map " + std::to_string(m);
    const Master via = (m % 3 == 1) ? Master::kTap : Master::kApb;
    bench.arm(limit + 400000);
    if (m > 0 && m % 2 == 0) power_on_reset(bench);
    bench.clear_faults();
    const FaultMap map = random_map(h, random);
    bench.add_faults(map);
    const uint32_t sel = (m % 3 == 2) ? (all & static_cast<uint32_t>(random.next() | 1u)) : all;
    copies = bench.snapshot();
    const std::vector<RepairWord> seed_words = bench.applied;
    const PassPrediction p = predict_pass(h, copies, mode, sel, seed_words);
    int watch = 0;
    for (int i = 0; i < h.num_inst(); ++i)
      if (p.verdict[i] == RaVerdict::kRepairable && ra_shape_of(h.shape(i)).store_cells() > 0) watch = i;

    const size_t changes = bench.changes.size();
    PassRun run = run_pass(bench, mode, sel, limit, watch);
    tally.searching_reads += run.searching_reads;
    tally.early_captures += run.early_accepted && !run.early_valid ? 1 : 0;
    check(!run.refused && !run.timeout, "%s: START refused or run timed out", tag.c_str());
    if (run.refused || run.timeout) return;
    check(run.ra_valid_cycle != 0, "%s: STATUS.ra_valid never rose", tag.c_str());
    if (sel == all) {
      check(run.run_cycles == reference.run_cycles, "%s: RUN_CYCLES %u, clean pass %u", tag.c_str(),
            run.run_cycles, reference.run_cycles);
    }
    const uint64_t delay = run.ra_valid_cycle > run.done_cycle ? run.ra_valid_cycle - run.done_cycle : 0;
    tally.max_valid_delay = std::max(tally.max_valid_delay, delay);
    check(delay <= search_bound_of(h, sel) + kValidSlack,
          "%s: RA_STATUS.valid %llu cycles after done, bound %u", tag.c_str(), (unsigned long long)delay,
          search_bound_of(h, sel) + kValidSlack);
    check(run.inst_fail == p.outcome.inst_fail, "%s: INST_FAIL 0x%x, model 0x%x", tag.c_str(), run.inst_fail,
          p.outcome.inst_fail);
    check(((run.status & kStFail) != 0) == (p.outcome.inst_fail != 0), "%s: STATUS.fail %d", tag.c_str(),
          (run.status & kStFail) != 0);
    for (int i = 0; i < h.num_inst(); ++i) {
      check(run.fail_count[i] == p.outcome.fail_count[i], "%s inst %d: FAIL_COUNT %u, model %u", tag.c_str(),
            i, run.fail_count[i], p.outcome.fail_count[i]);
    }

    const RaReadout ra = read_ra(bench, via);
    check(bench.changes.size() == changes, "%s: o_mem_repair changed during a run without retest",
        tag.c_str());
    check(ra.ra_status == kRaValid, "%s: RA_STATUS 0x%x via %s, expected valid only", tag.c_str(),
          ra.ra_status, master_name(via));
    check((run.status & kStRaValid) != 0, "%s: STATUS.ra_valid clear after the search", tag.c_str());
    for (int i = 0; i < h.num_inst(); ++i) {
      check(verdict_field(ra.retest_lo, i) == 3, "%s inst %d: RETEST_VERDICT %u without a retest pass",
            tag.c_str(), i, verdict_field(ra.retest_lo, i));
    }
    check_pass(bench, p, seed_words, ra.verdict_lo, tag + " " + master_name(via));
    check_words(bench, p, seed_words, ra, tag + " " + master_name(via));
    check_early(run, p, seed_words, h.num_inst(), tag);
    check_fields_past(ra, h.num_inst(), tag);
    for (int i = 0; i < h.num_inst(); ++i) {
      if ((sel >> i) & 1u) tally.verdicts[ra_verdict_name(p.verdict[i])]++;
    }

    // CAPTURE and UPDATE apply what was read
    const std::vector<RepairWord> segments = ra.word;
    check(bench.apb_write_at(kChainCtrl, kCapture) != 0, "%s: CAPTURE refused", tag.c_str());
    bench.wait_chain_idle();
    const uint32_t chain = bench.rd(kChainStatus);
    check(chain == (kChainCaptured | kChainValid), "%s: CHAIN_STATUS 0x%x after CAPTURE, expected captured and valid",
          tag.c_str(), chain);
    bench.update(segments, tag, via);
    check(bench.rd(kChainStatus) == kChainValid, "%s: CHAIN_STATUS 0x%x after UPDATE, expected valid only", tag.c_str(),
          bench.rd(kChainStatus));
    tally.maps++;
  }
}

void test_ra_maps(uint64_t first_seed, int batches, int maps) {
  Tally tally;
  for (int b = 0; b < batches; ++b) ra_batch(first_seed + b, maps, tally, false);
  std::string text;
  for (const auto& entry : tally.verdicts) text += " " + entry.first + " " + std::to_string(entry.second);
  note("%d maps, instance verdicts:%s, RA_STATUS.valid at most %llu cycles after done, "
       "%llu reads saw searching, %d CAPTUREs during the search",
       tally.maps, text.c_str(), (unsigned long long)tally.max_valid_delay,
       (unsigned long long)tally.searching_reads, tally.early_captures);
}

// START while the search of the previous run still runs: accepted, the old search is
// dropped and the new run's results follow its own map
void test_start_during_search() {
  Bench bench(131, 3000000);
  Harness& h = *bench.h;
  Random random(131);
  const int n = h.num_inst();
  const uint32_t sel = quick_sel(h);

  // Scattered cells fill the stores of the instances with four spare rows and two columns
  FaultMap first;
  first.faults.resize(n);
  for (int i = 0; i < n; ++i) first.faults[i] = random_faults(h.shape(i), random, 3);
  bench.add_faults(first);
  bench.wr(kInstSel, sel);
  bench.wr(kMode, kModeMarchCm);
  check(bench.apb_write_at(kCtrl, kStart) != 0, "first START refused");
  h.clock(2);
  check(wait_run_end(h, 300000), "first run timed out");

  // A new map and its prediction, in zero simulated time
  bench.clear_faults();
  FaultMap second = random_map(h, random);
  bench.add_faults(second);
  std::vector<MemModel> copies = bench.snapshot();
  const PassPrediction p = predict_pass(h, copies, kModeMarchCm, sel, bench.applied);

  const uint32_t ra_status = bench.rd(kRaStatus);
  check(ra_status == kRaSearching, "RA_STATUS 0x%x right after done, the case needs a running search",
      ra_status);
  const uint64_t accepted = bench.apb_write_at(kCtrl, kStart);
  check(accepted != 0, "START refused while the search runs");
  if (!accepted) return;
  h.clock(2);
  check(!(bench.rd(kRaStatus) & kRaValid), "RA_STATUS.valid set after START");
  check(wait_run_end(h, 300000), "second run timed out");
  for (int k = 0; k < 200 && !(bench.rd(kRaStatus) & kRaValid); ++k) h.clock(4);
  const RaReadout ra = read_ra(bench, Master::kApb);
  check(ra.ra_status == kRaValid, "RA_STATUS 0x%x after the second run", ra.ra_status);
  check_pass(bench, p, bench.applied, ra.verdict_lo, "second run");
  check_words(bench, p, bench.applied, ra, "second run");
}

void test_ra_builtin_set() {
  Tally tally;
  ra_batch(501, 1, tally, true);
  note("built-in set, RA_STATUS.valid at most %llu cycles after done",
      (unsigned long long)tally.max_valid_delay);
}

// CHAIN
// A bench with a fault map analyzed, so that CAPTURE has words to load
struct Analyzed {
  PassPrediction p;
  std::vector<RepairWord> seed;
};

Analyzed analyze_map(Bench& bench, Random& random, uint32_t mode = kModeMarchCm) {
  Harness& h = *bench.h;
  Analyzed a;
  bench.clear_faults();
  FaultMap map;
  map.faults.resize(h.num_inst());
  for (int i = 0; i < h.num_inst(); ++i) map.faults[i] = random_faults(h.shape(i), random, 1);
  bench.add_faults(map);
  std::vector<MemModel> copies = bench.snapshot();
  a.seed = bench.applied;
  a.p = predict_pass(h, copies, mode, h.all_inst_mask(), a.seed);
  const PassRun run = run_pass(bench, mode, h.all_inst_mask(), 300000);
  check(!run.refused && !run.timeout && run.ra_valid_cycle != 0, "analysis pass did not complete");
  return a;
}

void test_chain_commands() {
  Bench bench(201, 3000000);
  Harness& h = *bench.h;
  Random random(201);
  const int n = h.num_inst();
  const uint32_t rotation = static_cast<uint32_t>(chain::rotation_shifts(chain_length(h)));
  const uint32_t shift_limit = static_cast<uint32_t>(chain::rotation_busy(chain_length(h)));

  // After reset the content is not valid, so UPDATE is refused. CAPTURE is accepted
  // without valid analysis and every instance takes its applied word.
  check(bench.rd(kRaStatus) == 0, "RA_STATUS not 0 after reset");
  check(bench.rd(kChainStatus) == 0, "CHAIN_STATUS not 0 after reset");
  check(bench.refused(kChainCtrl, kChainUpdate), "UPDATE accepted while CHAIN_STATUS.valid is 0");
  check(bench.rd(kChainStatus) == 0, "CHAIN_STATUS changed by a refused UPDATE");
  check(bench.apb_write_at(kChainCtrl, kCapture) != 0, "CAPTURE refused while RA_STATUS.valid is 0");
  bench.wait_chain_idle();
  check(bench.rd(kChainStatus) == (kChainCaptured | kChainValid), "CHAIN_STATUS 0x%x after CAPTURE without analysis",
        bench.rd(kChainStatus));
  for (int i = 0; i < n; ++i) {
    const RepairWord window = bench.shift_window(static_cast<uint32_t>(i));
    check(window == bench.applied[i], "segment %d after CAPTURE without analysis %s, applied %s", i,
          text_of(window).c_str(), text_of(bench.applied[i]).c_str());
  }
  bench.update(bench.applied, "UPDATE after CAPTURE without analysis");
  const uint32_t idle_status = kChainValid | kChainWindow;
  check(bench.rd(kChainStatus) == idle_status, "CHAIN_STATUS 0x%x after UPDATE", bench.rd(kChainStatus));

  Analyzed a = analyze_map(bench, random);
  check(bench.rd(kChainStatus) == idle_status, "CHAIN_STATUS changed by the run");

  // Two or more command bits are refused, none set is accepted and does nothing
  for (uint32_t bits : {0x3u, 0x5u, 0x6u, 0x9u, 0xAu, 0xCu, 0x7u, 0xFu}) {
    check(bench.refused(kChainCtrl, bits), "CHAIN_CTRL 0x%x accepted", bits);
  }
  const size_t changes = bench.changes.size();
  bench.wr(kChainCtrl, 0);
  h.clock(10);
  check(bench.rd(kChainStatus) == idle_status, "CHAIN_CTRL 0 did something");
  check(bench.changes.size() == changes, "o_mem_repair changed on refused or empty commands");

  // CAPTURE loads merged words of clean and repairable instances, the applied word otherwise
  const uint64_t capture_at = bench.apb_write_at(kChainCtrl, kCapture);
  check(capture_at != 0, "CAPTURE refused");
  const uint64_t capture_idle = bench.wait_chain_idle();
  check(capture_idle - capture_at <= chain::kCaptureBusy + 4, "CAPTURE busy until %llu cycles after the write",
        (unsigned long long)(capture_idle - capture_at));
  check(bench.rd(kChainStatus) == (kChainCaptured | kChainValid), "CHAIN_STATUS after CAPTURE not captured and valid");

  // SHIFT of every instance, with the busy time measured by back-to-back APB polls
  uint64_t longest = 0;
  uint64_t shortest = ~0ull;
  for (int i = 0; i < n; ++i) {
    bench.wr(kChainInst, static_cast<uint32_t>(i));
    check(!(bench.rd(kChainStatus) & kChainWindow), "window bit set after a CHAIN_INST write");
    const uint64_t accepted = bench.apb_write_at(kChainCtrl, kChainShift);
    check(accepted != 0, "SHIFT of instance %d refused", i);
    // Refusals while the chain is busy
    if (i == 0) {
      for (uint32_t command : {kCapture, kChainShift, kChainUpdate, kChainReplace})
        check(bench.refused(kChainCtrl, command), "chain command 0x%x accepted during SHIFT", command);
      check(bench.refused(kChainInst, 3), "CHAIN_INST write accepted during SHIFT");
      for (uint32_t w = 0; w < 3; ++w)
        check(bench.refused(kChainWord + w, 0x1234), "CHAIN_WORD%u write accepted during SHIFT", w);
      check(bench.refused(kCtrl, kStart), "START accepted while the chain is busy");
      check(bench.rd(kChainInst) == static_cast<uint32_t>(i), "CHAIN_INST changed by a refused write");
    }
    const uint64_t idle = bench.wait_chain_idle();
    longest = std::max(longest, idle - accepted);
    shortest = std::min(shortest, idle - accepted);
    check(bench.rd(kChainStatus) == (kChainCaptured | kChainWindow | kChainValid),
          "CHAIN_STATUS after SHIFT of %d not captured+window+valid", i);
    std::array<uint32_t, 3> words{};
    for (uint32_t w = 0; w < 3; ++w) words[w] = bench.rd(kChainWord + w);
    const RepairWord window = word_from(words);
    check(window == a.p.captured[i], "SHIFT window of instance %d %s, captured %s", i,
          text_of(window).c_str(), text_of(a.p.captured[i]).c_str());
  }
  // The polls end at most a few cycles after busy falls
  check(longest <= shift_limit + 6, "SHIFT busy up to %llu cycles, limit %u", (unsigned long long)longest,
        shift_limit);
  check(shortest >= rotation, "SHIFT busy only %llu cycles, a rotation is %u shifts", (unsigned long long)shortest,
        rotation);
  note("SHIFT from the accepting APB write to the first idle poll: %llu to %llu cycles (limit %u)",
       (unsigned long long)shortest, (unsigned long long)longest, shift_limit);

  // SHIFT with CHAIN_INST past the instances changes neither window nor segment
  const std::array<uint32_t, 3> before = {bench.rd(kChainWord), bench.rd(kChainWord + 1),
      bench.rd(kChainWord + 2)};
  for (uint32_t inst : {static_cast<uint32_t>(n), 31u}) {
    bench.wr(kChainInst, inst);
    bench.chain(kChainShift);
    check(!(bench.rd(kChainStatus) & kChainWindow), "window bit set after SHIFT of instance %u", inst);
    for (uint32_t w = 0; w < 3; ++w)
      check(bench.rd(kChainWord + w) == before[w], "window word %u changed by SHIFT of instance %u", w, inst);
    bench.chain(kChainReplace);
  }

  // REPLACE one segment with a legal word, the window stays as written
  const int target = static_cast<int>(random.below(static_cast<uint32_t>(n)));
  RepairWord replacement = random_word(h.shape(target), random);
  if (replacement == a.p.captured[target]) replacement.rows[0] = {true, 1};
  std::vector<RepairWord> segments = a.p.captured;
  segments[target] = replacement;
  bench.wr(kChainInst, static_cast<uint32_t>(target));
  const auto replacement_words = words_of(replacement);
  for (uint32_t w = 0; w < 3; ++w) bench.wr(kChainWord + w, replacement_words[w]);
  check(!(bench.rd(kChainStatus) & kChainWindow), "window bit set after window writes");
  const uint64_t replace_at = bench.apb_write_at(kChainCtrl, kChainReplace);
  check(replace_at != 0, "REPLACE refused");
  const uint64_t replace_idle = bench.wait_chain_idle();
  check(replace_idle - replace_at <= shift_limit + 6, "REPLACE busy %llu cycles, limit %u",
        (unsigned long long)(replace_idle - replace_at), shift_limit);
  check(bench.rd(kChainStatus) == (kChainCaptured | kChainWindow | kChainValid),
      "CHAIN_STATUS after REPLACE not captured+window+valid");
  for (uint32_t w = 0; w < 3; ++w)
    check(bench.rd(kChainWord + w) == replacement_words[w], "REPLACE changed window word %u", w);

  // Every segment after REPLACE
  for (int i = 0; i < n; ++i) {
    const RepairWord window = bench.shift_window(static_cast<uint32_t>(i));
    check(window == segments[i], "segment %d after REPLACE of %d: %s, expected %s", i, target,
          text_of(window).c_str(), text_of(segments[i]).c_str());
  }

  // CAPTURE clears the window bit
  check(bench.rd(kChainStatus) & kChainWindow, "window bit clear after SHIFT");
  bench.chain(kCapture);
  check(bench.rd(kChainStatus) == (kChainCaptured | kChainValid), "CAPTURE left the window bit set");
  bench.replace(static_cast<uint32_t>(target), replacement);

  // UPDATE applies every segment in one cycle
  bench.update(segments, "UPDATE after REPLACE");
  check(bench.rd(kChainStatus) == (kChainWindow | kChainValid), "CHAIN_STATUS after UPDATE 0x%x, expected window and "
        "valid", bench.rd(kChainStatus));

  // Chain commands refused while a run is busy
  bench.wr(kInstSel, h.all_inst_mask());
  bench.wr(kMode, kModeMarchCm);
  check(bench.apb_write_at(kCtrl, kStart) != 0, "START refused");
  const size_t changes_run = bench.changes.size();
  for (uint32_t command : {kCapture, kChainShift, kChainUpdate, kChainReplace})
    check(bench.refused(kChainCtrl, command), "chain command 0x%x accepted while a run is busy", command);
  check(h.busy(), "run ended before the refusals were checked");
  check(bench.rd(kChainStatus) == (kChainWindow | kChainValid), "CHAIN_STATUS changed by refused commands in a run");

  // Window and CHAIN_INST writes are performed during a run and clear the window bit
  bench.wr(kChainInst, 5);
  bench.wr(kChainWord, 0xABCD1234u);
  check(bench.rd(kChainInst) == 5 && bench.rd(kChainWord) == 0xABCD1234u,
      "window writes in a run not performed");
  check(bench.rd(kChainStatus) == kChainValid, "CHAIN_STATUS 0x%x after window writes in a run",
      bench.rd(kChainStatus));
  check(h.busy(), "run ended before the window writes were checked");
  bench.wr(kCtrl, kAbort);
  wait_run_end(h, 200000);
  check(bench.changes.size() == changes_run, "o_mem_repair changed during the run");
  bench.check_applied("after the run");
  if (!bench.update_offsets.empty()) {
    note("UPDATE changed o_mem_repair %lld cycles after the APB write ended",
         (long long)*bench.update_offsets.begin());
  }
}

// A core reset during SHIFT loses the segments and keeps the applied repair
void test_chain_core_reset() {
  Bench bench(202, 3000000);
  Harness& h = *bench.h;
  Random random(202);
  const int n = h.num_inst();
  Analyzed a = analyze_map(bench, random);
  bench.chain(kCapture);
  bench.update(a.p.captured, "first UPDATE");

  // CAPTURE again and REPLACE one segment, so the segments differ from the applied words
  bench.chain(kCapture);
  const int target = n - 1;
  RepairWord replacement = random_word(h.shape(target), random);
  replacement.rows[0] = {true, 2};
  bench.replace(static_cast<uint32_t>(target), replacement);
  bench.wr(kChainInst, 2);

  const size_t changes = bench.changes.size();
  const uint64_t accepted = bench.apb_write_at(kChainCtrl, kChainShift);
  check(accepted != 0, "SHIFT refused");
  h.clock(300);
  h.set_rst_n(false);
  h.clock(5);
  bench.check_applied("in core reset during SHIFT");
  check(h.repair_valid(), "o_repair_valid low in core reset");
  h.set_rst_n(true);
  h.clock(1000);
  check(bench.changes.size() == changes, "o_mem_repair changed across the core reset");
  bench.check_applied("after core reset");
  check(bench.rd(kChainStatus) == 0, "CHAIN_STATUS not 0 after core reset");
  check(bench.rd(kRaStatus) == 0, "RA_STATUS not 0 after core reset");
  check(bench.refused(kChainCtrl, kChainUpdate), "UPDATE accepted after core reset");
  for (int i = 0; i < n; ++i) {
    const RepairWord window = bench.shift_window(static_cast<uint32_t>(i));
    check(window == RepairWord{}, "segment %d after core reset %s, expected 0", i, text_of(window).c_str());
  }
  check(bench.refused(kChainCtrl, kChainUpdate), "UPDATE accepted after SHIFTs that followed a core reset");
  check(bench.changes.size() == changes, "o_mem_repair changed by SHIFTs after the core reset");

  // CAPTURE without valid analysis rebuilds the chain from the applied words
  check(bench.apb_write_at(kChainCtrl, kCapture) != 0, "CAPTURE after core reset refused");
  bench.wait_chain_idle();
  check(bench.rd(kChainStatus) == (kChainCaptured | kChainValid), "CHAIN_STATUS 0x%x after CAPTURE",
        bench.rd(kChainStatus));
  for (int i = 0; i < n; ++i) {
    const RepairWord window = bench.shift_window(static_cast<uint32_t>(i));
    check(window == bench.applied[i], "segment %d after CAPTURE %s, applied %s", i, text_of(window).c_str(),
          text_of(bench.applied[i]).c_str());
  }
  bench.update(bench.applied, "UPDATE after the core reset and CAPTURE");
  check(bench.changes.size() == changes, "o_mem_repair changed by the UPDATE of the applied words");
}

// A TAP reset alone during a chain command disturbs nothing in the core
void test_chain_tap_reset() {
  Bench bench(203, 3000000);
  Harness& h = *bench.h;
  Random random(203);
  const int n = h.num_inst();
  Analyzed a = analyze_map(bench, random);
  bench.chain(kCapture);

  // SHIFT started over APB, i_trst_n pulsed while it runs
  bench.wr(kChainInst, 1);
  const uint64_t accepted = bench.apb_write_at(kChainCtrl, kChainShift);
  check(accepted != 0, "SHIFT refused");
  h.clock(200);
  h.set_trst_n(false);
  h.clock(30);
  h.set_trst_n(true);
  const uint64_t idle = bench.wait_chain_idle();
  check(idle - accepted <= chain::rotation_busy(chain_length(h)) + 6, "SHIFT took %llu cycles",
        (unsigned long long)(idle - accepted));
  check(bench.rd(kChainStatus) == (kChainCaptured | kChainWindow | kChainValid), "CHAIN_STATUS after SHIFT with a TAP reset");
  std::array<uint32_t, 3> words{};
  for (uint32_t w = 0; w < 3; ++w) words[w] = bench.rd(kChainWord + w);
  check(word_from(words) == a.p.captured[1], "window after SHIFT with a TAP reset %s, expected %s",
        text_of(word_from(words)).c_str(), text_of(a.p.captured[1]).c_str());
  h.tap().reset_tms();

  // SHIFT launched over TAP, then i_trst_n right after Update-DR
  bench.wr(kChainInst, 4, Master::kTap);
  h.tap().launch(true, kChainCtrl, kChainShift);
  h.set_trst_n(false);
  h.clock(20);
  h.set_trst_n(true);
  h.clock(20);
  h.tap().reset_tms();
  const uint64_t first = h.tap().poll();
  const RegResult response = TapBfm::decode(first);
  check(!response.done && response.met_reset,
        "first REGACC capture after the TAP reset: done %d met_reset %d", response.done,
        response.met_reset);
  bench.wait_chain_idle();
  const uint32_t chain = bench.rd(kChainStatus);
  for (uint32_t w = 0; w < 3; ++w) words[w] = bench.rd(kChainWord + w);
  if (chain & kChainWindow) {
    check(word_from(words) == a.p.captured[4], "window after the interrupted TAP SHIFT %s, expected %s",
          text_of(word_from(words)).c_str(), text_of(a.p.captured[4]).c_str());
    note("the SHIFT launched before the TAP reset was performed");
  } else {
    check(word_from(words) == a.p.captured[1], "window changed by a SHIFT that was not performed");
    note("the SHIFT launched before the TAP reset was not performed");
  }

  // The chain still holds the captured words, and TAP access works again
  for (int i = 0; i < n; ++i) {
    const RepairWord window = bench.shift_window(static_cast<uint32_t>(i),
        (i % 2) ? Master::kTap : Master::kApb);
    check(window == a.p.captured[i], "segment %d after the TAP resets %s, expected %s", i,
          text_of(window).c_str(), text_of(a.p.captured[i]).c_str());
  }
  bench.update(a.p.captured, "UPDATE over TAP after the TAP resets", Master::kTap);
}

// Chain commands refused while the power-on load runs
void test_chain_fuse_busy() {
  Bench bench(204, 3000000);
  Harness& h = *bench.h;
  Random random(204);
  Analyzed a = analyze_map(bench, random);
  bench.chain(kCapture);
  bench.update(a.p.captured, "UPDATE before i_por_n");

  h.set_por_n(false);
  h.clock(3);
  for (int i = 0; i < h.num_inst(); ++i)
    check(h.mem_port(i).repair == RepairWord{}, "o_mem_repair[%d] not 0 in power-on reset", i);
  check(!h.repair_valid(), "o_repair_valid high in power-on reset");
  h.set_por_n(true);
  bench.applied.assign(h.num_inst(), RepairWord{});
  // First cycle after the release: the load starts, chain commands are refused
  const size_t index = h.apb().post({true, kChainCtrl, kChainUpdate});
  h.apb().wait_idle();
  const ApbBfm::Transfer transfer = h.apb().results()[index];
  check(transfer.done && transfer.slverr, "UPDATE in the first cycle after i_por_n not refused");
  uint32_t status = bench.rd(kStatus);
  if (status & kStFuseBusy) {
    for (uint32_t command : {kCapture, kChainShift, kChainUpdate, kChainReplace})
      check(bench.refused(kChainCtrl, command), "chain command 0x%x accepted during the power-on load",
          command);
    status = bench.rd(kStatus);
    check(status & kStFuseBusy, "power-on load ended before the refusals were checked");
  } else {
    check(false, "STATUS.fuse_busy clear right after i_por_n, STATUS 0x%08x", status);
  }
  bench.wait_fuse_idle();
  h.clock(10);
  bench.check_applied("after the power-on load of a blank array");
  check(bench.rd(kStatus) & kStRepairValid, "STATUS.repair_valid clear after the blank load");
}

// RETEST
// MODE.retest = 1: test pass, analysis, CAPTURE and UPDATE, retest pass seeded with
// the words just applied
RetestPrediction predict_retest(Bench& bench, uint32_t mode, uint32_t sel,
    const std::vector<uint64_t>& program = {}) {
  return cmb::test::predict_retest(*bench.h, make_config(*bench.h, mode, sel, program), bench.applied);
}

void check_retest_run(Bench& bench, const RetestPrediction& r, uint32_t mode, uint32_t sel, Master via,
                      const std::string& tag) {
  Harness& h = *bench.h;
  const size_t changes = bench.changes.size();
  const uint64_t rises = bench.done_rises;
  const PassRun run = run_pass(bench, mode | kModeRetest, sel, 600000);
  check(!run.refused && !run.timeout, "%s: retest run refused or timed out", tag.c_str());
  if (run.refused || run.timeout) return;
  check(bench.done_rises - rises == 1, "%s: o_done rose %llu times", tag.c_str(),
        (unsigned long long)(bench.done_rises - rises));
  check(run.ra_valid_cycle != 0, "%s: STATUS.ra_valid never rose after the retest pass", tag.c_str());

  // The repair was applied once, all instances together, within the run
  uint32_t differ = 0;
  for (int i = 0; i < h.num_inst(); ++i)
    if (!(r.test.captured[i] == r.seed[i])) differ |= 1u << i;
  const size_t seen = bench.changes.size() - changes;
  if (differ) {
    check(seen == 1, "%s: o_mem_repair changed in %zu cycles, expected one", tag.c_str(), seen);
    if (seen >= 1) {
      check(bench.changes[changes].second == differ, "%s: instances 0x%02x changed, expected 0x%02x",
            tag.c_str(), bench.changes[changes].second, differ);
      check(bench.changes[changes].first > run.start_cycle && bench.changes[changes].first < run.done_cycle,
            "%s: repair applied outside the run", tag.c_str());
    }
  } else {
    check(seen == 0, "%s: o_mem_repair changed without a new repair", tag.c_str());
  }
  bench.applied = r.test.captured;
  bench.check_applied(tag + " after the retest run");

  // Results describe the retest pass
  check(run.inst_fail == r.retest.outcome.inst_fail, "%s: INST_FAIL 0x%x, retest model 0x%x", tag.c_str(),
        run.inst_fail, r.retest.outcome.inst_fail);
  check(((run.status & kStFail) != 0) == (r.retest.outcome.inst_fail != 0), "%s: STATUS.fail %d", tag.c_str(),
        (run.status & kStFail) != 0);
  check((run.status & kStDone) && !(run.status & kStBusy), "%s: STATUS 0x%08x after the run", tag.c_str(),
        run.status);
  for (int i = 0; i < h.num_inst(); ++i) {
    check(run.fail_count[i] == r.retest.outcome.fail_count[i], "%s inst %d: FAIL_COUNT %u, retest model %u",
          tag.c_str(), i, run.fail_count[i], r.retest.outcome.fail_count[i]);
  }

  const RaReadout ra = read_ra(bench, via);
  check(ra.ra_status == (kRaValid | kRaRetest), "%s: RA_STATUS 0x%x, expected valid and retest", tag.c_str(),
        ra.ra_status);
  check_pass(bench, r.test, r.seed, ra.verdict_lo, tag + " test pass");
  check_pass(bench, r.retest, r.test.captured, ra.retest_lo, tag + " retest pass");
  check_words(bench, r.retest, r.test.captured, ra, tag + " retest pass");
  check_fields_past(ra, h.num_inst(), tag);
  check(ra.chain_status == kChainValid, "%s: CHAIN_STATUS 0x%x after the retest run, expected valid only", tag.c_str(),
        ra.chain_status);
}

void test_retest_maps(uint64_t first_seed, int batches, int maps) {
  std::map<std::string, int> pairs;
  for (int b = 0; b < batches; ++b) {
    const uint64_t seed = first_seed + b;
    Bench bench(seed, 6000000);
    Harness& h = *bench.h;
    Random random(seed * 31 + 5);
    for (int m = 0; m < maps; ++m) {
      const std::string tag = "seed " + std::to_string(seed) + " map " + std::to_string(m);
      bench.arm(1500000);
      if (m > 0) power_on_reset(bench);
      bench.clear_faults();
      FaultMap map;
      map.faults.resize(h.num_inst());
      for (int i = 0; i < h.num_inst(); ++i) {
        // Mostly repairable maps, so the retest pass has a repair to check
        const int scenario = random.chance(70) ? 1 : static_cast<int>(random.below(4));
        map.faults[i] = random_faults(h.shape(i), random, scenario);
      }
      bench.add_faults(map);
      const uint32_t sel = (m % 3 == 2) ? (h.all_inst_mask() & static_cast<uint32_t>(random.next() | 1u))
                                        : h.all_inst_mask();
      const RetestPrediction r = predict_retest(bench, kModeMarchCm, sel);
      for (int i = 0; i < h.num_inst(); ++i) {
        if (!((sel >> i) & 1u)) continue;
        pairs[std::string(ra_verdict_name(r.test.verdict[i])) + "/" + ra_verdict_name(r.retest.verdict[i])]++;
        if (r.test.verdict[i] == RaVerdict::kRepairable) {
          check(r.retest.verdict[i] == RaVerdict::kClean,
                "%s inst %d: model retest verdict %s after a repair", tag.c_str(), i,
                ra_verdict_name(r.retest.verdict[i]));
        }
      }
      check_retest_run(bench, r, kModeMarchCm, sel, (m % 2) ? Master::kTap : Master::kApb, tag);
    }
  }
  std::string text;
  for (const auto& entry : pairs) text += " " + entry.first + " " + std::to_string(entry.second);
  note("test/retest verdicts:%s", text.c_str());
}

// A fault in the spare that the test pass allocated makes the retest unrepairable
void test_retest_faulty_spare() {
  Bench bench(301, 6000000);
  Harness& h = *bench.h;
  Random random(301);
  const int n = h.num_inst();
  const uint32_t sel = quick_sel(h);

  // One row line on instances with spare rows, one column line on those with columns only
  FaultMap map;
  map.faults.resize(n);
  for (int i = 0; i < n; ++i) {
    const InstShape& s = h.shape(i);
    const uint32_t width = std::min<uint32_t>(s.width, 144);
    if (s.spare_rows > 0) {
      const uint32_t row = random.below(s.rows);
      for (uint32_t b = 0; b < 3 && b < width; ++b) {
        map.faults[i].push_back("<x/1> " + std::to_string(s.pack(0, row, b % s.colmux)) + ":" +
                                std::to_string((b * 7 + 1) % width));
      }
    } else {
      const uint32_t bit = random.below(width);
      for (uint32_t k = 0; k < 3; ++k)
        map.faults[i].push_back("<x/0> " + std::to_string(s.pack(0, random.below(s.rows), 0)) + ":" +
                                std::to_string(bit));
    }
  }
  bench.add_faults(map);
  std::vector<MemModel> copies = bench.snapshot();
  const PassPrediction first = predict_pass(h, copies, kModeMarchCm, sel, bench.applied);

  // Faults in the allocated spare cells of the even instances
  uint32_t spoiled = 0;
  for (int i = 0; i < n; i += 2) {
    const InstShape& s = h.shape(i);
    if (first.verdict[i] != RaVerdict::kRepairable) continue;
    const RepairWord& w = first.word[i];
    if (w.rows[0].en) {
      h.mem(i).add_fault("<x/1> R0." + std::to_string(random.below(s.colmux)) + ":" +
                         std::to_string(random.below(std::min<uint32_t>(s.width, 144))));
      spoiled |= 1u << i;
    } else if (w.cols[0].en) {
      h.mem(i).add_fault("<x/0> C0@" + std::to_string(s.pack(0, random.below(s.rows),
          random.below(s.colmux))));
      spoiled |= 1u << i;
    }
  }
  check(spoiled != 0, "no spare was allocated to spoil");
  const RetestPrediction r = predict_retest(bench, kModeMarchCm, sel);
  for (int i = 0; i < n; ++i) {
    if ((spoiled >> i) & 1u) {
      check(r.retest.verdict[i] == RaVerdict::kUnrepairable,
            "inst %d: model retest verdict %s with a faulty spare", i, ra_verdict_name(r.retest.verdict[i]));
    }
  }
  check_retest_run(bench, r, kModeMarchCm, sel, Master::kApb, "faulty spare");
  note("faulty spares on instances 0x%02x", spoiled);

  // A later run without retest clears RA_STATUS[2] and the retest verdicts, and the
  // faulty spares, now seeded, keep those instances unrepairable
  copies = bench.snapshot();
  const PassPrediction after = predict_pass(h, copies, kModeMarchCm, sel, bench.applied);
  const PassRun run = run_pass(bench, kModeMarchCm, sel, 300000);
  check(!run.refused && !run.timeout && run.ra_valid_cycle != 0, "pass after the retest run failed");
  const RaReadout ra = read_ra(bench, Master::kApb);
  check(ra.ra_status == kRaValid, "RA_STATUS 0x%x after a run without retest", ra.ra_status);
  check_pass(bench, after, bench.applied, ra.verdict_lo, "pass after retest");
  check_words(bench, after, bench.applied, ra, "pass after retest");
  for (int i = 0; i < n; ++i) {
    check(verdict_field(ra.retest_lo, i) == 3, "inst %d: RETEST_VERDICT %u after a run without retest", i,
          verdict_field(ra.retest_lo, i));
    if ((spoiled >> i) & 1u) {
      check(after.verdict[i] == RaVerdict::kUnrepairable,
            "inst %d: model verdict %s on a seeded faulty spare", i, ra_verdict_name(after.verdict[i]));
    }
  }
}

// Garbage memory: every read fails, the verdict is unrepairable, the word the seed
void test_garbage() {
  Bench bench(302, 6000000);
  Harness& h = *bench.h;
  Random random(302);
  const int n = h.num_inst();
  const uint32_t sel = quick_sel(h);
  // Instance 1 gets a repair first, so its unrepairable word is a nonzero seed
  FaultMap map;
  map.faults.resize(n);
  map.faults[1] = random_faults(h.shape(1), random, 1);
  bench.add_faults(map);
  std::vector<MemModel> copies = bench.snapshot();
  const PassPrediction first = predict_pass(h, copies, kModeMarchCm, sel, bench.applied);
  const PassRun run = run_pass(bench, kModeMarchCm, sel, 300000);
  check(!run.refused && !run.timeout, "first pass failed");
  bench.chain(kCapture);
  bench.update(first.captured, "UPDATE before the garbage pass");

  for (int i : {1, 3, 4}) h.mem(i).add_fault("GARBAGE");
  const RetestPrediction r = predict_retest(bench, kModeMarchCm, sel);
  for (int i : {1, 3, 4}) {
    check(r.test.verdict[i] == RaVerdict::kUnrepairable, "inst %d: model verdict %s on garbage", i,
          ra_verdict_name(r.test.verdict[i]));
  }
  check_retest_run(bench, r, kModeMarchCm, sel, Master::kTap, "garbage");
  const uint32_t verdicts = bench.rd(kRaVerdictLo);
  const uint32_t retest = bench.rd(kRetestVerdictLo);
  for (int i : {1, 3, 4}) {
    check(verdict_field(verdicts, i) == 2 && verdict_field(retest, i) == 2,
          "inst %d on garbage: verdicts %u and %u, expected unrepairable", i, verdict_field(verdicts, i),
          verdict_field(retest, i));
  }
}

// A fault at the last word of instance 4 (160 rows) seen on a down count
void test_last_word_down() {
  Bench bench(303, 3000000);
  Harness& h = *bench.h;
  const int inst = 4;
  const InstShape& s = h.shape(inst);
  const uint32_t last = s.pack(s.banks - 1, s.rows - 1, s.colmux - 1);
  check(s.rows == 160, "instance 4 has %u rows, the case expects 160", s.rows);
  const Op w0{kWrite, 0}, w1{kWrite, 1}, r0{kRead, 0}, r1{kRead, 1};
  const std::vector<uint64_t> program = {element(true, false, kLinear, 0, {w0}),
                                         element(true, false, kLinear, 0, {r0, w1}),
                                         element(true, false, kLinear, 0, {r1}), end()};
  check(!h.load_ucode(program), "microcode load refused");

  // One cell: a single row spare from the search. Three bits: a row promoted at once.
  const std::vector<std::vector<std::string>> cases = {
      {"<x/0> " + std::to_string(last) + ":5"},
      {"<x/0> " + std::to_string(last) + ":0", "<x/1> " + std::to_string(last) + ":31",
       "<x/0> " + std::to_string(last) + ":63"}};
  for (size_t c = 0; c < cases.size(); ++c) {
    const std::string tag = "last word case " + std::to_string(c);
    bench.clear_faults();
    for (const std::string& fault : cases[c]) h.mem(inst).add_fault(fault);
    const uint32_t sel = (1u << inst) | 1u;
    const RetestPrediction r = predict_retest(bench, kModeUcode, sel, program);
    check(r.test.verdict[inst] == RaVerdict::kRepairable, "%s: model verdict %s", tag.c_str(),
          ra_verdict_name(r.test.verdict[inst]));
    check(r.test.word[inst].rows[0].en
          && r.test.word[inst].rows[0].addr == ((s.banks - 1) << 16 | (s.rows - 1)),
          "%s: model word %s, expected spare row 0 on row %u", tag.c_str(),
          text_of(r.test.word[inst]).c_str(), s.rows - 1);
    check(r.retest.verdict[inst] == RaVerdict::kClean, "%s: model retest verdict %s", tag.c_str(),
          ra_verdict_name(r.retest.verdict[inst]));
    check_retest_run(bench, r, kModeUcode, sel, Master::kApb, tag);
    power_on_reset(bench);
  }
}

// RESETS
Bits random_data(Random& random, uint32_t width) {
  Bits data;
  for (int k = 0; k < 3; ++k) data.w[k] = random.next();
  return data & Bits::ones(static_cast<int>(std::min<uint32_t>(width, 144)));
}

// Repaired rows on every instance with spare rows, then functional traffic on them
// through i_rst_n alone (DR-8) and then i_por_n alone
void test_resets() {
  Bench bench(401, 6000000);
  Harness& h = *bench.h;
  Random random(401);
  const int n = h.num_inst();

  // A stuck row on every instance with spare rows, a stuck column on the others
  FaultMap map;
  map.faults.resize(n);
  std::vector<uint32_t> row_of(n, 0);
  for (int i = 0; i < n; ++i) {
    const InstShape& s = h.shape(i);
    const uint32_t width = std::min<uint32_t>(s.width, 144);
    row_of[i] = 1 + random.below(s.rows - 1);
    for (uint32_t col = 0; col < s.colmux; ++col) {
      const std::string cell = std::to_string(s.pack(0, row_of[i], col));
      if (s.spare_rows > 0) {
        for (uint32_t b : {0u, width / 2, width - 1})
          map.faults[i].push_back(((b + col) % 2 ? "<x/1> " : "<x/0> ") + cell + ":" + std::to_string(b));
      } else {
        map.faults[i].push_back("<x/1> " + cell + ":" + std::to_string(width - 2));
      }
    }
  }
  bench.add_faults(map);
  std::vector<MemModel> copies = bench.snapshot();
  const PassPrediction p = predict_pass(h, copies, kModeMarchCm, h.all_inst_mask(), bench.applied);
  const PassRun run = run_pass(bench, kModeMarchCm, h.all_inst_mask(), 300000);
  check(!run.refused && !run.timeout, "pass failed");
  const RaReadout ra = read_ra(bench, Master::kApb);
  check_pass(bench, p, bench.applied, ra.verdict_lo, "reset map");
  check_words(bench, p, bench.applied, ra, "reset map");
  for (int i = 0; i < n; ++i)
    check(p.verdict[i] == RaVerdict::kRepairable, "inst %d: model verdict %s", i,
        ra_verdict_name(p.verdict[i]));
  bench.chain(kCapture);
  bench.update(ra.word, "UPDATE of the reset map");

  // Scoreboard traffic on the repaired row of every instance
  std::vector<std::map<uint32_t, Bits>> written(n);
  uint32_t mismatches = 0;
  auto traffic = [&](int ops, const std::function<void(int)>& at_op) {
    for (int k = 0; k < ops; ++k) {
      at_op(k);
      const int i = static_cast<int>(random.below(static_cast<uint32_t>(n)));
      const InstShape& s = h.shape(i);
      const uint32_t addr = s.pack(0, row_of[i], random.below(s.colmux));
      if (written[i].count(addr) == 0 || random.chance(50)) {
        const Bits data = random_data(random, s.width);
        functional_write(h, i, addr, data);
        written[i][addr] = data;
      } else {
        const Bits seen = functional_read(h, i, addr);
        if (!(seen == written[i][addr])) {
          ++mismatches;
          check(false, "functional read of inst %d word %u: %s, written %s", i, addr,
                seen.hex(std::min<uint32_t>(s.width, 144)).c_str(),
                written[i][addr].hex(std::min<uint32_t>(s.width, 144)).c_str());
        }
      }
    }
  };
  traffic(200, [](int) {});
  check(mismatches == 0, "repaired rows read wrong before any reset");

  // i_rst_n alone in the middle of the traffic
  const size_t changes = bench.changes.size();
  traffic(300, [&](int k) {
    if (k == 100) h.set_rst_n(false);
    if (k == 140) h.set_rst_n(true);
    if (k > 100 && k < 140) check(h.repair_valid(), "o_repair_valid low during i_rst_n");
  });
  check(bench.changes.size() == changes, "o_mem_repair changed across i_rst_n");
  bench.check_applied("after i_rst_n");

  // Access in the first cycle after i_rst_n ends
  h.set_rst_n(false);
  h.clock(4);
  h.set_rst_n(true);
  const size_t first = h.apb().post({false, kRaStatus});
  h.apb().post({false, kRaVerdictLo});
  h.apb().post({false, kChainStatus});
  h.apb().post({false, kStatus});
  h.apb().post({true, kChainCtrl, kChainUpdate});
  h.apb().post({false, kRepairWord + 4});
  h.apb().post({true, kChainCtrl, kCapture});
  h.apb().wait_idle();
  const auto& results = h.apb().results();
  check(results[first].done && !results[first].slverr && results[first].rdata == 0,
        "first RA_STATUS read after i_rst_n: err %d data 0x%x", results[first].slverr, results[first].rdata);
  check(!results[first + 1].slverr && results[first + 1].rdata == 0xFFFFFFFFu,
        "first RA_VERDICT_LO read after i_rst_n: 0x%x", results[first + 1].rdata);
  check(!results[first + 2].slverr && results[first + 2].rdata == 0,
        "first CHAIN_STATUS read after i_rst_n: 0x%x", results[first + 2].rdata);
  check(!results[first + 3].slverr && (results[first + 3].rdata & kStRepairValid)
        && !(results[first + 3].rdata & kStFuseBusy), "first STATUS read after i_rst_n 0x%08x",
        results[first + 3].rdata);
  check(results[first + 4].slverr, "UPDATE accepted right after i_rst_n");
  check(results[first + 5].slverr && results[first + 5].rdata == 0, "read of an unmapped repair block word not "
        "refused");
  check(results[first + 6].done && !results[first + 6].slverr, "CAPTURE right after i_rst_n refused");
  bench.wait_chain_idle();
  for (int i = 0; i < n; ++i) {
    const RepairWord window = bench.shift_window(static_cast<uint32_t>(i));
    check(window == bench.applied[i], "segment %d captured right after i_rst_n %s, applied %s", i,
          text_of(window).c_str(), text_of(bench.applied[i]).c_str());
  }
  bench.check_applied("after the first access after i_rst_n");
  check(bench.changes.size() == changes, "o_mem_repair changed after i_rst_n");
  mismatches = 0;
  traffic(100, [](int) {});
  check(mismatches == 0, "repaired rows read wrong after i_rst_n");

  // i_por_n alone clears the applied repair at once
  h.set_por_n(false);
  h.clock(2);
  for (int k = 0; k < 6; ++k) {
    for (int i = 0; i < n; ++i)
      check(h.mem_port(i).repair == RepairWord{}, "o_mem_repair[%d] not 0 in power-on reset", i);
    check(!h.repair_valid(), "o_repair_valid high in power-on reset");
    h.clock(1);
  }
  h.set_por_n(true);
  bench.applied.assign(n, RepairWord{});
  const size_t after_por = h.apb().post({false, kRaStatus});
  h.apb().post({false, kStatus});
  h.apb().wait_idle();
  check(!h.apb().results()[after_por].slverr && h.apb().results()[after_por].rdata == 0,
        "first RA_STATUS read after i_por_n 0x%x", h.apb().results()[after_por].rdata);
  check(h.apb().results()[after_por + 1].rdata & kStFuseBusy,
        "first STATUS after i_por_n 0x%08x, fuse_busy clear", h.apb().results()[after_por + 1].rdata);
  bench.wait_fuse_idle();
  bench.check_applied("after i_por_n and the blank load");

  // The faulty rows show again without the repair
  uint32_t wrong = 0;
  for (int i = 0; i < n; ++i) {
    const InstShape& s = h.shape(i);
    const uint32_t addr = s.pack(0, row_of[i], 0);
    const Bits ones = Bits::ones(static_cast<int>(std::min<uint32_t>(s.width, 144)));
    functional_write(h, i, addr, ones);
    const Bits high = functional_read(h, i, addr);
    functional_write(h, i, addr, Bits());
    const Bits low = functional_read(h, i, addr);
    if (!(high == ones) || low.any()) ++wrong;
  }
  check(wrong == static_cast<uint32_t>(n), "only %u of %d faulty rows read wrong after i_por_n", wrong, n);

  // First REGACC after i_trst_n alone
  h.set_trst_n(false);
  h.clock(10);
  h.set_trst_n(true);
  h.tap().reset_tms();
  const RegResult tap_first = TapBfm::decode(h.tap().poll());
  check(!tap_first.done && tap_first.met_reset, "first REGACC capture after i_trst_n: done %d met_reset %d",
        tap_first.done, tap_first.met_reset);
  const RegResult tap_read = h.reg(Master::kTap, false, kRaVerdictLo);
  check(tap_read.ok() && tap_read.rdata == 0xFFFFFFFFu, "RA_VERDICT_LO over TAP after i_trst_n: ok %d 0x%x",
        tap_read.ok(), tap_read.rdata);
}

}  // namespace

int main(int argc, char** argv) {
  const std::vector<Case> ra_cases = {
      {"ra_maps_a", [] { test_ra_maps(101, 2, 4); }},
      {"ra_maps_b", [] { test_ra_maps(111, 2, 4); }},
      {"ra_start_during_search", test_start_during_search},
  };
  const std::vector<Case> builtin_cases = {
      {"ra_builtin_set", test_ra_builtin_set},
  };
  const std::vector<Case> chain_cases = {
      {"chain_commands", test_chain_commands},
      {"chain_core_reset", test_chain_core_reset},
      {"chain_tap_reset", test_chain_tap_reset},
      {"chain_fuse_busy", test_chain_fuse_busy},
  };
  const std::vector<Case> retest_cases = {
      {"retest_maps", [] { test_retest_maps(121, 2, 3); }},
      {"retest_faulty_spare", test_retest_faulty_spare},
      {"retest_garbage", test_garbage},
      {"retest_last_word_down", test_last_word_down},
  };
  const std::vector<Case> reset_cases = {
      {"resets_repaired_rows", test_resets},
  };
  const std::vector<CaseGroup> groups = {
      {"ra", ra_cases}, {"builtin", builtin_cases}, {"chain", chain_cases}, {"retest", retest_cases},
          {"reset", reset_cases}};

  return run_selected(Arguments(argc, argv).names(), cases_of(groups), groups);
}

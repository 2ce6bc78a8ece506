#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "cmb_chain_model.h"
#include "cmb_fuse_image.h"
#include "cmb_harness.h"
#include "cmb_ra_model.h"
#include "cmb_ref_model.h"
#include "cmb_repair_common.h"
#include "cmb_test_common.h"

using namespace cmb;
using namespace cmb::test;

namespace {

constexpr uint32_t kProgramOk = 1;
constexpr uint32_t kProgramNothing = 2;

// The max build's rotations are long, so its cases read and write a few instances
// only: the first and the last, and those without spares
bool max_build = false;

// CHAIN_LEN and instances without spares of the shipped builds, told apart by their
// instance count
struct BuildFigures {
  uint32_t chain_len;
  uint32_t without_spares;
};

bool build_figures(int instances, BuildFigures* figures) {
  if (instances == 8) *figures = {413, 0};
  else if (instances == 32) *figures = {1532, 2};
  else return false;
  return true;
}

// WORDS
std::string word_text(const RepairWord& word) {
  std::string text;
  char item[48];
  for (int k = 0; k < 4; ++k) {
    if (!word.rows[k].en && (word.rows[k].addr & 0x3FFFF) == 0) continue;
    std::snprintf(item, sizeof(item), "%sR%d=%s%x.%u", text.empty() ? "" : " ", k, word.rows[k].en ? "" : "off:",
                  (word.rows[k].addr >> 16) & 3u, word.rows[k].addr & 0xFFFF);
    text += item;
  }
  for (int k = 0; k < 2; ++k) {
    if (!word.cols[k].en && (word.cols[k].bit & 0xFF) == 0) continue;
    std::snprintf(item, sizeof(item), "%sC%d=%sb%u", text.empty() ? "" : " ", k, word.cols[k].en ? "" : "off:",
                  word.cols[k].bit & 0xFF);
    text += item;
  }
  return text.empty() ? "none" : text;
}

uint32_t below(uint64_t& rng, uint32_t n) { return n == 0 ? 0 : static_cast<uint32_t>(splitmix(rng) % n); }

// A word that the wrappers may apply: enabled rows on distinct rows of the instance,
// enabled columns on distinct bits of its width. Disabled fields carry random bits,
// because the chain keeps every bit of a field that the instance has.
RepairWord random_word(const InstShape& shape, uint64_t& rng, uint32_t enable_percent = 70) {
  RepairWord word;
  std::set<uint32_t> rows;
  std::set<uint32_t> bits;
  for (uint32_t k = 0; k < shape.spare_rows; ++k) {
    const uint32_t addr = (below(rng, shape.banks) << 16) | below(rng, shape.rows);
    const bool enable = below(rng, 100) < enable_percent && rows.insert(addr).second;
    word.rows[k] = {enable, enable ? addr : static_cast<uint32_t>(splitmix(rng) & 0x3FFFF)};
  }
  for (uint32_t k = 0; k < shape.spare_cols; ++k) {
    const uint32_t bit = below(rng, std::min<uint32_t>(shape.width, 144));
    const bool enable = below(rng, 100) < enable_percent && bits.insert(bit).second;
    word.cols[k] = {enable, enable ? bit : static_cast<uint32_t>(splitmix(rng) & 0xFF)};
  }
  return word;
}

// Every field of the word set at random, those of absent spares too
RepairWord random_bits(uint64_t& rng) {
  RepairWord word;
  for (auto& row : word.rows) row = {(splitmix(rng) & 1) != 0, static_cast<uint32_t>(splitmix(rng) & 0x3FFFF)};
  for (auto& col : word.cols) col = {(splitmix(rng) & 1) != 0, static_cast<uint32_t>(splitmix(rng) & 0xFF)};
  return word;
}

// FAULT MAPS
const char* const kCellFaults[] = {"<x/0>", "<x/1>", "<x/0>", "<x/1>", "<^/0>", "<v/1>"};

// Scenario 0 clean, 1 lines within the spares, 2 one line more than the spares
std::vector<std::string> random_faults(const InstShape& shape, uint64_t& rng, int scenario) {
  std::vector<std::string> out;
  std::set<std::pair<uint32_t, uint32_t>> used;
  const uint32_t width = std::min<uint32_t>(shape.width, 144);
  auto cell = [&](uint32_t bank, uint32_t row, uint32_t col, uint32_t bit) {
    const uint32_t addr = shape.pack(bank, row, col);
    if (!used.insert({addr, bit}).second) return;
    out.push_back(std::string(kCellFaults[below(rng, 6)]) + " " + std::to_string(addr) + ":" + std::to_string(bit));
  };
  auto row_line = [&]() {
    const uint32_t bank = below(rng, shape.banks);
    const uint32_t row = below(rng, shape.rows);
    for (uint32_t k = 0, n = 1 + below(rng, 4); k < n; ++k) {
      cell(bank, row, below(rng, shape.colmux), below(rng, width));
    }
  };
  auto col_line = [&]() {
    const uint32_t bit = below(rng, width);
    for (uint32_t k = 0, n = 1 + below(rng, 4); k < n; ++k)
      cell(below(rng, shape.banks), below(rng, shape.rows), below(rng, shape.colmux), bit);
  };
  const uint32_t r = shape.spare_rows;
  const uint32_t c = shape.spare_cols;
  if (scenario == 1) {
    for (uint32_t k = 0, n = below(rng, r + 1); k < n; ++k) row_line();
    for (uint32_t k = 0, n = below(rng, c + 1); k < n; ++k) col_line();
    if (out.empty()) cell(below(rng, shape.banks), below(rng, shape.rows), below(rng, shape.colmux), below(rng, width));
  } else if (scenario == 2) {
    for (uint32_t k = 0; k < r + c + 1; ++k) {
      if (splitmix(rng) & 1) row_line();
      else col_line();
    }
  }
  return out;
}

// BENCH
// A harness from make_harness, the chain model beside it, and every cycle in which
// o_mem_repair changed with the instances that changed in it
class Bench {
 public:
  explicit Bench(uint64_t seed) : h(make_harness(seed, kTrafficCycles)), model(chain_spares(*h)), rng(seed) {
    last_.resize(h->num_inst());
    for (int i = 0; i < h->num_inst(); ++i) last_[i] = h->mem_port(i).repair;
    h->add_monitor([this](Harness& edge) {
      uint32_t changed = 0;
      for (int i = 0; i < edge.num_inst(); ++i) {
        if (!(edge.mem_port(i).repair == last_[i])) changed |= 1u << i;
        last_[i] = edge.mem_port(i).repair;
      }
      if (changed) changes.push_back({edge.cycle(), changed});
    });
    check_applied("after the first reset");
    for (int i = 0; i < n(); ++i) scope.push_back(static_cast<uint32_t>(i));
    if (max_build) {
      std::vector<uint32_t> chosen = {0, static_cast<uint32_t>(n() - 1)};
      for (int i = 0; i < n(); ++i) {
        if (segment_bits(*h, i) == 0) chosen.push_back(static_cast<uint32_t>(i));
      }
      scope_to(chosen);
    }
  }

  ~Bench() { case_cycles = h->cycle(); }

  std::unique_ptr<Harness> h;
  chain::ChainModel model;
  uint64_t rng;
  std::vector<std::pair<uint64_t, uint32_t>> changes;
  std::vector<uint32_t> scope;  // instances that the case writes and reads back

  void scope_to(std::vector<uint32_t> instances) {
    std::sort(instances.begin(), instances.end());
    instances.erase(std::unique(instances.begin(), instances.end()), instances.end());
    scope = instances;
  }

  void scope_to(uint32_t mask) {
    std::vector<uint32_t> instances;
    for (int i = 0; i < n(); ++i) {
      if ((mask >> i) & 1u) instances.push_back(static_cast<uint32_t>(i));
    }
    scope_to(instances);
  }

  int n() const { return h->num_inst(); }
  uint32_t rotation() const { return static_cast<uint32_t>(chain::rotation_busy(model.length())); }

  // Watchdog for the rotations and run cycles that the case needs
  void arm_for(uint64_t rotations, uint64_t run_cycles = 0) {
    arm(*h, case_bound(rotations * (rotation() + 64) + run_cycles));
  }

  void check_applied(const std::string& when) {
    for (int i = 0; i < n(); ++i) {
      check(h->mem_port(i).repair == model.applied()[i], "%s: o_mem_repair[%d] %s, expected %s", when.c_str(), i,
            word_text(h->mem_port(i).repair).c_str(), word_text(model.applied()[i]).c_str());
    }
  }

  void check_status(const std::string& when) {
    const uint32_t status = read_ok(*h, kChainStatus);
    check(status == model.status(), "%s: CHAIN_STATUS 0x%x, expected 0x%x", when.c_str(), status, model.status());
  }

  RepairWord shift(uint32_t inst, const std::string& when, Master via = Master::kApb) {
    model.write_inst(inst);
    model.shift();
    const RepairWord window = chain_shift(*h, inst, via);
    check(window == model.window(), "%s: SHIFT of instance %u gives %s, expected %s", when.c_str(), inst,
          word_text(window).c_str(), word_text(model.window()).c_str());
    return window;
  }

  void replace(uint32_t inst, const RepairWord& word, Master via = Master::kApb) {
    model.write_inst(inst);
    model.write_window(word);
    model.replace();
    chain_replace(*h, inst, word, via);
  }

  void check_segments(const std::string& when, Master via = Master::kApb) {
    for (const uint32_t i : scope) shift(i, when, via);
  }

  void capture(bool analysis_valid, const std::vector<RaVerdict>& latest, const std::vector<RepairWord>& merged,
               const std::string& when, Master via = Master::kApb) {
    chain_run(*h, kCapture, when, via);
    model.capture(analysis_valid, latest, merged);
  }

  // CAPTURE while RA_STATUS.valid is 0, so every instance takes its applied word
  void capture_applied(const std::string& when, Master via = Master::kApb) {
    capture(false, std::vector<RaVerdict>(n(), RaVerdict::kNotRun), std::vector<RepairWord>(n()), when, via);
  }

  // UPDATE, accepted exactly while the model's content is valid. Every instance whose
  // word changes does so in one cycle, at most kUpdateApply cycles after the write
  // and before busy is seen clear.
  void update(const std::string& when, Master via = Master::kApb) {
    const std::vector<RepairWord> before = model.applied();
    const bool valid = model.valid();
    const size_t seen = changes.size();
    const ChainCommand command = chain_command(*h, kChainUpdate, via);
    h->clock(2);
    if (!valid) {
      check(!command.accepted, "%s: UPDATE accepted while the chain content is not valid", when.c_str());
      check(changes.size() == seen, "%s: o_mem_repair changed after a refused UPDATE", when.c_str());
      check_applied(when);
      return;
    }
    check(command.accepted && !command.timeout, "%s: UPDATE refused or never idle", when.c_str());
    check(!command.exact || command.busy_at_least() <= chain::kUpdateBusy, "%s: UPDATE busy at least %llu cycles",
          when.c_str(), static_cast<unsigned long long>(command.busy_at_least()));
    model.update();
    uint32_t differ = 0;
    for (int i = 0; i < n(); ++i) {
      if (!(model.applied()[i] == before[i])) differ |= 1u << i;
    }
    const size_t count = changes.size() - seen;
    if (differ == 0) {
      check(count == 0, "%s: o_mem_repair changed on an UPDATE of equal words", when.c_str());
    } else {
      check(count == 1, "%s: o_mem_repair changed in %zu cycles for one UPDATE", when.c_str(), count);
      if (count >= 1 && command.exact) {
        const auto& change = changes[seen];
        check(change.second == differ, "%s: instances 0x%08x changed, expected 0x%08x together", when.c_str(),
              change.second, differ);
        const uint64_t offset = change.first - command.accepted_cycle;
        update_offsets.insert(offset);
        check(change.first > command.accepted_cycle && offset <= chain::kUpdateApply,
              "%s: o_mem_repair changed %lld cycles after UPDATE was accepted", when.c_str(),
              static_cast<long long>(change.first) - static_cast<long long>(command.accepted_cycle));
        check(change.first <= command.idle, "%s: o_mem_repair changed after CHAIN_STATUS.busy was seen clear",
              when.c_str());
      }
    }
    check_applied(when);
  }

  void core_reset() {
    h->set_rst_n(false);
    h->clock(4);
    h->set_rst_n(true);
    h->clock(4);
    model.core_reset();
  }

  // Random legal words in every segment, applied by UPDATE. Few spares are enabled, so
  // that later fault maps still find free spares.
  void apply_random(const std::string& when, uint32_t zero = 0) {
    capture_applied(when + ", CAPTURE");
    for (const uint32_t i : scope) {
      replace(i, (zero >> i) & 1u ? RepairWord{} : random_word(h->shape(static_cast<int>(i)), rng, 20));
    }
    update(when);
  }

  // The case needs at least count instances whose verdict is repairable
  void need_repairable(const std::vector<RaVerdict>& verdicts, int count, const std::string& when) {
    const int found = static_cast<int>(std::count(verdicts.begin(), verdicts.end(), RaVerdict::kRepairable));
    check(found >= count, "%s: the model finds %d repairable instances, the case needs %d", when.c_str(), found,
          count);
  }

  // PASSES
  std::vector<RaVerdict> verdicts(uint32_t lo_addr) {
    const uint32_t lo = read_ok(*h, lo_addr);
    const uint32_t hi = read_ok(*h, lo_addr + 1);
    std::vector<RaVerdict> out;
    for (int i = 0; i < n(); ++i) out.push_back(static_cast<RaVerdict>(verdict_field(i < 16 ? lo : hi, i)));
    return out;
  }

  // START over APB, done, then RA_STATUS polled for at most the search bound and slack
  bool run(uint32_t mode, uint32_t sel, const std::string& when) {
    RunSpec spec;
    spec.mode = mode;
    spec.inst_sel = sel;
    check(!h->start(spec), "%s: set-up or START refused", when.c_str());
    h->clock(4);
    if (!h->run_until([this] { return h->done() && !h->busy(); }, 4 * march_cm_bound(*h, sel) + 10000)) {
      check(false, "%s: no done", when.c_str());
      return false;
    }
    return true;
  }

  bool wait_analysis(const std::string& when) {
    for (int k = 0; k < 200; ++k) {
      if (read_ok(*h, kRaStatus) & kRaValid) return true;
      h->clock(4);
    }
    check(false, "%s: RA_STATUS.valid never rose", when.c_str());
    return false;
  }

  void check_verdicts(const std::vector<RaVerdict>& seen, const std::vector<RaVerdict>& want, const std::string& when) {
    for (int i = 0; i < n(); ++i) {
      check(seen[i] == want[i], "%s: instance %d verdict %s, model %s", when.c_str(), i, ra_verdict_name(seen[i]),
            ra_verdict_name(want[i]));
    }
  }

  // A new fault map on the selected instances, whose scenarios follow the list from a
  // random place in it. Lines are counted against the spares that the applied word
  // leaves free.
  void add_faults(uint32_t sel, const std::vector<int>& scenarios) {
    size_t next = below(rng, static_cast<uint32_t>(scenarios.size()));
    for (int i = 0; i < n(); ++i) {
      h->mem(i).clear_faults();
      if (!((sel >> i) & 1u)) continue;
      InstShape free = h->shape(i);
      for (uint32_t k = 0; k < h->shape(i).spare_rows; ++k) free.spare_rows -= model.applied()[i].rows[k].en ? 1 : 0;
      for (uint32_t k = 0; k < h->shape(i).spare_cols; ++k) free.spare_cols -= model.applied()[i].cols[k].en ? 1 : 0;
      const int scenario = scenarios[next++ % scenarios.size()];
      for (const std::string& fault : random_faults(free, rng, scenario)) h->mem(i).add_fault(fault);
    }
  }

  std::set<uint64_t> update_offsets;

 private:
  std::vector<RepairWord> last_;
};

void wait_chain_idle(Harness& h) {
  const uint64_t end = h.cycle() + 4 * chain_busy_bound(h, kChainShift) + 1000;
  while (read_ok(h, kChainStatus) & kChainBusy) {
    if (h.cycle() > end) {
      check(false, "CHAIN_STATUS.busy still set");
      return;
    }
  }
}

// Instances of at most max_depth words, up to count of them, shallowest first
uint32_t small_instances(Harness& h, uint32_t max_depth, int count, bool with_spares = true) {
  std::vector<std::pair<uint32_t, int>> order;
  for (int i = 0; i < h.num_inst(); ++i) {
    const InstShape& s = h.shape(i);
    if (s.depth > max_depth) continue;
    if (with_spares && s.spare_rows + s.spare_cols == 0) continue;
    order.push_back({s.depth, i});
  }
  std::sort(order.begin(), order.end());
  uint32_t sel = 0;
  for (int k = 0; k < count && k < static_cast<int>(order.size()); ++k) sel |= 1u << order[k].second;
  return sel;
}

// Selection of the analysis cases: the default build without its two deepest
// instances, in the max build the four shallowest instances with spares and every
// instance without spares
uint32_t run_selection(Harness& h) {
  uint32_t sel = small_instances(h, 2048, max_build ? 4 : 6);
  for (int i = 0; i < h.num_inst(); ++i) {
    const InstShape& s = h.shape(i);
    if (s.spare_rows + s.spare_cols == 0 && s.depth <= 4096) sel |= 1u << i;
  }
  return sel;
}

// CASES

// Segment lengths of the build's instance table against the figures of the specification
void test_chain_length() {
  Bench bench(901);
  Harness& h = *bench.h;
  BuildFigures figures{};
  check(build_figures(h.num_inst(), &figures), "no CHAIN_LEN figure for a build of %d instances", h.num_inst());
  uint32_t without = 0;
  std::string lengths;
  for (int i = 0; i < h.num_inst(); ++i) {
    without += segment_bits(h, i) == 0 ? 1 : 0;
    lengths += " " + std::to_string(segment_bits(h, i));
  }
  check(chain_length(h) == figures.chain_len, "CHAIN_LEN %u from the instance table, specification %u",
        chain_length(h), figures.chain_len);
  check(without == figures.without_spares, "%u instances without spares, specification %u", without,
        figures.without_spares);
  note("segment lengths%s, CHAIN_LEN %u", lengths.c_str(), chain_length(h));
}

// Random words REPLACEd into every instance, read back by SHIFT and applied by UPDATE,
// three rounds, the second one over the TAP for every fourth instance
void test_replace_shift_update() {
  Bench bench(902);
  Harness& h = *bench.h;
  const int n = bench.n();
  const int rounds = max_build ? 1 : 3;
  bench.arm_for(rounds * 2 * n + 8 + bench.scope.size());
  bench.check_status("after reset");
  bench.capture_applied("first CAPTURE");
  bench.check_status("after the first CAPTURE");
  bench.check_segments("segments after the first CAPTURE");

  for (int round = 0; round < rounds; ++round) {
    const std::string tag = "round " + std::to_string(round);
    for (int i = 0; i < n; ++i) {
      const Master via = (round == 1 && i % 4 == 0) ? Master::kTap : Master::kApb;
      RepairWord word = random_word(h.shape(i), bench.rng);
      if (chain::restrict_to(word, bench.model.spares(i)) == bench.model.applied()[i] && segment_bits(h, i) > 0) {
        word.rows[0].en = !word.rows[0].en;
        word.cols[0].en = !word.cols[0].en;
      }
      bench.replace(static_cast<uint32_t>(i), word, via);
    }
    bench.check_status(tag + " after the REPLACEs");
    for (int i = n - 1; i >= 0; --i) {
      bench.shift(static_cast<uint32_t>(i), tag, (round == 1 && i % 4 == 1) ? Master::kTap : Master::kApb);
    }
    bench.check_status(tag + " after the SHIFTs");
    bench.update(tag + " UPDATE", round == 2 ? Master::kTap : Master::kApb);
    bench.check_status(tag + " after UPDATE");
  }
  std::string offsets;
  for (const uint64_t offset : bench.update_offsets) offsets += " " + std::to_string(offset);
  if (!offsets.empty()) note("o_mem_repair changed%s cycles after the accepting APB write", offsets.c_str());
}

// Every SHIFT is a full rotation, so SHIFTs in any order read every segment as it was
void test_full_rotation() {
  Bench bench(903);
  Harness& h = *bench.h;
  const int n = bench.n();
  const std::vector<uint32_t>& scope = bench.scope;
  const uint32_t count = static_cast<uint32_t>(scope.size());
  bench.arm_for(4 * count + 4);
  bench.capture_applied("CAPTURE");
  for (const uint32_t i : scope) bench.replace(i, random_word(h.shape(static_cast<int>(i)), bench.rng));

  // Random order, every instance at least once, some many times
  std::vector<uint32_t> order = scope;
  for (uint32_t k = 0; k < count; ++k) order.push_back(below(bench.rng, static_cast<uint32_t>(n)));
  for (size_t k = order.size(); k > 1; --k) std::swap(order[k - 1], order[below(bench.rng, static_cast<uint32_t>(k))]);
  for (size_t k = 0; k < order.size(); ++k) bench.shift(order[k], "SHIFT " + std::to_string(k));
  bench.check_status("after the SHIFTs");

  // A REPLACE of one instance changes that segment only
  const uint32_t target = scope[below(bench.rng, count)];
  bench.replace(target, random_word(h.shape(target), bench.rng));
  bench.check_segments("after REPLACE of instance " + std::to_string(target));
}

// The window, compressed to the instance's spares, leaves the fields of absent spares
// behind. An all-ones window read back shows exactly the fields the instance has.
void test_absent_fields() {
  Bench bench(904);
  Harness& h = *bench.h;
  const int n = bench.n();
  // One instance of each spare configuration in the max build
  if (max_build) {
    std::vector<uint32_t> kinds;
    std::set<std::pair<uint32_t, uint32_t>> seen;
    for (int i = 0; i < n; ++i) {
      if (seen.insert({h.shape(i).spare_rows, h.shape(i).spare_cols}).second) kinds.push_back(static_cast<uint32_t>(i));
    }
    bench.scope_to(kinds);
  }
  bench.arm_for(4 * bench.scope.size() + 4);
  bench.capture_applied("CAPTURE");
  RepairWord ones;
  for (auto& row : ones.rows) row = {true, 0x3FFFF};
  for (auto& col : ones.cols) col = {true, 0xFF};
  for (const uint32_t i : bench.scope) {
    bench.replace(i, ones);
    check(read_window(h) == ones, "window changed by REPLACE of instance %u", i);
  }
  for (const uint32_t i : bench.scope) {
    const RepairWord window = bench.shift(i, "all-ones segment");
    const RepairWord layout = chain::present_fields(bench.model.spares(i));
    check(window == layout, "instance %u (%u spare rows, %u spare columns) reads back %s", i,
          h.shape(static_cast<int>(i)).spare_rows, h.shape(static_cast<int>(i)).spare_cols, word_text(window).c_str());
  }

  bench.check_status("after the SHIFTs");
  if (max_build) return;

  // Random bits in every field, absent ones included
  for (const uint32_t i : bench.scope) bench.replace(i, random_bits(bench.rng));
  bench.check_segments("random bits in every field");
  bench.check_status("after the SHIFTs");
}

// Instances without spares have no segment: SHIFT gives 0, REPLACE changes nothing
void test_no_spares() {
  Bench bench(905);
  Harness& h = *bench.h;
  const int n = bench.n();
  std::vector<uint32_t> empty;
  for (int i = 0; i < n; ++i) {
    if (segment_bits(h, i) == 0) empty.push_back(static_cast<uint32_t>(i));
  }
  check(!empty.empty(), "the build has no instance without spares, the case needs one");
  bench.arm_for(3 * bench.scope.size() + 6 * empty.size() + 4);
  bench.capture_applied("CAPTURE");
  for (const uint32_t i : bench.scope) bench.replace(i, random_word(h.shape(static_cast<int>(i)), bench.rng));
  for (const uint32_t inst : empty) {
    RepairWord ones;
    for (auto& row : ones.rows) row = {true, 0x3FFFF};
    for (auto& col : ones.cols) col = {true, 0xFF};
    bench.replace(inst, ones);
    bench.check_status("after REPLACE of instance " + std::to_string(inst));
    const RepairWord window = bench.shift(inst, "instance without spares");
    check(window == RepairWord{}, "instance %u without spares reads back %s", inst, word_text(window).c_str());
    bench.check_status("after SHIFT of instance " + std::to_string(inst));
  }
  bench.check_segments("after REPLACEs of the instances without spares");
  bench.update("UPDATE");
  for (const uint32_t inst : empty) {
    check(h.mem_port(static_cast<int>(inst)).repair == RepairWord{}, "o_mem_repair[%u] of an instance without spares"
          " is %s", inst, word_text(h.mem_port(static_cast<int>(inst)).repair).c_str());
  }
}

// CHAIN_INST at or above NUM_INST: SHIFT and REPLACE rotate and change nothing
void test_inst_out_of_range() {
  Bench bench(906);
  Harness& h = *bench.h;
  const int n = bench.n();
  check(n < 32, "the build has 32 instances, CHAIN_INST cannot address past them");
  if (n >= 32) return;
  bench.arm_for(10 * n + 10);
  bench.capture_applied("CAPTURE");
  for (int i = 0; i < n; ++i) bench.replace(static_cast<uint32_t>(i), random_word(h.shape(i), bench.rng));
  bench.shift(1, "window before");
  for (const uint32_t inst : {static_cast<uint32_t>(n), static_cast<uint32_t>(n) + 3u, 31u}) {
    const RepairWord before = read_window(h);
    bench.model.write_inst(inst);
    bench.model.shift();
    write_ok(h, kChainInst, inst);
    check(read_ok(h, kChainInst) == inst, "CHAIN_INST reads 0x%x after a write of %u", read_ok(h, kChainInst), inst);
    chain_run(h, kChainShift, "SHIFT past the instances");
    check(read_window(h) == before, "SHIFT of instance %u changed the window", inst);
    bench.check_status("after SHIFT of instance " + std::to_string(inst));

    RepairWord junk = random_bits(bench.rng);
    bench.model.write_window(junk);
    bench.model.replace();
    write_window(h, Master::kApb, junk);
    chain_run(h, kChainReplace, "REPLACE past the instances");
    bench.check_status("after REPLACE of instance " + std::to_string(inst));
    bench.check_segments("after REPLACE of instance " + std::to_string(inst));
  }
}

// CHAIN_STATUS.valid from reset, CAPTURE, rotations and core resets, idle and in
// mid-rotation, with UPDATE refused while it is 0
void test_valid_after_resets() {
  Bench bench(907);
  Harness& h = *bench.h;
  bench.arm_for(6 * bench.scope.size() + 20);

  bench.check_status("after the power-on load of a blank array");
  bench.update("UPDATE after reset");
  bench.replace(0, random_word(h.shape(0), bench.rng));
  bench.shift(0, "SHIFT without valid content");
  bench.check_status("after rotations without valid content");
  bench.update("UPDATE after rotations without valid content");

  bench.capture_applied("CAPTURE after reset");
  bench.check_status("after CAPTURE");
  for (const uint32_t i : bench.scope) bench.replace(i, random_word(h.shape(static_cast<int>(i)), bench.rng));
  bench.check_status("after REPLACEs");
  bench.update("UPDATE after CAPTURE and REPLACEs");
  bench.check_status("after UPDATE");
  bench.update("second UPDATE");

  // Core reset while idle
  bench.core_reset();
  bench.check_status("after a core reset");
  check(read_ok(h, kChainInst) == 0, "CHAIN_INST not 0 after a core reset");
  check(read_window(h) == RepairWord{}, "window not 0 after a core reset");
  bench.update("UPDATE after a core reset");
  bench.check_segments("segments after a core reset");
  bench.update("UPDATE after SHIFTs that followed a core reset");

  // Core reset in mid-rotation, then UPDATE in the first cycle after the reset
  bench.capture_applied("CAPTURE before the rotation");
  bench.model.write_inst(2);
  write_ok(h, kChainInst, 2);
  check(!write_refused(h, kChainCtrl, kChainShift), "SHIFT refused");
  h.clock(bench.model.length() / 2 + 5);
  const size_t changes = bench.changes.size();
  h.set_rst_n(false);
  h.clock(4);
  h.set_rst_n(true);
  bench.model.core_reset();
  const size_t status_read = h.apb().post({false, kChainStatus});
  const size_t update_write = h.apb().post({true, kChainCtrl, kChainUpdate});
  h.apb().wait_idle();
  const ApbBfm::Transfer status = h.apb().results()[status_read];
  const ApbBfm::Transfer update = h.apb().results()[update_write];
  check(status.done && !status.slverr && status.rdata == 0, "first CHAIN_STATUS read after the core reset: err %d 0x%x",
        status.slverr, status.rdata);
  check(update.done && update.slverr, "UPDATE in the first cycle after a core reset in mid-rotation accepted");
  h.clock(20);
  check(bench.changes.size() == changes, "o_mem_repair changed across a core reset in mid-rotation");
  bench.check_applied("after a core reset in mid-rotation");
  bench.check_segments("segments after a core reset in mid-rotation");
  bench.update("UPDATE after a core reset in mid-rotation");

  bench.capture_applied("CAPTURE after the core reset");
  bench.check_segments("segments after CAPTURE");
  bench.update("UPDATE after CAPTURE");
  bench.check_status("at the end");
}

// CHAIN_STATUS.valid across fuse loads: set by a good load, cleared by blank and
// corrupt ones, and the segments a load leaves
void test_valid_after_loads() {
  Bench bench(908);
  Harness& h = *bench.h;
  const int n = bench.n();
  std::vector<fuse::InstSpares> spares;
  for (int i = 0; i < n; ++i) spares.push_back({h.shape(i).spare_rows, h.shape(i).spare_cols});
  // Four LOADs of at most four attempts, each streaming at most two fuse segments
  const uint64_t attempt = 256 * (kFuseSenseReset + 3) + 4 + 2 * chain::rotation_busy(bench.model.length());
  bench.arm_for(6 * bench.scope.size() + 10, 16 * attempt);

  // Two segments, the second repairing an instance of the first again
  fuse::Image image;
  std::vector<fuse::Record> first;
  std::vector<fuse::Record> second;
  for (int i = 0; i < n; ++i) {
    if (segment_bits(h, i) == 0) continue;
    if (below(bench.rng, 100) < 50) first.push_back({static_cast<uint32_t>(i), random_word(h.shape(i), bench.rng)});
  }
  for (int i = n - 1; i >= 0 && second.empty(); --i) {
    if (segment_bits(h, i) > 0) second.push_back({static_cast<uint32_t>(i), random_word(h.shape(i), bench.rng)});
  }
  for (std::vector<fuse::Record>* records : {&first, &second}) {
    for (fuse::Record& record : *records) {
      record.repair = chain::restrict_to(record.repair, bench.model.spares(record.inst));
    }
  }
  if (!first.empty()) image.append(first);
  image.append(second);
  const fuse::LoadResult good = fuse::load(image.raw, spares);
  check(good.image == fuse::LoadResult::Class::kGood, "model: image not good (%s)", good.reason.c_str());

  auto load = [&](const fuse::Array& array, const std::string& when) {
    h.fuse().array = array;
    write_ok(h, kFuseCmd, kCmdLoad);
    h.clock(4);
    uint32_t status = read_ok(h, kFuseStatus);
    for (int k = 0; k < 4000 && (status & kFsBusy); ++k) {
      h.clock(16);
      status = read_ok(h, kFuseStatus);
    }
    check(!(status & kFsBusy), "%s: LOAD never ended", when.c_str());
    return status;
  };

  // Good LOAD after a window was read, then UPDATE of what it loaded
  bench.shift(1, "SHIFT before the LOAD");
  uint32_t status = load(image.raw, "good LOAD");
  bench.model.load_clear();
  bench.model.load_good(good.applied);
  check(status & kFsApplied, "FUSE_STATUS 0x%04x after a good LOAD", status);
  bench.check_status("after a good LOAD");
  bench.check_applied("after a good LOAD");
  bench.check_segments("segments after a good LOAD");
  bench.update("UPDATE after a good LOAD");

  // Blank LOAD: nothing applied, segments cleared, UPDATE refused
  status = load(fuse::Array{}, "blank LOAD");
  bench.model.load_clear();
  check(status & kFsBlank, "FUSE_STATUS 0x%04x after a blank LOAD", status);
  bench.check_status("after a blank LOAD");
  bench.check_applied("after a blank LOAD");
  bench.update("UPDATE after a blank LOAD");
  bench.check_segments("segments after a blank LOAD");

  // Corrupt LOAD after CAPTURE: segments cleared again, UPDATE refused
  bench.capture_applied("CAPTURE before the corrupt LOAD");
  fuse::Array corrupt = image.raw;
  corrupt[1] ^= (uint64_t(1) << 3) | (uint64_t(1) << 20);
  check(fuse::load(corrupt, spares).corrupt(), "model: two flips in word 1 not corrupt");
  status = load(corrupt, "corrupt LOAD");
  bench.model.load_clear();
  check(status & kFsCorrupt, "FUSE_STATUS 0x%04x after a corrupt LOAD", status);
  bench.check_status("after a corrupt LOAD");
  bench.check_applied("after a corrupt LOAD");
  bench.update("UPDATE after a corrupt LOAD");
  bench.check_segments("segments after a corrupt LOAD");

  // Core reset after a good load, then CAPTURE rebuilds the chain from the applied words
  load(image.raw, "second good LOAD");
  bench.model.load_clear();
  bench.model.load_good(good.applied);
  bench.check_status("after the second good LOAD");
  bench.core_reset();
  bench.update("UPDATE after a core reset");
  bench.capture_applied("CAPTURE after the core reset");
  bench.check_segments("segments after CAPTURE");
  bench.update("UPDATE after CAPTURE");
}

// CHAIN_STATUS.valid after PROGRAM, with and without its own capture, and after a
// retest run, whose hand-over captures and updates
void test_valid_after_program_and_retest() {
  Bench bench(909);
  Harness& h = *bench.h;
  const uint32_t sel = small_instances(h, 1024, 1);
  int inst = 0;
  while (!((sel >> inst) & 1u)) ++inst;
  const InstShape& shape = h.shape(inst);
  const uint64_t march = march_cm_bound(h, sel);
  bench.arm_for(4 * bench.scope.size() + 10, 6 * march);
  write_ok(h, kFusePulse, 2);
  write_ok(h, kFuseSense, 1);
  h.fuse().pulse_cycles = 2;
  h.fuse().sense_cycles = 1;

  auto fuse_command = [&](uint32_t command, const std::string& when) {
    write_ok(h, kFuseCmd, command);
    h.clock(4);
    uint32_t status = read_ok(h, kFuseStatus);
    for (int k = 0; k < 20000 && (status & kFsBusy); ++k) {
      h.clock(16);
      status = read_ok(h, kFuseStatus);
    }
    check(!(status & kFsBusy), "%s: fuse command never ended", when.c_str());
    return (status >> 12) & 7u;
  };

  // A clean run: PROGRAM has nothing to do and leaves the chain as it was
  std::vector<MemModel> copies = snapshot(h);
  const PassPrediction clean = predict_pass(h, copies, kMarchCm, sel, bench.model.applied());
  bench.run(kMarchCm, sel, "clean run");
  bench.wait_analysis("clean run");
  check(fuse_command(kCmdProgram, "PROGRAM after a clean run") == kProgramNothing, "PROGRAM after a clean run did "
        "not end with nothing to do");
  bench.check_status("after PROGRAM with nothing to do");
  bench.update("UPDATE after PROGRAM with nothing to do");

  // A stuck cell: PROGRAM captures, programs the instance and leaves the words unapplied
  h.mem(inst).add_fault("<x/1> " + std::to_string(shape.pack(0, shape.rows / 2, 0)) + ":1");
  copies = snapshot(h);
  const PassPrediction repair = predict_pass(h, copies, kMarchCm, sel, bench.model.applied());
  check(repair.verdict[inst] == RaVerdict::kRepairable, "model verdict of instance %d %s, the case needs repairable",
        inst, ra_verdict_name(repair.verdict[inst]));
  bench.run(kMarchCm, sel, "run with a stuck cell");
  bench.wait_analysis("run with a stuck cell");
  const size_t changes = bench.changes.size();
  check(fuse_command(kCmdProgram, "PROGRAM") == kProgramOk, "PROGRAM did not end ok");
  bench.model.capture(true, repair.verdict, repair.word);
  check(bench.changes.size() == changes, "PROGRAM changed o_mem_repair");
  bench.check_status("after PROGRAM");
  bench.check_segments("segments after PROGRAM");
  bench.update("UPDATE after PROGRAM");

  // Core reset, then a retest run: its hand-over leaves the content valid
  bench.core_reset();
  h.mem(inst).clear_faults();
  h.mem(inst).add_fault("<x/0> " + std::to_string(shape.pack(0, shape.rows / 3, 0)) + ":0");
  copies = snapshot(h);
  const PassPrediction test = predict_pass(h, copies, kMarchCm, sel, bench.model.applied());
  bench.model.hand_over(test.verdict, test.word);
  const PassPrediction retest = predict_pass(h, copies, kMarchCm, sel, bench.model.applied());
  bench.run(kMarchCm | kModeRetest, sel, "retest run");
  bench.wait_analysis("retest run");
  bench.check_applied("after the retest run");
  bench.check_status("after the retest run");
  bench.check_verdicts(bench.verdicts(kRetestVerdictLo), retest.verdict, "retest pass");
  bench.update("UPDATE after the retest run");
  bench.check_segments("segments after the retest run");
}

// CR-2: after a core reset, CAPTURE takes the applied words, so a REPLACE of one
// instance and UPDATE keep every other instance's applied repair
void test_replace_after_reset() {
  Bench bench(910);
  Harness& h = *bench.h;
  const int n = bench.n();
  bench.arm_for(3 * bench.scope.size() + 30);
  bench.apply_random("random words applied");

  for (int round = 0; round < 3; ++round) {
    const std::string tag = "round " + std::to_string(round);
    bench.core_reset();
    uint32_t target = below(bench.rng, static_cast<uint32_t>(n));
    while (segment_bits(h, static_cast<int>(target)) == 0) target = (target + 1) % static_cast<uint32_t>(n);
    RepairWord word = random_word(h.shape(static_cast<int>(target)), bench.rng);
    if (chain::restrict_to(word, bench.model.spares(target)) == bench.model.applied()[target]) {
      word.rows[0].en = !word.rows[0].en;
      word.cols[0].en = !word.cols[0].en;
    }

    // Without CAPTURE the REPLACE cannot reach the wrappers
    bench.replace(target, word);
    bench.update(tag + ", UPDATE after REPLACE without CAPTURE");

    bench.capture_applied(tag + ", CAPTURE after the core reset");
    bench.replace(target, word);
    const size_t before = bench.changes.size();
    bench.update(tag + ", UPDATE after REPLACE of instance " + std::to_string(target));
    check(bench.changes.size() == before + 1 && bench.changes[before].second == (1u << target),
          "%s: UPDATE changed instances other than %u", tag.c_str(), target);
  }
}

// CAPTURE after runs: the merged word where the analysis is valid and the latest
// verdict is clean or repairable, the applied word everywhere else. Runs over every
// instance of the selection, a subset, and none (error 6), without an UPDATE between
// the last three, so the analyses keep results that differ from the applied words.
void test_capture_after_runs() {
  Bench bench(911);
  Harness& h = *bench.h;
  const int n = bench.n();
  const uint32_t sel = run_selection(h);
  const uint64_t march = march_cm_bound(h, sel);
  if (max_build) bench.scope_to(sel);
  bench.arm_for(8 * bench.scope.size() + 10, 3 * march);
  bench.apply_random("random words applied");

  // Every instance of the selection
  bench.add_faults(sel, {0, 1, 1, 1, 2});
  std::vector<MemModel> copies = snapshot(h);
  const PassPrediction all = predict_pass(h, copies, kMarchCm, sel, bench.model.applied());
  bench.need_repairable(all.verdict, 2, "run over the selection");
  bench.run(kMarchCm, sel, "run over the selection");
  bench.wait_analysis("run over the selection");
  bench.check_verdicts(bench.verdicts(kRaVerdictLo), all.verdict, "run over the selection");
  bench.capture(true, all.verdict, all.word, "CAPTURE after the run over the selection");
  bench.check_segments("captured after the run over the selection");
  bench.update("UPDATE after the run over the selection");

  // A new map over the selection, then a run over a subset of it. Every other instance
  // whose merged word differs from its applied word stays outside the subset. New
  // random words leave free spares for the map.
  bench.apply_random("second random words applied");
  bench.add_faults(sel, {1, 1, 2});
  copies = snapshot(h);
  const PassPrediction again = predict_pass(h, copies, kMarchCm, sel, bench.model.applied());
  std::vector<int> changed;
  for (int i = 0; i < n; ++i) {
    if (again.verdict[i] == RaVerdict::kRepairable && !(again.word[i] == bench.model.applied()[i])) {
      changed.push_back(i);
    }
  }
  check(changed.size() >= 2, "the model finds %zu instances with a new merged word, the case needs two",
        changed.size());
  uint32_t outside = 0;
  for (size_t k = 0; k < changed.size(); k += 2) outside |= 1u << changed[k];
  const uint32_t subset = sel & ~outside;
  const PassPrediction part = predict_pass(h, copies, kMarchCm, subset, bench.model.applied());
  bench.run(kMarchCm, sel, "run over the selection again");
  bench.wait_analysis("run over the selection again");
  bench.check_verdicts(bench.verdicts(kRaVerdictLo), again.verdict, "run over the selection again");
  bench.run(kMarchCm, subset, "run over a subset");
  bench.wait_analysis("run over a subset");
  bench.check_verdicts(bench.verdicts(kRaVerdictLo), part.verdict, "run over a subset");
  bench.capture(true, part.verdict, part.word, "CAPTURE after the run over a subset");
  bench.check_segments("captured after the run over a subset");
  note("subset 0x%08x of 0x%08x, outside it instances 0x%08x hold another merged word", subset, sel, outside);

  // INST_SEL = 0: RA_STATUS.valid rises with every verdict "not run"
  bench.run(kMarchCm, 0, "run with INST_SEL = 0");
  const uint32_t status = read_ok(h, kStatus);
  check(((status >> 8) & 0xF) == kErrNoInstance, "STATUS 0x%08x, expected error 6", status);
  check(read_ok(h, kRaStatus) == kRaValid, "RA_STATUS 0x%x after INST_SEL = 0", read_ok(h, kRaStatus));
  bench.check_verdicts(bench.verdicts(kRaVerdictLo), std::vector<RaVerdict>(n, RaVerdict::kNotRun),
                       "run with INST_SEL = 0");
  bench.capture(true, std::vector<RaVerdict>(n, RaVerdict::kNotRun), std::vector<RepairWord>(n),
                "CAPTURE after INST_SEL = 0");
  bench.check_segments("captured after INST_SEL = 0");
  bench.update("UPDATE after INST_SEL = 0");
}

// CAPTURE without valid analysis: while the search runs and after an ABORT
void test_capture_without_analysis() {
  Bench bench(912);
  Harness& h = *bench.h;
  const int n = bench.n();

  // The instance with four spare rows and two spare columns of the least depth gets
  // the long search, a second one a cell that is repairable at once
  int searcher = -1;
  int other = -1;
  for (int i = 0; i < n; ++i) {
    const InstShape& s = h.shape(i);
    if (s.spare_rows == 4 && s.spare_cols == 2 && s.rows >= 64 && s.width >= 24 &&
        (searcher < 0 || s.depth < h.shape(searcher).depth)) {
      searcher = i;
    }
  }
  check(searcher >= 0, "no instance with four spare rows and two spare columns");
  if (searcher < 0) return;
  for (int i = 0; i < n; ++i) {
    const InstShape& s = h.shape(i);
    if (i != searcher && s.spare_rows > 0 && (other < 0 || s.depth < h.shape(other).depth)) other = i;
  }
  // Write 0 and read 0 reveal the stuck-at-1 cells below in two passes over the memory
  const uint32_t sel = (1u << searcher) | (1u << other);
  const std::vector<uint64_t> program = {element(false, false, kLinear, 0, {kW0}),
                                         element(false, false, kLinear, 0, {kR0}), cmb::end()};
  const uint32_t mode = mode_of(kSrcUcode);
  const uint64_t march = march_cm_bound(h, sel);
  check(!h.load_ucode(program), "microcode load refused");
  if (max_build) bench.scope_to(sel | (1u << (n - 1)));
  bench.arm_for(4 * bench.scope.size() + 10, 3 * march);

  // Seeded spares would shorten the search, so both instances start without repair
  bench.apply_random("random words applied", sel);

  const InstShape& s = h.shape(searcher);
  std::set<uint32_t> seeded_rows;
  for (const auto& row : bench.model.applied()[searcher].rows) {
    if (row.en) seeded_rows.insert(row.addr & 0xFFFF);
  }
  std::set<uint32_t> seeded_bits;
  for (const auto& col : bench.model.applied()[searcher].cols) {
    if (col.en) seeded_bits.insert(col.bit);
  }
  // Two cells on each of eight rows, no column on two rows, avoiding the seeded lines
  uint32_t row = 40;
  for (uint32_t k = 0; k < 8; ++k, row += 3) {
    while (seeded_rows.count(row)) ++row;
    for (uint32_t b = 0; b < 2; ++b) {
      uint32_t bit = 2 * k + b + 7 * b;
      while (seeded_bits.count(bit)) bit += 1;
      h.mem(searcher).add_fault("<x/1> " + std::to_string(s.pack(0, row, k % s.colmux)) + ":" + std::to_string(bit));
    }
  }
  const InstShape& o = h.shape(other);
  uint32_t other_row = o.rows / 2;
  for (const auto& seeded : bench.model.applied()[other].rows) {
    if (seeded.en && (seeded.addr & 0xFFFF) == other_row) other_row = (other_row + 1) % o.rows;
  }
  h.mem(other).add_fault("<x/1> " + std::to_string(o.pack(0, other_row, 0)) + ":0");
  std::vector<MemModel> copies = snapshot(h);
  const PassPrediction p = predict_pass(h, copies, mode, sel, bench.model.applied(), program);
  check(p.verdict[other] == RaVerdict::kRepairable, "model verdict of instance %d %s, the case needs repairable",
        other, ra_verdict_name(p.verdict[other]));

  // CAPTURE right after done, between two RA_STATUS reads that show no valid analysis
  bench.run(mode, sel, "run with a long search");
  const size_t first = h.apb().post({false, kRaStatus});
  const size_t capture = h.apb().post({true, kChainCtrl, kCapture});
  const size_t second = h.apb().post({false, kRaStatus});
  h.apb().wait_idle();
  const auto& results = h.apb().results();
  check(!results[capture].slverr, "CAPTURE during the search refused");
  const bool missed = (results[first].rdata & kRaValid) || (results[second].rdata & kRaValid);
  check(!missed && (results[first].rdata & 2u), "RA_STATUS 0x%x and 0x%x around the CAPTURE, the case needs a "
        "running search", results[first].rdata, results[second].rdata);
  bench.model.capture(false, p.verdict, p.word);
  bench.wait_analysis("run with a long search");
  bench.check_segments("captured during the search");
  bench.check_verdicts(bench.verdicts(kRaVerdictLo), p.verdict, "run with a long search");

  // With valid analysis the same CAPTURE takes the merged word of the repairable instance
  bench.capture(true, p.verdict, p.word, "CAPTURE after the search");
  bench.check_segments("captured after the search");

  // ABORT in mid-run leaves RA_STATUS.valid at 0
  RunSpec spec;
  spec.mode = mode;
  spec.inst_sel = sel;
  check(!h.start(spec), "START refused");
  h.clock(std::max(h.shape(searcher).depth, h.shape(other).depth) / 2);
  write_ok(h, kCtrl, kAbort);
  check(h.run_until([&h] { return h.done() && !h.busy(); }, 20000), "aborted run did not end");
  h.clock(400);
  check(read_ok(h, kRaStatus) == 0, "RA_STATUS 0x%x after ABORT", read_ok(h, kRaStatus));
  bench.capture_applied("CAPTURE after ABORT");
  bench.check_segments("captured after ABORT");
  bench.update("UPDATE after ABORT");
}

// CAPTURE after a retest run takes the retest verdicts and merged words
void test_capture_after_retest() {
  Bench bench(913);
  Harness& h = *bench.h;
  const int n = bench.n();
  const uint32_t sel = run_selection(h);
  const uint64_t march = march_cm_bound(h, sel);
  if (max_build) bench.scope_to(sel);
  bench.arm_for(3 * bench.scope.size() + 10, 3 * march);
  bench.apply_random("random words applied");
  bench.add_faults(sel, {0, 1, 1, 1, 2});
  std::vector<MemModel> copies = snapshot(h);
  const std::vector<RepairWord> before = bench.model.applied();
  const PassPrediction test = predict_pass(h, copies, kMarchCm, sel, before);
  bench.need_repairable(test.verdict, 2, "test pass");
  bench.model.hand_over(test.verdict, test.word);
  const PassPrediction retest = predict_pass(h, copies, kMarchCm, sel, bench.model.applied());
  uint32_t differ = 0;
  for (int i = 0; i < n; ++i) {
    if (!(bench.model.applied()[i] == before[i])) differ |= 1u << i;
  }

  // The hand-over changes every instance that takes a new word in one cycle
  const size_t changes = bench.changes.size();
  bench.run(kMarchCm | kModeRetest, sel, "retest run");
  bench.wait_analysis("retest run");
  const size_t seen = bench.changes.size() - changes;
  check(seen == (differ ? 1u : 0u), "o_mem_repair changed in %zu cycles during the retest run", seen);
  if (seen == 1 && differ) {
    check(bench.changes[changes].second == differ, "hand-over changed instances 0x%08x, expected 0x%08x",
          bench.changes[changes].second, differ);
  }
  bench.check_applied("after the retest run");
  bench.check_status("after the retest run");
  bench.check_verdicts(bench.verdicts(kRaVerdictLo), test.verdict, "test pass");
  bench.check_verdicts(bench.verdicts(kRetestVerdictLo), retest.verdict, "retest pass");
  bench.capture(true, retest.verdict, retest.word, "CAPTURE after the retest run");
  bench.check_segments("captured after the retest run");
  bench.update("UPDATE after the retest run");
}

// Busy of every command against the specification, refusals while a rotation runs
void test_busy_bounds() {
  Bench bench(914);
  Harness& h = *bench.h;
  const int n = bench.n();
  bench.arm_for(4 * n + 40);
  const uint32_t length = bench.model.length();

  // Shortest of the upper estimates and longest of the lower estimates
  struct Span {
    uint64_t shortest = ~0ull;
    uint64_t longest = 0;
  };
  Span spans[4];
  auto measure = [&](int slot, uint32_t command) {
    const ChainCommand result = chain_run(h, command, std::string("measured ") + chain_command_name(command));
    spans[slot].shortest = std::min(spans[slot].shortest, result.busy_at_most());
    spans[slot].longest = std::max(spans[slot].longest, result.busy_at_least());
    return result;
  };

  for (int k = 0; k < 4; ++k) {
    measure(0, kCapture);
    bench.model.capture(false, std::vector<RaVerdict>(n, RaVerdict::kNotRun), std::vector<RepairWord>(n));
    const uint32_t inst = below(bench.rng, static_cast<uint32_t>(n));
    write_ok(h, kChainInst, inst);
    bench.model.write_inst(inst);
    measure(1, kChainShift);
    bench.model.shift();
    check(read_window(h) == bench.model.window(), "window after the measured SHIFT of instance %u", inst);
    const RepairWord word = random_word(h.shape(static_cast<int>(inst)), bench.rng);
    write_window(h, Master::kApb, word);
    bench.model.write_window(word);
    measure(2, kChainReplace);
    bench.model.replace();
    const size_t before = bench.changes.size();
    const ChainCommand update = measure(3, kChainUpdate);
    bench.model.update();
    if (bench.changes.size() > before) {
      check(bench.changes[before].first > update.accepted_cycle &&
                bench.changes[before].first - update.accepted_cycle <= chain::kUpdateApply,
            "o_mem_repair changed %llu cycles after UPDATE was accepted",
            static_cast<unsigned long long>(bench.changes[before].first - update.accepted_cycle));
    }
  }
  bench.check_applied("after the measured commands");

  // A rotation is CHAIN_LEN + 1 shifts, one hop per cycle, and busy covers it
  check(spans[1].shortest >= chain::rotation_shifts(length) && spans[2].shortest >= chain::rotation_shifts(length),
        "SHIFT busy at most %llu and REPLACE at most %llu cycles, shorter than a rotation of %llu shifts",
        static_cast<unsigned long long>(spans[1].shortest), static_cast<unsigned long long>(spans[2].shortest),
        static_cast<unsigned long long>(chain::rotation_shifts(length)));
  const char* names[4] = {"CAPTURE", "SHIFT", "REPLACE", "UPDATE"};
  for (int k = 0; k < 4; ++k) {
    note("%s busy between %llu and %llu cycles (bound %llu)", names[k],
         static_cast<unsigned long long>(spans[k].longest), static_cast<unsigned long long>(spans[k].shortest),
         static_cast<unsigned long long>(chain_busy_bound(h, k == 0 ? kCapture : k == 1 ? kChainShift
                                                          : k == 2 ? kChainReplace : kChainUpdate)));
  }

  // Refusals while a SHIFT runs
  write_ok(h, kChainInst, 0);
  bench.model.write_inst(0);
  const size_t index = h.apb().post({true, kChainCtrl, kChainShift});
  h.apb().wait_idle();
  check(!h.apb().results()[index].slverr, "SHIFT refused");
  bench.model.shift();
  for (const uint32_t command : {kCapture, kChainShift, kChainUpdate, kChainReplace}) {
    expect_write_refused(h, kChainCtrl, command, "while SHIFT runs");
  }
  expect_write_refused(h, kChainInst, 3, "while SHIFT runs");
  for (uint32_t w = 0; w < 3; ++w) expect_write_refused(h, kChainWord + w, 0x1234, "while SHIFT runs");
  expect_write_refused(h, kCtrl, kStart, "while SHIFT runs");
  expect_write_refused(h, kFuseCmd, kCmdLoad, "while SHIFT runs");
  const uint32_t busy = read_ok(h, kChainStatus);
  check(busy & kChainBusy, "CHAIN_STATUS 0x%x, the SHIFT ended before the refusals were checked", busy);
  wait_chain_idle(h);
  check(read_window(h) == bench.model.window(), "window after the SHIFT with refused writes");
  check(read_ok(h, kChainInst) == 0, "CHAIN_INST changed by a refused write");
  bench.check_status("after the SHIFT with refused writes");
}

}  // namespace

int main(int argc, char** argv) {
  Arguments arguments(argc, argv);
  max_build = arguments.flag("max");
  std::vector<Case> cases = {
      {"chain_length", test_chain_length},
      {"replace_shift_update", test_replace_shift_update},
      {"full_rotation", test_full_rotation},
      {"absent_fields", test_absent_fields},
      {"valid_after_resets", test_valid_after_resets},
      {"valid_after_loads", test_valid_after_loads},
      {"valid_after_program_and_retest", test_valid_after_program_and_retest},
      {"replace_after_reset", test_replace_after_reset},
      {"capture_after_runs", test_capture_after_runs},
      {"capture_without_analysis", test_capture_without_analysis},
      {"capture_after_retest", test_capture_after_retest},
      {"busy_bounds", test_busy_bounds},
  };
  if (max_build) {
    cases.insert(cases.begin() + 4, {"no_spares", test_no_spares});
  } else {
    cases.insert(cases.begin() + 4, {"inst_out_of_range", test_inst_out_of_range});
  }
  CaseHooks hooks;
  hooks.before = [] { harness_assertions = 0; };
  hooks.after = [] {
    check(harness_assertions == 0, "%llu assertion errors", static_cast<unsigned long long>(harness_assertions));
  };
  return run_selected(arguments.names(), cases, {}, hooks);
}

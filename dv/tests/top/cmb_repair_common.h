#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "cmb_fuse_image.h"
#include "cmb_ra_model.h"
#include "cmb_test_common.h"

namespace cmb::test {

// FIELDS
constexpr uint32_t kModeRetest = 1u << 16;
constexpr uint32_t kRetryReset = 0x0303;  // FUSE_RETRY at reset

enum FuseResult : uint32_t { kResNone, kResOk, kResNothing, kResNoRoom, kResVerify, kResCorrupt };
inline uint32_t result_of(uint32_t status) { return (status >> 12) & 0x7u; }
inline uint32_t attempts_of(uint32_t status) { return (status >> 8) & 0xFu; }
inline uint32_t verdict_field(uint32_t reg, int inst) { return (reg >> (2 * (inst % 16))) & 3u; }

// REGISTER ACCESS
// APB write, the cycle in which PREADY was sampled, or 0 when refused
inline uint64_t apb_write_cycle(Harness& h, uint32_t addr, uint32_t data) {
  const size_t index = h.apb().post({true, addr, data});
  h.apb().wait_idle();
  const ApbBfm::Transfer& transfer = h.apb().results()[index];
  if (!transfer.done || transfer.slverr || transfer.timeout) return 0;
  return transfer.end_cycle;
}

// Polls CHAIN_STATUS over APB until busy falls, returns the cycle of the first idle read
inline uint64_t poll_chain_idle(Harness& h, uint64_t limit) {
  const uint64_t end = h.cycle() + limit;
  while (h.cycle() < end) {
    const size_t index = h.apb().post({false, kChainStatus});
    h.apb().wait_idle();
    const ApbBfm::Transfer& transfer = h.apb().results()[index];
    if (transfer.done && !transfer.slverr && !(transfer.rdata & kChainBusy)) return transfer.end_cycle;
  }
  check(false, "CHAIN_STATUS.busy still set after %llu cycles", (unsigned long long)limit);
  return 0;
}

// Fuse timing registers and the macro model together
inline void set_fuse_timing(Harness& h, uint32_t sense, uint32_t pulse, uint32_t retry) {
  write_ok(h, Master::kApb, kFuseSense, sense);
  write_ok(h, Master::kApb, kFusePulse, pulse);
  write_ok(h, Master::kApb, kFuseRetry, retry);
  h.fuse().sense_cycles = sense;
  h.fuse().pulse_cycles = pulse;
}

// REPAIR WORDS
inline std::string text_of(const RepairWord& word) {
  std::string text;
  char item[48];
  for (int k = 0; k < 4; ++k) {
    if (!word.rows[k].en && word.rows[k].addr == 0) continue;
    std::snprintf(item, sizeof(item), "%sR%d=%s%x.%u", text.empty() ? "" : " ", k,
                  word.rows[k].en ? "" : "off:", word.rows[k].addr >> 16, word.rows[k].addr & 0xFFFF);
    text += item;
  }
  for (int k = 0; k < 2; ++k) {
    if (!word.cols[k].en && word.cols[k].bit == 0) continue;
    std::snprintf(item, sizeof(item), "%sC%d=%sb%u", text.empty() ? "" : " ", k,
                  word.cols[k].en ? "" : "off:", word.cols[k].bit);
    text += item;
  }
  return text.empty() ? "none" : text;
}

// Field compare, cheap enough for a check on every edge
inline bool same_word(const RepairWord& a, const RepairWord& b) {
  for (int k = 0; k < 4; ++k)
    if (a.rows[k].en != b.rows[k].en || a.rows[k].addr != b.rows[k].addr) return false;
  for (int k = 0; k < 2; ++k)
    if (a.cols[k].en != b.cols[k].en || a.cols[k].bit != b.cols[k].bit) return false;
  return true;
}

inline std::vector<RepairWord> applied_words(Harness& h) {
  std::vector<RepairWord> words;
  for (int i = 0; i < h.num_inst(); ++i) words.push_back(h.mem_port(i).repair);
  return words;
}

// Instances whose o_mem_repair differs from `last`, which then holds the new words
inline uint32_t changed_instances(Harness& edge, std::vector<RepairWord>& last) {
  uint32_t changed = 0;
  for (int i = 0; i < edge.num_inst(); ++i) {
    if (!same_word(edge.mem_port(i).repair, last[i])) changed |= 1u << i;
    last[i] = edge.mem_port(i).repair;
  }
  return changed;
}

// Random legal word, at least one spare of the instance enabled
inline RepairWord random_repair(const InstShape& shape, uint64_t& rng) {
  RepairWord word;
  bool enabled = shape.spare_rows + shape.spare_cols == 0;
  while (!enabled) {
    for (uint32_t k = 0; k < shape.spare_rows; ++k) {
      word.rows[k].en = splitmix(rng) & 1u;
      const uint32_t bank = static_cast<uint32_t>(splitmix(rng) % shape.banks);
      const uint32_t row = static_cast<uint32_t>(splitmix(rng) % shape.rows);
      word.rows[k].addr = (bank << 16) | row;
      enabled |= word.rows[k].en;
    }
    for (uint32_t k = 0; k < shape.spare_cols; ++k) {
      word.cols[k].en = splitmix(rng) & 1u;
      word.cols[k].bit = static_cast<uint32_t>(splitmix(rng) % shape.width);
      enabled |= word.cols[k].en;
    }
  }
  return word;
}

// FUSE IMAGES
// One to three records in instance order
inline std::vector<fuse::Record> random_segment(Harness& h, uint64_t& rng) {
  const int count = 1 + static_cast<int>(splitmix(rng) % 3);
  std::set<uint32_t> instances;
  while (static_cast<int>(instances.size()) < count) {
    instances.insert(static_cast<uint32_t>(splitmix(rng) % h.num_inst()));
  }
  std::vector<fuse::Record> records;
  for (const uint32_t inst : instances) records.push_back({inst, random_repair(h.shape(inst), rng)});
  return records;
}

inline fuse::Array flipped(const fuse::Array& array, uint32_t word, const std::vector<int>& bits) {
  fuse::Array result = array;
  for (const int bit : bits) result[word] ^= uint64_t(1) << bit;
  return result;
}

inline std::vector<int> distinct_bits(uint64_t& rng, int count) {
  std::vector<int> bits;
  while (static_cast<int>(bits.size()) < count) {
    const int bit = static_cast<int>(splitmix(rng) % fuse::kWordBits);
    if (std::find(bits.begin(), bits.end(), bit) == bits.end()) bits.push_back(bit);
  }
  return bits;
}

// PASS PREDICTION
// The reference model runs the pass on copies of the memories with the applied
// repair, and the analysis model takes the failing reads of each instance in order.
struct PassPrediction {
  RunOutcome outcome;
  std::vector<RaVerdict> verdict;
  std::vector<RepairWord> word;            // merged word, zero when not run
  std::vector<std::vector<RaCell>> cells;  // distinct failing cells of the pass
  std::vector<RepairWord> captured;        // what CAPTURE loads after this pass
};

inline PassPrediction predict_pass(Harness& h, std::vector<MemModel>& copies, RunConfig config,
                                   const std::vector<RepairWord>& applied) {
  config.mode &= ~kModeRetest;
  std::vector<InstShape> shapes;
  std::vector<MemModel*> pointers;
  for (int i = 0; i < h.num_inst(); ++i) {
    shapes.push_back(h.shape(i));
    copies[i].set_repair(applied[i]);
    pointers.push_back(&copies[i]);
  }
  PassPrediction p;
  p.outcome = RefModel(shapes).run(config, pointers);

  const int n = h.num_inst();
  p.verdict.assign(n, RaVerdict::kNotRun);
  p.word.assign(n, RepairWord{});
  p.cells.assign(n, {});
  p.captured = applied;
  std::vector<std::vector<RaRead>> reads(n);
  for (const FailRecord& fail : p.outcome.fails) {
    RaRead read;
    read.row = (fail.bank << 16) | fail.row;
    read.col = fail.col;
    read.bits = fail.bits & Bits::ones(static_cast<int>(std::min<uint32_t>(shapes[fail.inst].width, 144)));
    reads[fail.inst].push_back(read);
  }
  for (int i = 0; i < n; ++i) {
    if (!((config.inst_sel >> i) & 1u) || p.outcome.err_code != 0) continue;
    RaModel analysis(ra_shape_of(shapes[i]));
    analysis.pass_start(applied[i]);
    for (const RaRead& read : reads[i]) analysis.read(read);
    analysis.seal();
    p.verdict[i] = analysis.verdict();
    p.word[i] = analysis.word();
    p.cells[i] = ra_cells_of(reads[i]);
    if (p.verdict[i] == RaVerdict::kClean || p.verdict[i] == RaVerdict::kRepairable) {
      p.captured[i] = p.word[i];
    }
  }
  return p;
}

inline PassPrediction predict_pass(Harness& h, std::vector<MemModel>& copies, uint32_t mode, uint32_t sel,
                                   const std::vector<RepairWord>& applied,
                                   const std::vector<uint64_t>& program = {}) {
  return predict_pass(h, copies, make_config(h, mode, sel, program), applied);
}

// MODE.retest runs the test pass, then the retest pass with the words that CAPTURE
// and UPDATE applied after it
struct RetestPrediction {
  PassPrediction test;
  PassPrediction retest;
  std::vector<RepairWord> seed;  // applied before the test pass
};

inline RetestPrediction predict_retest(Harness& h, const RunConfig& config,
                                       const std::vector<RepairWord>& applied) {
  std::vector<MemModel> copies = snapshot(h);
  RetestPrediction r;
  r.seed = applied;
  r.test = predict_pass(h, copies, config, r.seed);
  r.retest = predict_pass(h, copies, config, r.test.captured);
  return r;
}

}  // namespace cmb::test

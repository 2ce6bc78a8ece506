#pragma once

#include <cstdint>
#include <vector>

#include "cmb_mem_model.h"
#include "cmb_ra_model.h"

namespace cmb {
namespace chain {

// SEGMENT LAYOUT
constexpr uint32_t kRowFieldBits = 19;  // {en, bank[1:0], row[15:0]}
constexpr uint32_t kColFieldBits = 9;   // {en, bit[7:0]}
constexpr uint32_t kWordBits = 94;      // repair_word_t
constexpr uint32_t kColBase = 76;       // first column field in repair_word_t

struct Spares {
  uint32_t rows = 0;
  uint32_t cols = 0;
};

inline Spares spares_of(const InstShape& shape) { return {shape.spare_rows, shape.spare_cols}; }

inline uint32_t segment_length(const Spares& spares) {
  return kRowFieldBits * spares.rows + kColFieldBits * spares.cols;
}

inline uint32_t chain_length(const std::vector<Spares>& spares) {
  uint32_t length = 0;
  for (const Spares& item : spares) length += segment_length(item);
  return length;
}

// Bit 0 of a segment leaves it first
using Segment = std::vector<bool>;

Segment compress(const RepairWord& word, const Spares& spares);
RepairWord expand(const Segment& segment, const Spares& spares);

// The word with the fields of absent spares cleared
RepairWord restrict_to(const RepairWord& word, const Spares& spares);

// Every field of the spares present set to ones, the others 0
RepairWord present_fields(const Spares& spares);

// BOUNDS
// Busy cycles from the cycle after the command is accepted
constexpr uint64_t kCaptureBusy = 8;
constexpr uint64_t kUpdateBusy = 8;
constexpr uint64_t kUpdateApply = 8;  // accept to the o_mem_repair change
constexpr uint32_t kCommandLatency = 3;
inline uint64_t rotation_busy(uint32_t chain_len) { return uint64_t(chain_len) + 16; }
inline uint64_t rotation_shifts(uint32_t chain_len) { return uint64_t(chain_len) + 1; }

// CHAIN
// Segments, window, CHAIN_INST, status flags and the applied words of every
// wrapper, as the host sees them between commands.
class ChainModel {
 public:
  explicit ChainModel(const std::vector<Spares>& spares);

  size_t instances() const { return spares_.size(); }
  uint32_t length() const { return chain_length(spares_); }
  const Spares& spares(size_t inst) const { return spares_.at(inst); }

  // Resets
  void core_reset();
  void power_on_reset();

  // Host registers
  void write_inst(uint32_t inst);
  void write_window(const RepairWord& word);
  uint32_t inst() const { return inst_; }
  const RepairWord& window() const { return window_; }

  // Commands. UPDATE returns false when it is refused.
  void capture(bool analysis_valid, const std::vector<RaVerdict>& latest,
               const std::vector<RepairWord>& merged);
  void shift();
  void replace();
  bool update();

  // Fuse load: the clear of an attempt, then the update of a good image
  void load_clear();
  void load_good(const std::vector<RepairWord>& words);

  // Retest hand-over: capture with the test verdicts, then update
  void hand_over(const std::vector<RaVerdict>& test, const std::vector<RepairWord>& merged);

  RepairWord segment(size_t inst) const { return expand(segments_.at(inst), spares_.at(inst)); }
  std::vector<RepairWord> segments() const;
  const std::vector<RepairWord>& applied() const { return applied_; }
  void set_applied(const std::vector<RepairWord>& words);

  bool valid() const { return valid_; }
  bool captured() const { return captured_; }
  bool window_holds() const { return window_flag_; }
  uint32_t status() const;  // CHAIN_STATUS while idle

 private:
  std::vector<Spares> spares_;
  std::vector<Segment> segments_;
  std::vector<RepairWord> applied_;
  RepairWord window_;
  uint32_t inst_ = 0;
  bool valid_ = false;
  bool captured_ = false;
  bool window_flag_ = false;

  void clear_segments();
};

}  // namespace chain
}  // namespace cmb

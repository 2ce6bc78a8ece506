#include "cmb_chain_model.h"

#include <stdexcept>

namespace cmb {
namespace chain {

namespace {

constexpr uint32_t kRowAddrBits = kRowFieldBits - 1;
constexpr uint32_t kColBitBits = kColFieldBits - 1;

void put(Segment& segment, uint32_t value, uint32_t bits) {
  for (uint32_t b = 0; b < bits; ++b) segment.push_back((value >> b) & 1u);
}

uint32_t take(const Segment& segment, size_t& position, uint32_t bits) {
  uint32_t value = 0;
  for (uint32_t b = 0; b < bits; ++b) value |= uint32_t(segment.at(position++)) << b;
  return value;
}

}  // namespace

// LAYOUT
Segment compress(const RepairWord& word, const Spares& spares) {
  Segment segment;
  segment.reserve(segment_length(spares));
  for (uint32_t k = 0; k < spares.rows; ++k) {
    put(segment, word.rows[k].addr, kRowAddrBits);
    put(segment, word.rows[k].en, 1);
  }
  for (uint32_t k = 0; k < spares.cols; ++k) {
    put(segment, word.cols[k].bit, kColBitBits);
    put(segment, word.cols[k].en, 1);
  }
  return segment;
}

RepairWord expand(const Segment& segment, const Spares& spares) {
  if (segment.size() != segment_length(spares)) throw std::logic_error("segment length differs from its spares");
  RepairWord word;
  size_t position = 0;
  for (uint32_t k = 0; k < spares.rows; ++k) {
    word.rows[k].addr = take(segment, position, kRowAddrBits);
    word.rows[k].en = take(segment, position, 1) != 0;
  }
  for (uint32_t k = 0; k < spares.cols; ++k) {
    word.cols[k].bit = take(segment, position, kColBitBits);
    word.cols[k].en = take(segment, position, 1) != 0;
  }
  return word;
}

RepairWord restrict_to(const RepairWord& word, const Spares& spares) {
  return expand(compress(word, spares), spares);
}

RepairWord present_fields(const Spares& spares) {
  RepairWord word;
  for (uint32_t k = 0; k < spares.rows; ++k) word.rows[k] = {true, (1u << kRowAddrBits) - 1};
  for (uint32_t k = 0; k < spares.cols; ++k) word.cols[k] = {true, (1u << kColBitBits) - 1};
  return word;
}

// CHAIN
ChainModel::ChainModel(const std::vector<Spares>& spares)
    : spares_(spares), applied_(spares.size()) {
  clear_segments();
}

void ChainModel::clear_segments() {
  segments_.clear();
  for (const Spares& item : spares_) segments_.emplace_back(segment_length(item), false);
}

void ChainModel::core_reset() {
  clear_segments();
  window_ = RepairWord{};
  inst_ = 0;
  valid_ = false;
  captured_ = false;
  window_flag_ = false;
}

void ChainModel::power_on_reset() {
  core_reset();
  applied_.assign(spares_.size(), RepairWord{});
}

void ChainModel::write_inst(uint32_t inst) {
  inst_ = inst & 0x1Fu;
  window_flag_ = false;
}

void ChainModel::write_window(const RepairWord& word) {
  window_ = word;
  window_flag_ = false;
}

void ChainModel::capture(bool analysis_valid, const std::vector<RaVerdict>& latest,
                         const std::vector<RepairWord>& merged) {
  for (size_t i = 0; i < spares_.size(); ++i) {
    const bool take_merged = analysis_valid &&
                             (latest.at(i) == RaVerdict::kClean || latest.at(i) == RaVerdict::kRepairable);
    segments_[i] = compress(take_merged ? merged.at(i) : applied_[i], spares_[i]);
  }
  valid_ = true;
  captured_ = true;
  window_flag_ = false;
}

void ChainModel::shift() {
  window_flag_ = false;
  if (inst_ >= spares_.size()) return;
  window_ = segment(inst_);
  window_flag_ = true;
}

void ChainModel::replace() {
  window_flag_ = false;
  if (inst_ >= spares_.size()) return;
  segments_[inst_] = compress(window_, spares_[inst_]);
  window_flag_ = true;
}

bool ChainModel::update() {
  if (!valid_) return false;
  applied_ = segments();
  captured_ = false;
  return true;
}

void ChainModel::load_clear() {
  clear_segments();
  valid_ = false;
  captured_ = false;
  window_flag_ = false;
}

void ChainModel::load_good(const std::vector<RepairWord>& words) {
  for (size_t i = 0; i < spares_.size(); ++i) segments_[i] = compress(words.at(i), spares_[i]);
  valid_ = true;
  applied_ = segments();
  captured_ = false;
  window_flag_ = false;
}

void ChainModel::hand_over(const std::vector<RaVerdict>& test, const std::vector<RepairWord>& merged) {
  capture(true, test, merged);
  update();
}

std::vector<RepairWord> ChainModel::segments() const {
  std::vector<RepairWord> words;
  for (size_t i = 0; i < spares_.size(); ++i) words.push_back(segment(i));
  return words;
}

void ChainModel::set_applied(const std::vector<RepairWord>& words) {
  applied_.clear();
  for (size_t i = 0; i < spares_.size(); ++i) applied_.push_back(restrict_to(words.at(i), spares_[i]));
}

uint32_t ChainModel::status() const {
  return (window_flag_ ? 1u << 1 : 0u) | (captured_ ? 1u << 2 : 0u) | (valid_ ? 1u << 3 : 0u);
}

}  // namespace chain
}  // namespace cmb

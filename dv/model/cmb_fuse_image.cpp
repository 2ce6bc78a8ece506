#include "cmb_fuse_image.h"

#include <algorithm>
#include <cstdio>
#include <stdexcept>

namespace cmb {
namespace fuse {

namespace {

// Hsiao (39,32) columns of data bits 0 to 31
constexpr uint8_t kColumns[kDataBits] = {
    0x07, 0x0B, 0x0D, 0x0E, 0x13, 0x15, 0x16, 0x19, 0x1A, 0x1C, 0x23, 0x25, 0x26, 0x29, 0x2A, 0x2C,
    0x31, 0x32, 0x34, 0x38, 0x43, 0x45, 0x46, 0x49, 0x4A, 0x4C, 0x51, 0x52, 0x54, 0x58, 0x61, 0x62};

constexpr uint32_t kCrcReflected = 0x82F63B78;  // 0x1EDC6F41 bit reversed

uint32_t sat8(uint32_t value) { return std::min<uint32_t>(value, 255); }

// Repair word bits 31:0, 63:32 and 93:64 as three data words
std::array<uint32_t, 3> repair_words(const RepairWord& repair) {
  const Bits packed = repair.packed();
  return {static_cast<uint32_t>(packed.w[0]), static_cast<uint32_t>(packed.w[0] >> 32),
          static_cast<uint32_t>(packed.w[1] & 0x3FFFFFFF)};
}

RepairWord repair_from_words(uint32_t low, uint32_t middle, uint32_t high) {
  Bits packed;
  packed.w[0] = uint64_t(low) | (uint64_t(middle) << 32);
  packed.w[1] = high & 0x3FFFFFFF;
  return RepairWord::from_packed(packed);
}

}  // namespace

// WORD CODE

uint8_t column(int data_bit) { return kColumns[data_bit]; }

uint8_t check_bits(uint32_t data) {
  uint8_t check = 0;
  for (int j = 0; j < kDataBits; ++j) {
    if ((data >> j) & 1u) check ^= kColumns[j];
  }
  return check;
}

uint64_t encode(uint32_t data) {
  return uint64_t(data) | (uint64_t(check_bits(data)) << kDataBits);
}

Decoded decode(uint64_t raw) {
  Decoded result;
  raw &= kWordMask;
  const uint32_t data = static_cast<uint32_t>(raw);
  const uint8_t stored = static_cast<uint8_t>(raw >> kDataBits);
  result.syndrome = check_bits(data) ^ stored;
  result.data = data;
  if (result.syndrome == 0) return result;

  for (int c = 0; c < kCheckBits; ++c) {
    if (result.syndrome == (1u << c)) {
      result.kind = Decoded::Kind::kCorrected;
      result.bit = kDataBits + c;
      return result;
    }
  }
  for (int j = 0; j < kDataBits; ++j) {
    if (result.syndrome == kColumns[j]) {
      result.kind = Decoded::Kind::kCorrected;
      result.bit = j;
      result.data = data ^ (1u << j);
      return result;
    }
  }
  result.kind = Decoded::Kind::kUncorrectable;
  return result;
}

bool is_blank(uint64_t raw) { return __builtin_popcountll(raw & kWordMask) <= 1; }

bool is_void(uint64_t raw) { return __builtin_popcountll(~raw & kWordMask) <= 1; }

// CRC

uint32_t crc32c(const uint8_t* bytes, size_t count) {
  uint32_t crc = 0xFFFFFFFF;
  for (size_t k = 0; k < count; ++k) {
    crc ^= bytes[k];
    for (int b = 0; b < 8; ++b) crc = (crc >> 1) ^ ((crc & 1u) ? kCrcReflected : 0u);
  }
  return crc ^ 0xFFFFFFFF;
}

uint8_t crc8(const uint8_t* bytes, size_t count) {
  uint8_t crc = 0;
  for (size_t k = 0; k < count; ++k) {
    crc ^= bytes[k];
    for (int b = 0; b < 8; ++b) {
      crc = static_cast<uint8_t>((crc << 1) ^ ((crc & 0x80u) ? 0x07u : 0u));
    }
  }
  return crc;
}

uint32_t crc32c_words(const std::vector<uint32_t>& words) {
  std::vector<uint8_t> bytes;
  for (const uint32_t word : words) {
    for (int k = 0; k < 4; ++k) bytes.push_back(static_cast<uint8_t>(word >> (8 * k)));
  }
  return crc32c(bytes.data(), bytes.size());
}

// IMAGE

uint32_t segment_length(size_t records) { return static_cast<uint32_t>(4 * records + 3); }

uint8_t length_check(uint32_t length) {
  const uint8_t byte = static_cast<uint8_t>(length);
  return crc8(&byte, 1);
}

uint32_t header_data(uint32_t length) {
  return (kHeaderTag << 16) | (uint32_t(length_check(length)) << 8) | (length & 0xFF);
}

bool valid_header(uint32_t data) {
  const uint32_t length = data & 0xFF;
  return (data >> 16) == kHeaderTag && length >= kMinLength && (length - 3) % 4 == 0 &&
         ((data >> 8) & 0xFF) == length_check(length);
}

std::vector<uint32_t> segment_data(const std::vector<Record>& records) {
  const uint32_t length = segment_length(records.size());
  std::vector<uint32_t> words;
  words.push_back(header_data(length));
  for (const Record& record : records) {
    words.push_back(record.inst);
    for (const uint32_t word : repair_words(record.repair)) words.push_back(word);
  }
  words.push_back(crc32c_words(words));
  words.push_back(kCommit);
  return words;
}

void Image::append(const std::vector<Record>& records) {
  const std::vector<uint32_t> words = segment_data(records);
  if (end + words.size() > kWords) throw std::length_error("segment does not fit");
  starts.push_back(end);
  for (const uint32_t word : words) raw[end++] = encode(word);
}

void Image::append_void() {
  if (end >= kWords) throw std::length_error("void word does not fit");
  raw[end++] = kWordMask;
}

void Image::append_interrupted(const std::vector<Record>& records, uint32_t words_written) {
  const std::vector<uint32_t> words = segment_data(records);
  if (end + words.size() > kWords) throw std::length_error("segment does not fit");
  if (words_written >= words.size()) throw std::invalid_argument("interrupted segment is complete");
  starts.push_back(end);
  for (uint32_t k = 0; k < words_written; ++k) raw[end + k] = encode(words[k]);
  end += static_cast<uint32_t>(words.size());
}

// LOAD MODEL

RepairWord chain_word(const RepairWord& word, const InstSpares& spares) {
  RepairWord kept;
  for (uint32_t k = 0; k < spares.rows && k < 4; ++k) {
    kept.rows[k].en = word.rows[k].en;
    kept.rows[k].addr = word.rows[k].addr & 0x3FFFF;
  }
  for (uint32_t k = 0; k < spares.cols && k < 2; ++k) {
    kept.cols[k].en = word.cols[k].en;
    kept.cols[k].bit = word.cols[k].bit & 0xFF;
  }
  return kept;
}

uint32_t segment_bits(const InstSpares& spares) { return 19 * spares.rows + 9 * spares.cols; }

uint32_t chain_length(const std::vector<InstSpares>& spares) {
  uint32_t length = 0;
  for (const InstSpares& item : spares) length += segment_bits(item);
  return length;
}

uint32_t LoadResult::fuse_image_reg() const {
  return (end & 0x1FF) | (sat8(segments) << 16) | (sat8(records) << 24);
}

bool record_legal(const Record& record, const std::vector<InstSpares>& spares) {
  if (record.inst >= spares.size()) return false;
  const InstSpares& have = spares[record.inst];
  for (uint32_t k = have.rows; k < 4; ++k) {
    if (record.repair.rows[k].en) return false;
  }
  for (uint32_t k = have.cols; k < 2; ++k) {
    if (record.repair.cols[k].en) return false;
  }
  return true;
}

LoadResult load(const Array& raw, const std::vector<InstSpares>& spares) {
  LoadResult result;
  result.applied.assign(spares.size(), RepairWord());
  std::vector<Record> records;
  char text[160];
  const auto corrupt = [&](const char* format, uint32_t position) {
    std::snprintf(text, sizeof(text), format, position);
    result.image = LoadResult::Class::kCorrupt;
    result.reason = text;
    result.segments = 0;
    result.records = 0;
    result.applied.assign(spares.size(), RepairWord());
    return result;
  };

  bool all_blank = true;
  bool all_void = true;
  for (const uint64_t word : raw) {
    all_blank &= is_blank(word);
    all_void &= is_void(word);
  }

  uint32_t p = 0;
  result.end = kWords;
  while (p < kWords) {
    // Image end
    result.read.push_back(p);
    if (is_blank(raw[p])) {
      for (uint32_t q = p + 1; q < kWords; ++q) result.read.push_back(q);
      for (uint32_t q = p; q < kWords; ++q) {
        if (!is_blank(raw[q])) return corrupt("word %u past the image end is not blank", q);
      }
      result.end = p;
      break;
    }

    // Void header position
    if (is_void(raw[p])) {
      result.void_word = true;
      ++p;
      continue;
    }

    // Header
    const Decoded header = decode(raw[p]);
    if (!header.ok()) return corrupt("header at %u uncorrectable", p);
    if (!valid_header(header.data)) return corrupt("word %u is no valid header", p);
    const uint32_t length = header.data & 0xFF;
    if (p + length > kWords) return corrupt("segment at %u runs past the array", p);
    const uint32_t commit = p + length - 1;

    // Interrupted segment, skipped unread
    result.read.push_back(commit);
    if (is_blank(raw[commit])) {
      result.interrupted = true;
      p += length;
      continue;
    }

    // Committed segment. Its rotation may start before a later check fails, so
    // it counts towards the cycle bound from here on.
    ++result.streamed;
    for (uint32_t q = p + 1; q < commit; ++q) result.read.push_back(q);
    const Decoded commit_word = decode(raw[commit]);
    if (!commit_word.ok() || commit_word.data != kCommit)
      return corrupt("bad commit word at %u", commit);
    std::vector<uint32_t> data;
    for (uint32_t q = p; q + 1 < p + length; ++q) {
      const Decoded word = decode(raw[q]);
      if (!word.ok()) return corrupt("word %u uncorrectable", q);
      data.push_back(word.data);
    }
    const uint32_t crc = data.back();
    data.pop_back();
    if (crc32c_words(data) != crc) return corrupt("CRC mismatch in the segment at %u", p);
    std::vector<Record> segment;
    for (uint32_t m = 0; m < (length - 3) / 4; ++m) {
      Record record;
      record.inst = data[1 + 4 * m];
      record.repair = repair_from_words(data[2 + 4 * m], data[3 + 4 * m], data[4 + 4 * m]);
      if (record.inst >= spares.size())
        return corrupt("record instance past the build in segment %u", p);
      if (!segment.empty() && record.inst <= segment.back().inst)
        return corrupt("records out of instance order in segment %u", p);
      if (!record_legal(record, spares))
        return corrupt("record enables a missing spare in segment %u", p);
      segment.push_back(record);
    }
    records.insert(records.end(), segment.begin(), segment.end());
    ++result.segments;
    p += length;
  }

  if (all_blank) {
    result.image = LoadResult::Class::kBlank;
    result.end = 0;
    return result;
  }
  if (all_void) return corrupt("array of void words only, last at %u", kWords - 1);

  result.image = LoadResult::Class::kGood;
  result.records = static_cast<uint32_t>(records.size());
  for (const Record& record : records)
    result.applied[record.inst] = chain_word(record.repair, spares[record.inst]);
  return result;
}

std::vector<RepairWord> merge(const std::vector<std::vector<Record>>& segments, size_t instances) {
  std::vector<RepairWord> applied(instances);
  for (const auto& segment : segments) {
    for (const Record& record : segment) applied.at(record.inst) = record.repair;
  }
  return applied;
}

std::vector<RepairWord> merge(const std::vector<std::vector<Record>>& segments,
                              const std::vector<InstSpares>& spares) {
  std::vector<RepairWord> applied = merge(segments, spares.size());
  for (size_t i = 0; i < spares.size(); ++i) applied[i] = chain_word(applied[i], spares[i]);
  return applied;
}

// CYCLE BOUNDS

uint64_t attempt_cycles(uint32_t sense, uint32_t streamed, uint32_t chain_len) {
  const uint64_t strobe = sense == 0 ? 1 : sense;
  return uint64_t(kWords) * (strobe + 3) + 4 + uint64_t(streamed) * (chain_len + 16);
}

uint64_t load_cycles(const LoadResult& result, uint32_t sense, uint32_t retry, uint32_t chain_len) {
  const uint64_t attempts = result.corrupt() ? (retry & 0xF) + 1 : 1;
  return attempts * attempt_cycles(sense, result.streamed, chain_len);
}

std::string hex_word(uint64_t raw) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%010llX", static_cast<unsigned long long>(raw & kWordMask));
  return text;
}

}  // namespace fuse
}  // namespace cmb

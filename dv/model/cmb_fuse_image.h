#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

#include "cmb_mem_model.h"

namespace cmb {
namespace fuse {

// WORD CODE
constexpr int kWords = 256;
constexpr int kDataBits = 32;
constexpr int kCheckBits = 7;
constexpr int kWordBits = kDataBits + kCheckBits;
constexpr uint64_t kWordMask = (uint64_t(1) << kWordBits) - 1;
constexpr uint32_t kHeaderTag = 0xC5B0;
constexpr uint32_t kCommit = 0xF3CF3CF3;
constexpr uint32_t kMinLength = 7;

using Array = std::array<uint64_t, kWords>;

// Column of data bit j in the check matrix
uint8_t column(int data_bit);
uint8_t check_bits(uint32_t data);
uint64_t encode(uint32_t data);

struct Decoded {
  enum class Kind { kClean, kCorrected, kUncorrectable };
  Kind kind = Kind::kClean;
  uint32_t data = 0;  // corrected data, raw data when uncorrectable
  uint8_t syndrome = 0;
  int bit = -1;  // corrected codeword bit, 0 to 38
  bool ok() const { return kind != Kind::kUncorrectable; }
};

Decoded decode(uint64_t raw);
bool is_blank(uint64_t raw);  // at most one bit set
bool is_void(uint64_t raw);   // at most one bit clear

// CRC-32C, reflected, as used by iSCSI
uint32_t crc32c(const uint8_t* bytes, size_t count);
uint8_t crc8(const uint8_t* bytes, size_t count);  // CRC-8/SMBUS, polynomial 0x07
uint32_t crc32c_words(const std::vector<uint32_t>& words);  // bits 7:0 of each word first

// IMAGE
struct Record {
  uint32_t inst = 0;  // record word 0, all 32 bits
  RepairWord repair;
};

// Data words of one segment: header, records, CRC and commit word
std::vector<uint32_t> segment_data(const std::vector<Record>& records);
uint32_t segment_length(size_t records);

// Header bits 15:8 are the CRC-8 of the length byte
uint8_t length_check(uint32_t length);
uint32_t header_data(uint32_t length);
bool valid_header(uint32_t data);  // tag, length and its check

// Segments from word 0 up, every word encoded, the rest blank
struct Image {
  Array raw{};
  std::vector<uint32_t> starts;  // header position of each segment
  uint32_t end = 0;              // first blank header position
  void append(const std::vector<Record>& records);
  void append_void();  // one all-ones word at the end
  void append_interrupted(const std::vector<Record>& records, uint32_t words_written);
};

// LOAD MODEL
// Spares of each instance of the build, to check that records enable only
// spares that exist.
struct InstSpares {
  uint32_t rows = 0;
  uint32_t cols = 0;
};

// The word as the chain passes it on: fields of spares the instance lacks are 0
RepairWord chain_word(const RepairWord& word, const InstSpares& spares);

// Chain bits of one instance and of the build
uint32_t segment_bits(const InstSpares& spares);
uint32_t chain_length(const std::vector<InstSpares>& spares);

struct LoadResult {
  enum class Class { kBlank, kGood, kCorrupt };
  Class image = Class::kBlank;
  bool interrupted = false;
  bool void_word = false;
  uint32_t end = 0;                 // first blank header position or 256, valid unless corrupt
  uint32_t segments = 0;            // good segments
  uint32_t records = 0;             // records of good segments
  uint32_t streamed = 0;            // segments whose rotation starts, checks passed or not
  std::vector<RepairWord> applied;  // per instance, the last record wins
  std::vector<uint32_t> read;       // words the walk reads, in order, complete unless corrupt
  std::string reason;               // first failed check of a corrupt image

  bool corrupt() const { return image == Class::kCorrupt; }
  uint32_t fuse_image_reg() const;  // FUSE_IMAGE as it should read after the load
};

LoadResult load(const Array& raw, const std::vector<InstSpares>& spares);

// Instance order merge of the records of a list of segments, last record wins.
// Without spares the words are taken as they are.
std::vector<RepairWord> merge(const std::vector<std::vector<Record>>& segments, size_t instances);
std::vector<RepairWord> merge(const std::vector<std::vector<Record>>& segments,
                              const std::vector<InstSpares>& spares);

// CYCLE BOUNDS
// One load attempt that streams the given fuse segments, with FUSE_SENSE = sense
uint64_t attempt_cycles(uint32_t sense, uint32_t streamed, uint32_t chain_len);

// A whole load of the array: every attempt that the retry count allows
uint64_t load_cycles(const LoadResult& result, uint32_t sense, uint32_t retry, uint32_t chain_len);

// The record names an instance of the build and enables only spares it has
bool record_legal(const Record& record, const std::vector<InstSpares>& spares);

std::string hex_word(uint64_t raw);

}  // namespace fuse
}  // namespace cmb

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <string>
#include <vector>

#include "cmb_fuse_image.h"
#include "cmb_regs.h"

using namespace cmb;
using namespace cmb::fuse;

namespace {

int failures = 0;

void check(bool condition, const std::string& what) {
  if (condition) return;
  ++failures;
  std::printf("  %s\n", what.c_str());
}

uint64_t splitmix(uint64_t& state) {
  uint64_t z = (state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

// Spares of the default build, instances 0 to 7
const std::vector<InstSpares> kSpares = {{2, 1}, {4, 2}, {1, 0}, {0, 2},
                                         {2, 2}, {4, 2}, {1, 1}, {3, 0}};

Record column_record(uint32_t inst, uint32_t bit) {
  Record record;
  record.inst = inst;
  record.repair.cols[0].en = true;
  record.repair.cols[0].bit = bit;
  return record;
}

Record row_record(uint32_t inst, uint32_t spare, uint32_t row) {
  Record record;
  record.inst = inst;
  record.repair.rows[spare].en = true;
  record.repair.rows[spare].addr = row;
  return record;
}

// CODE

void test_crc() {
  const char* text = "123456789";
  const uint8_t* bytes = reinterpret_cast<const uint8_t*>(text);
  const uint32_t crc = crc32c(bytes, std::strlen(text));
  char line[80];
  std::snprintf(line, sizeof(line), "CRC-32C of \"123456789\" 0x%08X, expected 0xE3069283", crc);
  check(crc == 0xE3069283, line);
  const uint8_t check8 = crc8(bytes, std::strlen(text));
  std::snprintf(line, sizeof(line), "CRC-8 of \"123456789\" 0x%02X, expected 0xF4", check8);
  check(check8 == 0xF4, line);
  check(length_check(7) == 0x15 && header_data(7) == 0xC5B01507, "length check of L = 7");
}

// Software header of include/cmb_regs.h for every length byte
void test_software_header() {
  for (uint32_t length = 0; length < 256; ++length) {
    check(CMB_FUSE_HEADER(length) == header_data(length),
          "CMB_FUSE_HEADER(" + std::to_string(length) + ") differs from the model");
    check(CMB_FUSE_HEADER_LEN(CMB_FUSE_HEADER(length)) == length,
          "CMB_FUSE_HEADER_LEN of length " + std::to_string(length));
  }
}

// Valid headers lie at least six bits apart, so one to four flips in a valid
// header never decode to another valid header
void test_header_distance() {
  std::vector<uint32_t> lengths;
  for (uint32_t length = kMinLength; length <= 255; length += 4) lengths.push_back(length);
  int closest = kWordBits;
  for (size_t a = 0; a < lengths.size(); ++a) {
    check(valid_header(header_data(lengths[a])), "header of L = " + std::to_string(lengths[a]));
    for (size_t b = 0; b < a; ++b) {
      const uint64_t diff = encode(header_data(lengths[a])) ^ encode(header_data(lengths[b]));
      closest = std::min(closest, __builtin_popcountll(diff));
    }
  }
  check(closest >= 6, "two valid headers " + std::to_string(closest) + " bits apart");
  for (uint32_t length = 0; length < 256; ++length) {
    const bool legal = length >= kMinLength && (length - 3) % 4 == 0;
    check(valid_header(header_data(length)) == legal, "length " + std::to_string(length));
  }

  uint64_t patterns = 0;
  int other = 0;
  for (const uint32_t length : lengths) {
    const uint32_t header = header_data(length);
    const uint64_t word = encode(header);
    const std::function<void(int, int, uint64_t)> flip = [&](int from, int left, uint64_t mask) {
      for (int bit = from; bit < kWordBits; ++bit) {
        const uint64_t flips = mask | (uint64_t(1) << bit);
        const Decoded decoded = decode(word ^ flips);
        ++patterns;
        if (decoded.ok() && decoded.data != header && valid_header(decoded.data)) {
          if (++other <= 4) check(false, "L = " + std::to_string(length) + " with flips " +
                                             hex_word(flips) + " decodes to another header");
        }
        if (left > 1) flip(bit + 1, left - 1, flips);
      }
    };
    flip(0, 4, 0);
  }
  check(patterns == 63ull * (39 + 741 + 9139 + 82251), "patterns " + std::to_string(patterns));
  std::printf("  %llu flip patterns over %zu headers, %d decode to another valid header\n",
              static_cast<unsigned long long>(patterns), lengths.size(), other);
}

void test_worked_example() {
  Image image;
  image.append({column_record(3, 5)});
  const uint64_t expected[] = {0x49C5B01507ull, 0x0C00000003ull, 0x0000000000ull, 0x0000000000ull,
                               0x4F00105000ull, 0x7216A92D02ull, 0x05F3CF3CF3ull};
  for (int k = 0; k < 7; ++k) {
    check(image.raw[k] == expected[k], "word " + std::to_string(k) + " " + hex_word(image.raw[k]) +
                                           " expected " + hex_word(expected[k]));
  }
  check(image.end == 7, "image end");
  const LoadResult result = load(image.raw, kSpares);
  check(result.image == LoadResult::Class::kGood && result.segments == 1 && result.records == 1 &&
            result.end == 7,
        "worked example does not load: " + result.reason);
  check(result.applied[3] == column_record(3, 5).repair, "worked example applied word");
}

void test_columns() {
  for (int j = 0; j < kDataBits; ++j) {
    check(__builtin_popcount(column(j)) == 3, "column " + std::to_string(j) + " not of weight 3");
    for (int k = 0; k < j; ++k) check(column(j) != column(k), "columns repeat");
  }
}

void test_single_errors() {
  uint64_t state = 1;
  for (int n = 0; n < 2000; ++n) {
    const uint32_t data = static_cast<uint32_t>(splitmix(state));
    const uint64_t word = encode(data);
    check(decode(word).kind == Decoded::Kind::kClean && decode(word).data == data, "clean decode");
    for (int b = 0; b < kWordBits; ++b) {
      const Decoded decoded = decode(word ^ (uint64_t(1) << b));
      if (decoded.kind != Decoded::Kind::kCorrected || decoded.data != data || decoded.bit != b) {
        check(false, "single error in bit " + std::to_string(b) + " of " + hex_word(word));
        return;
      }
    }
  }
}

void test_multiple_errors() {
  uint64_t state = 2;
  int miscorrected_triples = 0;
  int codeword_quads = 0;
  for (int n = 0; n < 64; ++n) {
    const uint32_t data = static_cast<uint32_t>(splitmix(state));
    const uint64_t word = encode(data);
    for (int a = 0; a < kWordBits; ++a) {
      for (int b = a + 1; b < kWordBits; ++b) {
        const uint64_t two = word ^ (uint64_t(1) << a) ^ (uint64_t(1) << b);
        if (decode(two).ok()) {
          check(false, "double error not detected in " + hex_word(word));
          return;
        }
      }
    }
    for (int k = 0; k < 200; ++k) {
      int bits[4];
      for (int m = 0; m < 4; ++m) {
        bool again = true;
        while (again) {
          bits[m] = static_cast<int>(splitmix(state) % kWordBits);
          again = false;
          for (int q = 0; q < m; ++q) again |= bits[q] == bits[m];
        }
      }
      const uint64_t three =
          word ^ (uint64_t(1) << bits[0]) ^ (uint64_t(1) << bits[1]) ^ (uint64_t(1) << bits[2]);
      const Decoded decoded3 = decode(three);
      check(decoded3.kind != Decoded::Kind::kClean, "triple error decoded clean");
      if (decoded3.ok()) ++miscorrected_triples;
      const Decoded decoded4 = decode(three ^ (uint64_t(1) << bits[3]));
      check(decoded4.kind != Decoded::Kind::kCorrected, "quadruple error decoded as single");
      if (decoded4.kind == Decoded::Kind::kClean) ++codeword_quads;
    }
  }
  std::printf("  triple errors miscorrected %d, quadruple errors forming a codeword %d of 12800\n",
              miscorrected_triples, codeword_quads);
}

void test_classes() {
  check(is_blank(0) && is_blank(uint64_t(1) << 38) && !is_blank(3), "blank class");
  check(is_void(kWordMask) && is_void(kWordMask ^ 1) && !is_void(kWordMask ^ 3), "void class");
  check(decode(uint64_t(1) << 38).ok() && decode(uint64_t(1) << 38).data == 0,
        "blank word with one bit decodes to 0");
  check(decode(uint64_t(1) << 7).data == 0, "blank word with one data bit decodes to 0");
}

// LOAD MODEL

void test_load_rules() {
  Array blank{};
  check(load(blank, kSpares).image == LoadResult::Class::kBlank, "blank array");
  Array ones;
  ones.fill(kWordMask);
  check(load(ones, kSpares).corrupt(), "all-one array");
  Array single = blank;
  for (int w = 0; w < kWords; ++w) single[w] = uint64_t(1) << (w % kWordBits);
  check(load(single, kSpares).image == LoadResult::Class::kBlank,
        "blank array with one bit per word");

  // Two segments, the second one interrupted before its commit word
  Image image;
  image.append({row_record(1, 0, 0x00123)});
  image.append_interrupted({column_record(4, 7)}, 5);
  LoadResult result = load(image.raw, kSpares);
  check(result.image == LoadResult::Class::kGood && result.interrupted && result.segments == 1 &&
            result.end == 14,
        "interrupted segment: " + result.reason);

  // Partial header, then RECOVER burns it to all ones
  image.raw[image.end] = encode((kHeaderTag << 16) | 11) & 0xC0000000ull;
  check(load(image.raw, kSpares).corrupt(), "partial header");
  image.raw[image.end] = kWordMask;
  ++image.end;
  image.append({row_record(1, 3, 0x17F), column_record(5, 100)});
  result = load(image.raw, kSpares);
  check(result.image == LoadResult::Class::kGood && result.void_word && result.interrupted &&
            result.segments == 2 && result.records == 3 && result.end == 26,
        "void word skipped: " + result.reason);

  // SR-4: length 7 read as 15 through length bit 3 and its three check bits
  Image sr4;
  sr4.append({column_record(3, 1)});
  sr4.append({column_record(3, 2)});
  Array flipped = sr4.raw;
  flipped[7] ^= (uint64_t(1) << 3) | (uint64_t(column(3)) << kDataBits);
  check(decode(flipped[7]).kind == Decoded::Kind::kClean && (decode(flipped[7]).data & 0xFF) == 15,
        "SR-4 flips give a codeword of length 15");
  check(load(flipped, kSpares).corrupt(), "SR-4 image not corrupt");

  // DR-10: a header turned blank ends the image early
  Array dr10 = sr4.raw;
  dr10[7] = 0;
  check(load(dr10, kSpares).corrupt(), "DR-10 blank header");
  dr10[7] = uint64_t(1) << 20;
  check(load(dr10, kSpares).corrupt(), "DR-10 header left with one bit");

  // Illegal records
  Image illegal;
  illegal.append({row_record(3, 0, 5)});
  check(load(illegal.raw, kSpares).corrupt(), "spare row on an instance without one");
  Image past;
  past.append({column_record(8, 1)});
  check(load(past.raw, kSpares).corrupt(), "instance past the build");

  // Last record of an instance wins
  Image twice;
  twice.append({row_record(1, 0, 9), column_record(6, 3)});
  twice.append({row_record(1, 1, 10)});
  result = load(twice.raw, kSpares);
  check(result.image == LoadResult::Class::kGood &&
            result.applied[1] == row_record(1, 1, 10).repair &&
            result.applied[6] == column_record(6, 3).repair && result.records == 3,
        "last record wins");
}

// A cut segment is skipped unread whatever its body holds
void test_interrupted_body() {
  Image base;
  base.append({row_record(1, 0, 0x00123)});
  const uint32_t p = base.end;
  base.append_interrupted({column_record(4, 7), row_record(5, 3, 0x2F)}, 1);
  const uint32_t length = segment_length(2);
  const std::vector<uint64_t> fills = {encode(kCommit), encode(kCommit) ^ 0x3, kWordMask, 0x3,
                                       encode(header_data(7)), uint64_t(1) << 38};
  for (size_t f = 0; f < fills.size(); ++f) {
    Array raw = base.raw;
    for (uint32_t q = p + 1; q + 1 < p + length; ++q) raw[q] = fills[f];
    const LoadResult result = load(raw, kSpares);
    check(result.image == LoadResult::Class::kGood && result.interrupted && result.segments == 1 &&
              result.end == p + length && result.applied[1] == row_record(1, 0, 0x00123).repair,
          "body fill " + hex_word(fills[f]) + ": " + result.reason);
    std::vector<uint32_t> expected;
    for (uint32_t q = 0; q < kWords; ++q) {
      if (q <= p || q >= p + length - 1) expected.push_back(q);
    }
    std::vector<uint32_t> read = result.read;
    std::sort(read.begin(), read.end());
    check(read == expected, "body fill " + hex_word(fills[f]) + ": " +
                                std::to_string(result.read.size()) + " words read, expected " +
                                std::to_string(expected.size()));
  }

  // Record word 1 equal to the commit constant, CRC word short of one bit
  Record record;
  record.inst = 0;
  record.repair.rows[0] = {true, 0x33CF3};
  record.repair.rows[1] = {true, 0x01E79};
  record.repair.cols[0] = {true, 7};
  const std::vector<uint32_t> data = segment_data({record});
  check(data[2] == kCommit, "record word 1 is not the commit constant");
  Array raw{};
  for (uint32_t q = 0; q < 5; ++q) raw[q] = encode(data[q]);
  raw[5] = encode(data[5]) & (encode(data[5]) - 1);
  const LoadResult result = load(raw, kSpares);
  check(result.image == LoadResult::Class::kGood && result.interrupted && result.segments == 0 &&
            result.end == 7 && result.fuse_image_reg() == 7 && result.read.size() == 251 &&
            result.applied == std::vector<RepairWord>(kSpares.size()),
        "failed CRC word after a record word equal to the commit constant: " + result.reason);
}

// Records of one segment ascend strictly, across segments any order is fine
void test_record_order() {
  Image ascending;
  ascending.append({row_record(1, 0, 9), column_record(4, 2), row_record(7, 2, 0x10005)});
  ascending.append({column_record(0, 3)});
  LoadResult result = load(ascending.raw, kSpares);
  check(result.image == LoadResult::Class::kGood && result.segments == 2 && result.records == 4,
        "ascending records: " + result.reason);

  const std::vector<std::vector<Record>> bad = {
      {column_record(5, 1), row_record(2, 0, 3)},
      {column_record(3, 3), column_record(3, 4)},
      {row_record(0, 0, 1), column_record(4, 1), column_record(4, 6), row_record(6, 0, 2)},
      {row_record(7, 0, 1), column_record(0, 0)},
  };
  for (size_t n = 0; n < bad.size(); ++n) {
    Image image;
    image.append({row_record(1, 1, 4)});
    image.append(bad[n]);
    result = load(image.raw, kSpares);
    check(result.corrupt() && result.applied == std::vector<RepairWord>(kSpares.size()),
          "records out of order, case " + std::to_string(n) + " not corrupt");
    check(result.streamed == 2, "records out of order, case " + std::to_string(n) +
                                    ": streamed " + std::to_string(result.streamed));
  }

  // Record word 0 is the instance number in all 32 bits
  Image high;
  Record record = column_record(2, 0);
  record.repair = RepairWord();
  record.inst = 2 | (1u << 5);
  high.append({record});
  check(load(high.raw, kSpares).corrupt(), "instance number with bit 5 set accepted");
}

// Fields of absent spares are dropped on the way through the chain
void test_chain_words() {
  check(chain_length(kSpares) == 413, "chain length of the default build " +
                                           std::to_string(chain_length(kSpares)));
  check(segment_bits({4, 2}) == 94 && segment_bits({0, 0}) == 0, "segment bits");
  Record junk;
  junk.inst = 7;
  junk.repair.rows[0] = {true, 0x1FFFF};
  junk.repair.rows[3] = {false, 0x2ABCD};
  junk.repair.cols[0] = {false, 0x55};
  junk.repair.cols[1] = {false, 0xAA};
  Image image;
  image.append({junk});
  const LoadResult result = load(image.raw, kSpares);
  RepairWord expected;
  expected.rows[0] = {true, 0x1FFFF};
  check(result.image == LoadResult::Class::kGood && result.applied[7] == expected,
        "disabled fields of absent spares not dropped: " + result.reason);
  junk.inst = 5;
  image = Image();
  image.append({junk});
  check(load(image.raw, kSpares).applied[5] == junk.repair, "fields of present spares dropped");
}

void test_cycle_bounds() {
  check(attempt_cycles(8, 0, 413) == 2820, "attempt at the reset values without segments");
  check(attempt_cycles(8, 1, 413) == 3249, "attempt at the reset values with one segment");
  check(attempt_cycles(0, 0, 0) == attempt_cycles(1, 0, 0), "FUSE_SENSE 0 acts as 1");
  Image image;
  image.append({row_record(1, 0, 9)});
  image.append_void();
  image.append_interrupted({column_record(4, 7)}, 5);
  image.append({column_record(6, 2)});
  LoadResult result = load(image.raw, kSpares);
  check(result.streamed == 2, "interrupted and void words are not streamed");
  check(load_cycles(result, 1, 3, 413) == 256 * 4 + 4 + 2 * 429, "good load bound");
  image.raw[image.starts.back() + 2] ^= 3;
  result = load(image.raw, kSpares);
  check(result.corrupt() && load_cycles(result, 1, 3, 413) == 4 * (256 * 4 + 4 + 2 * 429),
        "corrupt load bound over four attempts");
}

}  // namespace

int main() {
  const std::vector<std::pair<std::string, std::function<void()>>> tests = {
      {"crc_check_value", test_crc},
      {"software_header", test_software_header},
      {"header_distance", test_header_distance},
      {"worked_example", test_worked_example},
      {"hsiao_columns", test_columns},
      {"single_errors", test_single_errors},
      {"multiple_errors", test_multiple_errors},
      {"word_classes", test_classes},
      {"load_rules", test_load_rules},
      {"interrupted_body", test_interrupted_body},
      {"record_order", test_record_order},
      {"chain_words", test_chain_words},
      {"cycle_bounds", test_cycle_bounds},
  };
  int passed = 0;
  int failed = 0;
  for (const auto& test : tests) {
    failures = 0;
    test.second();
    if (failures == 0) {
      ++passed;
      std::printf("PASS %s\n", test.first.c_str());
    } else {
      ++failed;
      std::printf("FAIL %s\n", test.first.c_str());
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "cmb_mem_model.h"

namespace cmb {

// INSTRUCTION ENCODING (cmb_pkg instruction structs, bit 47 down to 0)
enum Opcode : uint32_t { kEnd = 0, kElement = 1, kBgBegin = 2, kBgEnd = 3, kRepBegin = 4, kRepEnd = 5, kPause = 6 };
enum OpKind : uint32_t { kWrite = 0, kRead = 1, kReadNoCompare = 2, kIdle = 3 };
enum AddrMode : uint32_t { kLinear = 0, kComplement = 1, kPow2 = 2 };
enum Pattern : uint32_t {
  kSolid = 0,
  kChecker = 1,
  kRowStripe = 2,
  kColStripe = 3,
  kWalkOnes = 4,
  kWalkZeros = 5,
  kAddrUnique = 6,
  kLfsr = 7
};
enum ErrCode : uint32_t {
  kErrNone = 0,
  kErrIllegal = 1,
  kErrOverflow = 2,
  kErrUnderflow = 3,
  kErrPcRange = 4,
  kErrStepBudget = 5,
  kErrNoInstance = 6
};

struct Op {
  uint32_t kind;
  uint32_t pol;
};

uint64_t element(bool down, bool row_fast, uint32_t mode, uint32_t pow_bit, const std::vector<Op>& ops,
                 uint32_t hammer = 0);
uint64_t bg_begin(uint32_t pat_mask, uint32_t walk_last = 0);
uint64_t bg_end();
uint64_t rep_begin(uint32_t count);
uint64_t rep_end();
uint64_t pause(uint32_t cycles);
uint64_t end();

// Built-in algorithms in ROM order (March C-, March RAW, checkerboard, address decoder)
const std::vector<std::vector<uint64_t>>& builtin_algorithms();

constexpr uint32_t kLfsrSeed = 0xACE12468u;
constexpr uint32_t kLfsrTaps = 0x00400007u;  // x^32 + x^22 + x^2 + x + 1, shifted left
uint32_t lfsr_step(uint32_t value);

// Address visited at sequence position k of an element, or -1 for an idle slot
int64_t element_address(const InstShape& shape, uint32_t mode, bool down, bool row_fast, uint32_t pow_bit,
                        uint64_t k);
uint64_t own_length(const InstShape& shape, uint32_t mode);

// Background value of every data bit at one address, before the op polarity
struct Background {
  uint32_t pattern = kSolid;
  uint32_t walk = 0;
  uint32_t lfsr = 0;
};
Bits background(const InstShape& shape, const Background& bg, uint32_t addr);

// RUN
struct RunConfig {
  uint32_t mode = 0;  // MODE register
  uint32_t inst_sel = 0xFFFFFFFF;
  uint32_t step_budget = 0x00100000;
  uint32_t toggle_budget = 0xFFFF;
  uint32_t byte_mask = 0x3FFFF;
  std::array<uint64_t, 64> ucode{};
};

struct FailEvent {
  uint32_t inst;
  uint32_t addr;
  Bits bits;  // failing bits
  uint32_t pc;  // store entry, or ROM entry for built-in runs
  uint32_t op;
  uint32_t iter;
  Background bg;
  uint64_t slot;  // slot number within the run
};

// FAIL LOG
// A record holds the wrapper's own coordinates, the failing bits, the tag and the
// background, in the word layout of LOG_REC.
constexpr uint32_t kLogRecords = 16;
constexpr uint32_t kLogRecordWords = 8;
using LogWords = std::array<uint32_t, kLogRecordWords>;

struct FailRecord {
  uint32_t inst = 0;
  uint32_t bank = 0;
  uint32_t row = 0;
  uint32_t col = 0;
  Bits bits;
  uint32_t pc = 0;
  uint32_t op = 0;
  uint32_t iter = 0;
  Background bg;
  uint64_t slot = 0;  // slot number within the run, not part of the record

  LogWords words() const;  // valid bit set
  static FailRecord from_words(const LogWords& words);
  bool same_fields(const FailRecord& other) const;  // every logged field, slot ignored
  std::string text() const;
};

FailRecord make_record(const InstShape& shape, const FailEvent& event);

// Log registers at done when the host resumes every stop
struct LogPrediction {
  std::vector<FailRecord> held;  // records 0 to LOG_COUNT - 1
  uint32_t log_count = 0;
  uint32_t log_overflow = 0;
  uint32_t log_total = 0;
  uint32_t stops = 0;
};

bool stop_mode(uint32_t mode);
uint32_t stop_records(uint32_t mode);  // N = stop_n + 1
LogPrediction predict_log(const std::vector<FailRecord>& fails, uint32_t mode);
// Records that the log holds at stop k, counted from 0
std::vector<FailRecord> records_at_stop(const std::vector<FailRecord>& fails, uint32_t mode, uint32_t stop);

struct RunOutcome {
  uint32_t inst_fail = 0;
  std::vector<uint32_t> fail_count;
  uint32_t err_code = 0;
  uint32_t steps = 0;
  uint32_t overweight = 0;
  std::vector<uint32_t> groups;  // member masks in run order
  uint64_t slots = 0;            // slots issued, idle ones included
  uint64_t pause_cycles = 0;
  std::vector<FailRecord> fails;  // every failing read, slot order then instance order
  LogPrediction log;              // from MODE.stop_en and MODE.stop_n
};

class RefModel {
 public:
  explicit RefModel(std::vector<InstShape> shapes) : shapes_(std::move(shapes)) {}

  // Runs one START on the given memories (one per instance, same order as the shapes)
  RunOutcome run(const RunConfig& config, const std::vector<MemModel*>& mems);
  std::function<void(const FailEvent&)> on_fail;

  static std::vector<uint32_t> form_groups(const std::vector<InstShape>& shapes, uint32_t inst_sel,
                                           uint32_t budget, uint32_t* overweight);

 private:
  std::vector<InstShape> shapes_;
};

}  // namespace cmb

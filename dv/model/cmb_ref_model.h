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
  kErrNoInstance = 6,
  kErrTransFirstOp = 7,
  kErrTransPolarity = 8,
  kErrTransState = 9
};

// START_ERR codes of a refused START
enum StartErr : uint32_t { kStartErrNone = 0, kStartErrStop = 0xA, kStartErrRetest = 0xB, kStartErrRom = 0xC };

// MODE FIELDS
enum ModeSource : uint32_t { kModeSrcSet = 0, kModeSrcBuiltin = 1, kModeSrcStore = 2, kModeSrcRom = 3 };
enum BuiltinAlg : uint32_t { kAlgMarchC = 0, kAlgMarchRaw = 1, kAlgChecker = 2, kAlgAddrDec = 3, kAlgTransMarchC = 4 };
constexpr uint32_t kModeStopBit = 1u << 11;
constexpr uint32_t kModeRetestBit = 1u << 16;
constexpr uint32_t kModeTransparentBit = 1u << 17;

inline uint32_t mode_source(uint32_t mode) { return mode & 3; }
inline uint32_t mode_algorithm(uint32_t mode) { return (mode >> 2) & 7; }
inline bool transparent_mode(uint32_t mode) { return (mode >> 17) & 1; }
inline uint32_t builtin_mode(uint32_t alg, bool transparent = false) {
  return kModeSrcBuiltin | ((alg & 7) << 2) | (transparent ? kModeTransparentBit : 0);
}
constexpr uint32_t kModeTransMarchC = kModeSrcBuiltin | (kAlgTransMarchC << 2) | kModeTransparentBit;

// START_ERR that a START with this MODE gets, 0 when it is accepted. MODE reads
// stop_en as 0 without diagnostics and retest as 0 without repair.
uint32_t start_refusal(uint32_t mode, bool has_diag = true, bool has_repair = true);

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

// Built-in algorithms by MODE.alg (March C-, March RAW, checkerboard, address
// decoder, transparent March C-). The built-in set runs the first four.
const std::vector<std::vector<uint64_t>>& builtin_algorithms();
uint32_t builtin_entry(uint32_t alg);  // ROM entry of the first instruction
constexpr uint32_t kBuiltinSetSize = 4;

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

// TRANSPARENT RUNS
constexpr uint32_t kTsigLanes = 5;
constexpr uint32_t kTsigSeed = 0xFFFFFFFFu;
constexpr uint32_t kTsigPoly = 0x04C11DB7u;
using TransSignature = std::array<uint32_t, kTsigLanes>;

enum TransMode : uint32_t { kTmOff = 0, kTmPredict = 1, kTmTest = 2, kTmCheck = 3, kTmClose = 4 };

uint32_t tsig_lanes(const InstShape& shape);  // ceil(width / 32)
TransSignature tsig_seed(const InstShape& shape);  // seed in the lanes of the width, 0 past it
uint32_t tsig_step(uint32_t misr, uint32_t data);

// G, idle slots between a read and the write after it at one address in a test pass
uint32_t trans_gap(const std::vector<InstShape>& shapes);

// RUN_CYCLES bound of transparent March C- on a group whose deepest instance has
// depth words, and the bound from an accepted ABORT in a test pass to done
uint64_t trans_march_cycle_bound(uint64_t depth, uint32_t gap);
uint64_t held_abort_bound(uint64_t depth, uint32_t gap);

// RUN
constexpr int64_t kNoAbort = -1;

struct RunConfig {
  uint32_t mode = 0;  // MODE register
  uint32_t inst_sel = 0xFFFFFFFF;
  uint32_t step_budget = 0x00100000;
  uint32_t toggle_budget = 0xFFFF;
  uint32_t byte_mask = 0x3FFFF;
  std::array<uint64_t, 64> ucode{};
  bool has_diag = true;         // stop_en reads 0 without it
  bool has_repair = true;       // retest reads 0 without it
  bool has_transparent = true;  // MODE.transparent reads 0 without it
  bool has_rom = true;          // without it a ROM run is refused and START_ERR kept
  uint32_t gap = 0;             // G of the build, 0 takes trans_gap() of the model's shapes

  // The ABORT reaches the sequencer once this many slots of the run have been
  // issued (pause and turnaround slots included). In a test pass it is held
  // until s is 0, in every other place issue stops at once. A point past the
  // last slot is never seen.
  int64_t abort_after_slot = kNoAbort;
  bool trace_elements = false;  // fill RunOutcome::elements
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

// Slots that one group issued in each pass, pause and turnaround slots
// included, the check or close slot not
struct PassSlots {
  uint32_t group = 0;  // member mask
  uint64_t predict = 0;
  uint64_t test = 0;
  bool test_started = false;
  bool checked = false;  // the check slot went out
};

struct ElementTrace {
  uint32_t group = 0;  // member mask
  uint32_t tmode = kTmOff;
  uint32_t pc = 0;          // tag program counter
  uint64_t first_slot = 0;  // slots of the run issued before it
  uint64_t slots = 0;
  uint32_t state_after = 0;  // s after the element
};

struct RunOutcome {
  uint32_t inst_fail = 0;
  std::vector<uint32_t> fail_count;
  uint32_t err_code = 0;
  uint32_t steps = 0;
  uint32_t overweight = 0;
  std::vector<uint32_t> groups;  // member masks in run order
  uint64_t slots = 0;            // slots issued, idle ones included
  uint64_t pause_cycles = 0;     // pause slots, not in slots
  std::vector<FailRecord> fails;  // every failing read, slot order then instance order
  LogPrediction log;              // from MODE.stop_en and MODE.stop_n

  // START refused for its MODE, nothing else changed
  bool refused = false;
  uint32_t start_err = 0;  // kStartErrNone when START_ERR keeps its value

  // ABORT
  bool aborted = false;
  bool abort_held = false;       // it arrived in a test pass and waited for s = 0
  uint64_t abort_seen_slot = 0;  // slots issued when it reached the sequencer
  uint64_t abort_slot = 0;       // slots issued when issue stopped
  uint32_t abort_pc = 0;         // entry at which issue stopped, for a held ABORT the element it waited for

  // TRANSPARENT RUN
  bool transparent = false;
  uint32_t gap = 0;                      // G used
  std::vector<TransSignature> sig_pred;  // SIG_PRED[i] after the run, every instance of the build
  std::vector<TransSignature> sig_test;  // SIG_TEST[i]
  std::vector<PassSlots> passes;         // groups that started, in run order
  std::vector<ElementTrace> elements;
  uint64_t total_slots() const { return slots + pause_cycles; }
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

#pragma once

#include <signal.h>
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <array>
#include <chrono>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <memory>
#include <sstream>
#include <stdexcept>
#include <string>
#include <thread>
#include <type_traits>
#include <utility>
#include <vector>

#include "Vcmb_tb_top.h"
#include "cmb_chain_model.h"
#include "cmb_harness.h"
#include "cmb_ref_model.h"
#include "verilated.h"

namespace cmb::test {

// REGISTERS
constexpr uint32_t kId = 0x000;
constexpr uint32_t kBuild = 0x001;
constexpr uint32_t kCtrl = 0x002;
constexpr uint32_t kMode = 0x003;
constexpr uint32_t kStatus = 0x004;
constexpr uint32_t kInstSel = 0x005;
constexpr uint32_t kToggleBudget = 0x006;
constexpr uint32_t kStepBudget = 0x007;
constexpr uint32_t kRunCycles = 0x008;
constexpr uint32_t kInstFail = 0x009;
constexpr uint32_t kUcodeAddr = 0x00A;
constexpr uint32_t kUcodeLo = 0x00B;
constexpr uint32_t kUcodeHi = 0x00C;
constexpr uint32_t kIrqEn = 0x00D;
constexpr uint32_t kIrqStatus = 0x00E;
constexpr uint32_t kGroup = 0x00F;
constexpr uint32_t kPc = 0x010;
constexpr uint32_t kSteps = 0x011;
constexpr uint32_t kOverweight = 0x012;
constexpr uint32_t kByteMask = 0x013;
constexpr uint32_t kFailCount = 0x020;
constexpr uint32_t kLogCount = 0x040;
constexpr uint32_t kLogOverflow = 0x041;
constexpr uint32_t kLogTotal = 0x042;
constexpr uint32_t kLogRec = 0x100;
constexpr uint32_t kRaStatus = 0x060;
constexpr uint32_t kRaVerdictLo = 0x061;
constexpr uint32_t kRaVerdictHi = 0x062;
constexpr uint32_t kRetestVerdictLo = 0x063;
constexpr uint32_t kRetestVerdictHi = 0x064;
constexpr uint32_t kChainCtrl = 0x070;
constexpr uint32_t kChainStatus = 0x071;
constexpr uint32_t kChainInst = 0x072;
constexpr uint32_t kChainWord = 0x074;
constexpr uint32_t kFuseCmd = 0x0C0;
constexpr uint32_t kFuseStatus = 0x0C1;
constexpr uint32_t kFuseRetry = 0x0C2;
constexpr uint32_t kFuseSense = 0x0C3;
constexpr uint32_t kFusePulse = 0x0C4;
constexpr uint32_t kFuseAddr = 0x0C5;
constexpr uint32_t kFuseRdata = 0x0C6;
constexpr uint32_t kFuseRcheck = 0x0C7;
constexpr uint32_t kFuseImage = 0x0C8;
constexpr uint32_t kRomStatus = 0x0E0;
constexpr uint32_t kMisrPoly = 0x0E1;
constexpr uint32_t kRomSel = 0x0E2;
constexpr uint32_t kRomSig = 0x0E8;
constexpr uint32_t kRomExp = 0x0EC;
// Unmapped words of the repair and ROM blocks (0x077 to 0x0FA in the reads of
// the repair tests), because repair words are read through the chain
constexpr uint32_t kRepairWord = 0x077;

constexpr uint32_t kIdValue = 0x434D4210;
constexpr uint32_t kIdcode = 0x0C3B5001;

// CTRL commands
constexpr uint32_t kStart = 1u << 0;
constexpr uint32_t kAbort = 1u << 1;
constexpr uint32_t kResume = 1u << 2;

// STATUS bits
constexpr uint32_t kStReady = 1u << 0;
constexpr uint32_t kStBusy = 1u << 1;
constexpr uint32_t kStDone = 1u << 2;
constexpr uint32_t kStFail = 1u << 3;
constexpr uint32_t kStError = 1u << 4;
constexpr uint32_t kStAborted = 1u << 5;
constexpr uint32_t kStStopped = 1u << 6;
constexpr uint32_t kStOverweight = 1u << 16;
constexpr uint32_t kStRaValid = 1u << 17;
constexpr uint32_t kStFuseBusy = 1u << 18;
constexpr uint32_t kStRepairValid = 1u << 19;
constexpr uint32_t kStRunBits = 0x00000F7F;  // ready to err_code

constexpr uint32_t kIrqDone = 1u << 0;
constexpr uint32_t kIrqError = 1u << 1;
constexpr uint32_t kIrqStopped = 1u << 2;
constexpr uint32_t kIrqFuse = 1u << 3;

// RA_STATUS, CHAIN_CTRL and FUSE_STATUS fields
constexpr uint32_t kRaValid = 1u << 0;
constexpr uint32_t kRaRetest = 1u << 2;
constexpr uint32_t kAllNotRun = 0xFFFFFFFFu;  // a verdict register with every field "not run"
constexpr uint32_t kCapture = 1u << 0;
constexpr uint32_t kFsBusy = 1u << 0;
constexpr uint32_t kFsPending = 1u << 1;
constexpr uint32_t kFsBlank = 1u << 2;
constexpr uint32_t kFsCorrupt = 1u << 3;
constexpr uint32_t kFsInterrupted = 1u << 4;
constexpr uint32_t kFsApplied = 1u << 5;
constexpr uint32_t kFsVoid = 1u << 6;

// FUSE_CMD commands
constexpr uint32_t kCmdLoad = 1u << 0;
constexpr uint32_t kCmdProgram = 1u << 1;
constexpr uint32_t kCmdRecover = 1u << 2;
constexpr uint32_t kCmdRead = 1u << 3;

// Fuse timing registers at reset
constexpr uint32_t kFuseSenseReset = 8;
constexpr uint32_t kFusePulseReset = 450;

// MODE values
constexpr uint32_t kSrcSet = 0;
constexpr uint32_t kSrcOne = 1;
constexpr uint32_t kSrcUcode = 2;
constexpr uint32_t kSrcRom = 3;
constexpr uint32_t mode_of(uint32_t src, uint32_t alg = 0) { return src | (alg << 2); }
constexpr uint32_t kMarchCm = mode_of(kSrcOne, 0);
constexpr uint32_t stop_bits(uint32_t stop_n) { return (1u << 11) | ((stop_n & 0xF) << 12); }

// MICROCODE OPERATIONS
const Op kW0{kWrite, 0};
const Op kW1{kWrite, 1};
const Op kR0{kRead, 0};
const Op kR1{kRead, 1};
const Op kSkip0{kReadNoCompare, 0};
const Op kSkip1{kReadNoCompare, 1};
const Op kIdleOp{kIdle, 0};

// Writes 0 and reads it back once, upwards
inline std::vector<uint64_t> write_read() {
  return {element(false, false, kLinear, 0, {kW0}), element(false, false, kLinear, 0, {kR0}), end()};
}

inline uint64_t illegal_opcode() { return uint64_t(0x7) << 44; }

// Stuck-at fault of one cell in the notation of the memory model
inline std::string saf(uint32_t word, uint32_t bit, bool one = true) {
  return std::string(one ? "<x/1> " : "<x/0> ") + std::to_string(word) + ":" + std::to_string(bit);
}

// CASE BOOKKEEPING
struct Context {
  std::string name;
  int failures = 0;
};

inline Context* current = nullptr;
inline uint64_t case_cycles = 0;  // printed with the case when a bench sets it
constexpr int kPrintedFailures = 40;

// Counts a failed check against the running case. Past the first few, failures
// of one case are counted without a line each.
__attribute__((format(printf, 2, 3))) inline void check(bool condition, const char* format, ...) {
  if (condition) return;
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  if (current == nullptr) {
    std::printf("  FAIL outside a case: %s\n", text);
    return;
  }
  ++current->failures;
  if (current->failures <= kPrintedFailures) {
    std::printf("  FAIL %s: %s\n", current->name.c_str(), text);
  } else if (current->failures == kPrintedFailures + 1) {
    std::printf("  FAIL %s: further failures of this case are counted only\n",
                current->name.c_str());
  }
}

__attribute__((format(printf, 1, 2))) inline void note(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  std::printf("  %s: %s\n", current ? current->name.c_str() : "note", text);
}

// WATCHDOG
struct WatchdogExpired : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// Ends the running case at the first i_clk edge past *limit. The limit is read on
// every edge, so the owner can arm it again.
inline void add_watchdog(Harness& h, const uint64_t* limit) {
  h.add_monitor([limit](Harness& edge) {
    if (edge.cycle() > *limit) {
      throw WatchdogExpired("cycle " + std::to_string(edge.cycle()) + " passed the limit " +
                            std::to_string(*limit));
    }
  });
}

// ASSERTIONS
// Errors of the first reset, from random state, are noted but not failed
inline uint64_t note_reset_assertions(Harness& h) {
  const uint64_t errors = h.assertion_errors();
  if (errors != 0) {
    note("%llu assertion errors during the reset from random state",
         static_cast<unsigned long long>(errors));
  }
  return errors;
}

inline void check_assertions(Harness& h, uint64_t before = 0) {
  const uint64_t errors = h.assertion_errors() - before;
  check(errors == 0, "%llu assertion errors", static_cast<unsigned long long>(errors));
}

// WATCHED HARNESS
// Every harness from make_harness ends the case at watchdog_limit and adds its
// assertion errors after the first reset to harness_assertions.
inline uint64_t watchdog_limit = 0;
inline uint64_t harness_assertions = 0;

// Allowance of the first reset. Its power-on load takes at most four attempts of
// 2,820 cycles at the reset values.
constexpr uint64_t kResetCycles = 100000;

inline void arm(Harness& h, uint64_t cycles) { watchdog_limit = h.cycle() + cycles; }

// Armed for the given cycles after the first reset
inline std::unique_ptr<Harness> make_harness(uint64_t seed, uint64_t cycles) {
  auto harness = std::make_unique<Harness>(seed);
  auto seen = std::make_shared<uint64_t>(UINT64_MAX);
  harness->add_monitor([seen](Harness& edge) {
    if (*seen == UINT64_MAX) return;
    const uint64_t errors = edge.assertion_errors();
    harness_assertions += errors - *seen;
    *seen = errors;
  });
  add_watchdog(*harness, &watchdog_limit);
  arm(*harness, kResetCycles);
  harness->reset_all();
  *seen = note_reset_assertions(*harness);
  arm(*harness, cycles);
  return harness;
}

// WATCHDOG BOUNDS
// A case is armed for twice the cycles that the specification gives for its runs,
// plus kTrafficCycles for register accesses, resets and waits. That allowance is
// about 1,000 TAP accesses, each of about 110 TCK cycles at a ninth of the i_clk rate.
constexpr uint64_t kTrafficCycles = 1000000;

inline uint64_t case_bound(uint64_t run_cycles) { return 2 * run_cycles + kTrafficCycles; }

// March C- takes 10N + 64 cycles per group, N the depth of its deepest instance
inline uint64_t march_cm_bound(Harness& h, uint32_t sel, uint32_t toggle_budget = 0xFFFF) {
  std::vector<InstShape> shapes;
  for (int i = 0; i < h.num_inst(); ++i) shapes.push_back(h.shape(i));
  uint32_t overweight = 0;
  uint64_t cycles = 0;
  for (const uint32_t group :
       RefModel::form_groups(shapes, sel & h.all_inst_mask(), toggle_budget, &overweight)) {
    uint32_t depth = 0;
    for (int i = 0; i < h.num_inst(); ++i) {
      if ((group >> i) & 1u) depth = std::max(depth, h.shape(i).depth);
    }
    cycles += 10ull * depth + 64;
  }
  return cycles;
}

// Other runs take a cycle per slot and pause cycle, at most 3 more per step for
// idle slots between elements, and 64 more per group to form and drain it
inline uint64_t run_bound(const RunOutcome& want) {
  const uint64_t groups = std::max<size_t>(want.groups.size(), 1);
  return want.slots + want.pause_cycles + 3ull * want.steps + 64 * groups;
}

// CASE SELECTION AND RUN
using Case = std::pair<std::string, std::function<void()>>;
using CaseGroup = std::pair<std::string, std::vector<Case>>;

// Plusargs are dropped, and a program takes its own options out before the
// remaining words are read as case and group names
class Arguments {
 public:
  Arguments(int argc, char** argv) {
    for (int k = 1; k < argc; ++k) {
      if (argv[k][0] != '+') words_.push_back(argv[k]);
    }
  }

  // "--name value", the value or the fallback
  std::string option(const std::string& name, const std::string& fallback) {
    std::string value = fallback;
    for (size_t k = 0; k + 1 < words_.size();) {
      if (words_[k] == name) {
        value = words_[k + 1];
        words_.erase(words_.begin() + k, words_.begin() + k + 2);
      } else {
        ++k;
      }
    }
    return value;
  }

  // A bare word, true when it was given
  bool flag(const std::string& word) {
    const size_t before = words_.size();
    words_.erase(std::remove(words_.begin(), words_.end(), word), words_.end());
    return words_.size() != before;
  }

  const std::vector<std::string>& names() const { return words_; }

 private:
  std::vector<std::string> words_;
};

struct CaseHooks {
  std::function<void()> before;                        // ahead of each case
  std::function<void()> after;                         // at its end, still counted to it
  std::function<void(const std::string&)> watchdog;    // after its watchdog expired
};

inline std::vector<Case> cases_of(const std::vector<CaseGroup>& groups) {
  std::vector<Case> cases;
  for (const CaseGroup& group : groups) cases.insert(cases.end(), group.second.begin(), group.second.end());
  return cases;
}

// Runs the cases in order, one PASS or FAIL line each, then the count line.
// Returns the exit status.
inline int run_cases(const std::vector<Case>& tests, int failed = 0, const CaseHooks& hooks = {}) {
  // Mutant runs set CMB_FIRST_FAIL and stop at the first failing case, since one
  // failure kills the mutant
  const bool first_fail = std::getenv("CMB_FIRST_FAIL") != nullptr;
  int passed = 0;
  for (const Case& test : tests) {
    if (first_fail && failed != 0) {
      std::printf("SKIP %s (CMB_FIRST_FAIL set)\n", test.first.c_str());
      continue;
    }
    Context context;
    context.name = test.first;
    current = &context;
    case_cycles = 0;
    if (hooks.before) hooks.before();
    const auto begin = std::chrono::steady_clock::now();
    try {
      test.second();
    } catch (const WatchdogExpired& error) {
      std::printf("  WATCHDOG %s: %s\n", test.first.c_str(), error.what());
      ++context.failures;
      if (hooks.watchdog) hooks.watchdog(test.first);
    } catch (const std::exception& error) {
      check(false, "exception: %s", error.what());
    }
    if (hooks.after) hooks.after();
    const double seconds =
        std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
    char cycles[40] = "";
    if (case_cycles != 0) {
      std::snprintf(cycles, sizeof(cycles), ", %llu cycles",
                    static_cast<unsigned long long>(case_cycles));
    }
    if (context.failures == 0) {
      ++passed;
      std::printf("PASS %s (%.1f s%s)\n", test.first.c_str(), seconds, cycles);
    } else {
      ++failed;
      std::printf("FAIL %s (%d failed checks, %.1f s%s)\n", test.first.c_str(), context.failures,
                  seconds, cycles);
    }
    std::fflush(stdout);
    current = nullptr;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

// First case of that name in the default list or a group
inline const Case* find_case(const std::string& name, const std::vector<Case>& cases,
                             const std::vector<CaseGroup>& groups) {
  for (const Case& item : cases) {
    if (item.first == name) return &item;
  }
  for (const CaseGroup& group : groups) {
    for (const Case& item : group.second) {
      if (item.first == name) return &item;
    }
  }
  return nullptr;
}

// The cases named on the command line, in that order, where a group name stands
// for its cases. A name with a leading minus (-single_case) takes that case out
// of the selection, which is the default list when no other name is given.
// Without names the default list runs. An unknown name, or a minus name that
// matches no selected case, is a failed case of its own.
inline int run_selected(const std::vector<std::string>& names, const std::vector<Case>& cases,
                        const std::vector<CaseGroup>& groups = {}, const CaseHooks& hooks = {}) {
  if (names.empty()) return run_cases(cases, 0, hooks);
  std::vector<Case> tests;
  std::vector<std::string> dropped;
  int unknown = 0;
  for (const std::string& name : names) {
    if (name.size() > 1 && name[0] == '-') {
      dropped.push_back(name.substr(1));
      continue;
    }
    const auto group = std::find_if(groups.begin(), groups.end(),
                                    [&](const CaseGroup& item) { return item.first == name; });
    const Case* single = find_case(name, cases, groups);
    if (group != groups.end()) {
      tests.insert(tests.end(), group->second.begin(), group->second.end());
    } else if (single != nullptr) {
      tests.push_back(*single);
    } else {
      std::printf("FAIL %s (no such case or group)\n", name.c_str());
      ++unknown;
    }
  }
  if (tests.empty() && unknown == 0) tests = cases;
  for (const std::string& name : dropped) {
    const auto kept = std::remove_if(tests.begin(), tests.end(),
                                     [&](const Case& item) { return item.first == name; });
    if (kept == tests.end()) {
      std::printf("FAIL -%s (no such case in the selection)\n", name.c_str());
      ++unknown;
    }
    tests.erase(kept, tests.end());
  }
  return run_cases(tests, unknown, hooks);
}

// REGISTER ACCESS
inline const char* master_name(Master via) { return via == Master::kTap ? "TAP" : "APB"; }

inline std::string response_text(const RegResult& result) {
  char text[96];
  std::snprintf(text, sizeof(text), "done %d err %d met %d core %d timeout %d rdata 0x%x",
                result.done, result.error, result.met_reset, result.core_reset, result.timeout,
                result.rdata);
  return text;
}

// Completed with an error, and no reset or time-out was involved
inline bool refused(const RegResult& result) {
  return result.done && result.error && !result.met_reset && !result.core_reset &&
         !result.timeout;
}

inline uint32_t read_ok(Harness& h, Master via, uint32_t addr) {
  const RegResult result = h.reg(via, false, addr);
  check(result.ok(), "read 0x%03x via %s not ok (%s)", addr, master_name(via),
        response_text(result).c_str());
  return result.rdata;
}

inline void write_ok(Harness& h, Master via, uint32_t addr, uint32_t data) {
  const RegResult result = h.reg(via, true, addr, data);
  check(result.ok(), "write 0x%08x to 0x%03x via %s not ok (%s)", data, addr, master_name(via),
        response_text(result).c_str());
}

inline bool write_refused(Harness& h, Master via, uint32_t addr, uint32_t data) {
  return refused(h.reg(via, true, addr, data));
}

// Refused reads return 0
inline bool read_refused(Harness& h, Master via, uint32_t addr) {
  const RegResult result = h.reg(via, false, addr);
  return refused(result) && result.rdata == 0;
}

inline void expect_write_refused(Harness& h, Master via, uint32_t addr, uint32_t data,
                                 const char* what = "") {
  const RegResult result = h.reg(via, true, addr, data);
  check(refused(result) && result.rdata == 0,
        "write 0x%08x to 0x%03x via %s%s%s not refused (%s)", data, addr, master_name(via),
        what[0] ? " " : "", what, response_text(result).c_str());
}

inline void expect_read_refused(Harness& h, Master via, uint32_t addr) {
  const RegResult result = h.reg(via, false, addr);
  check(refused(result) && result.rdata == 0, "read 0x%03x via %s not refused (%s)", addr,
        master_name(via), response_text(result).c_str());
}

// REGISTER ACCESS TIMING
// An access served in cycle s is performed in s + 2, a write is seen from s + 3,
// and the response reaches the host in s + R, R = 3 + 2 x FABRIC_LAT. The next
// access is served no earlier than s + R. Every cycle the suites expect of a
// register access is derived from these three figures.
constexpr uint64_t kPerformLat = 2;
constexpr uint64_t kAcceptLat = 3;
inline uint64_t reg_lat(const Harness& h) { return 3 + 2 * static_cast<uint64_t>(h.fabric_lat()); }

// An APB transfer is served R cycles before its PREADY cycle, whether it waited
// for the TAP or not
inline uint64_t apb_served(const Harness& h, const ApbBfm::Transfer& t) { return t.end_cycle - reg_lat(h); }
inline uint64_t apb_performed(const Harness& h, const ApbBfm::Transfer& t) { return apb_served(h, t) + kPerformLat; }
inline uint64_t apb_accepted(const Harness& h, const ApbBfm::Transfer& t) { return apb_served(h, t) + kAcceptLat; }

// With nothing in its way, a transfer posted between edges p and p + 1 has its
// setup phase in cycle p + 2, is served in p + 3 and ends in p + 3 + R. The next
// transfer of a back-to-back pair ends R + 2 cycles after the first.
inline uint64_t apb_lead(const Harness& h) { return 3 + reg_lat(h); }
inline uint64_t apb_back_to_back(const Harness& h) { return 2 + reg_lat(h); }

// APB transfer for the BFM queue, where a case times its own transfers
inline ApbBfm::Transfer apb_transfer(bool write, uint32_t addr, uint32_t data = 0) {
  ApbBfm::Transfer item;
  item.write = write;
  item.addr = addr;
  item.wdata = data;
  return item;
}

// REGACC response after at least 8 TCK in Run-Test/Idle, polled while pending
inline uint64_t poll_response(Harness& h) {
  h.tap().idle(8);
  uint64_t response = h.tap().poll();
  for (int k = 0; k < 16 && TapBfm::pending(response); ++k) {
    h.tap().idle(8);
    response = h.tap().poll();
  }
  return response;
}

// Through the harness's selected master
inline uint32_t read_ok(Harness& h, uint32_t addr) { return read_ok(h, h.master, addr); }
inline void write_ok(Harness& h, uint32_t addr, uint32_t data) { write_ok(h, h.master, addr, data); }
inline bool read_refused(Harness& h, uint32_t addr) { return read_refused(h, h.master, addr); }
inline bool write_refused(Harness& h, uint32_t addr, uint32_t data) {
  return write_refused(h, h.master, addr, data);
}
inline void expect_write_refused(Harness& h, uint32_t addr, uint32_t data, const char* what = "") {
  expect_write_refused(h, h.master, addr, data, what);
}
inline void expect_read_refused(Harness& h, uint32_t addr) { expect_read_refused(h, h.master, addr); }

// REPAIR WORDS
// Three register words, REPAIR_W bits in all
inline std::array<uint32_t, 3> words_of(const RepairWord& word) {
  const Bits packed = word.packed();
  return {static_cast<uint32_t>(packed.w[0]), static_cast<uint32_t>(packed.w[0] >> 32),
          static_cast<uint32_t>(packed.w[1]) & 0x3FFFFFFFu};
}

inline RepairWord word_from(const std::array<uint32_t, 3>& words) {
  Bits packed;
  packed.w[0] = uint64_t(words[0]) | (uint64_t(words[1]) << 32);
  packed.w[1] = words[2] & 0x3FFFFFFFu;
  return RepairWord::from_packed(packed);
}

// REPAIR CHAIN
constexpr uint32_t kChainShift = 1u << 1;
constexpr uint32_t kChainUpdate = 1u << 2;
constexpr uint32_t kChainReplace = 1u << 3;
constexpr uint32_t kChainBusy = 1u << 0;
constexpr uint32_t kChainWindow = 1u << 1;
constexpr uint32_t kChainCaptured = 1u << 2;
constexpr uint32_t kChainValid = 1u << 3;

inline std::vector<chain::Spares> chain_spares(Harness& h) {
  std::vector<chain::Spares> spares;
  for (int i = 0; i < h.num_inst(); ++i) spares.push_back(chain::spares_of(h.shape(i)));
  return spares;
}

inline uint32_t chain_length(Harness& h) { return chain::chain_length(chain_spares(h)); }
inline uint32_t segment_bits(Harness& h, int inst) { return chain::segment_length(chain::spares_of(h.shape(inst))); }

// Busy cycles that the specification allows a command
inline uint64_t chain_busy_bound(Harness& h, uint32_t command) {
  if (command == kChainShift || command == kChainReplace) return chain::rotation_busy(chain_length(h));
  return command == kCapture ? chain::kCaptureBusy : chain::kUpdateBusy;
}

inline const char* chain_command_name(uint32_t command) {
  switch (command) {
    case kCapture: return "CAPTURE";
    case kChainShift: return "SHIFT";
    case kChainUpdate: return "UPDATE";
    case kChainReplace: return "REPLACE";
    default: return "CHAIN_CTRL";
  }
}

inline void write_window(Harness& h, Master via, const RepairWord& word) {
  const std::array<uint32_t, 3> words = words_of(word);
  for (uint32_t w = 0; w < 3; ++w) write_ok(h, via, kChainWord + w, words[w]);
}

inline RepairWord read_window(Harness& h, Master via = Master::kApb) {
  std::array<uint32_t, 3> words{};
  for (uint32_t w = 0; w < 3; ++w) words[w] = read_ok(h, via, kChainWord + w);
  return word_from(words);
}

// One CHAIN_CTRL write, then CHAIN_STATUS polled until busy is clear. Over APB the
// polls run back to back, so busy is bracketed within a poll: it was still high in
// the cycle in which the last poll that saw it was performed, at the earliest three
// cycles after its setup cycle, and it was low in the cycle in which the first poll
// that did not was performed.
struct ChainCommand {
  bool accepted = false;
  bool timeout = false;
  bool exact = false;           // APB, cycles below are set
  uint64_t accepted_cycle = 0;  // the write is seen from this cycle
  uint64_t last_busy = 0;       // earliest cycle of the last poll that saw busy, 0 if none
  uint64_t idle = 0;            // cycle of the first poll that saw busy clear
  uint32_t status = 0;          // CHAIN_STATUS read by that poll

  uint64_t busy_at_least() const { return last_busy > accepted_cycle ? last_busy - accepted_cycle : 0; }
  uint64_t busy_at_most() const { return idle > accepted_cycle ? idle - accepted_cycle : 0; }
};

inline ChainCommand chain_command(Harness& h, uint32_t command, Master via = Master::kApb) {
  ChainCommand result;
  const uint64_t limit = 4 * chain_busy_bound(h, kChainShift) + 2000;
  if (via == Master::kApb) {
    const size_t index = h.apb().post({true, kChainCtrl, command});
    h.apb().wait_idle();
    const ApbBfm::Transfer write = h.apb().results()[index];
    result.accepted = write.done && !write.slverr && !write.timeout;
    if (!result.accepted) return result;
    result.exact = true;
    result.accepted_cycle = apb_accepted(h, write);
    for (;;) {
      const size_t poll = h.apb().post({false, kChainStatus});
      h.apb().wait_idle();
      const ApbBfm::Transfer& read = h.apb().results()[poll];
      if (read.done && !read.slverr && !(read.rdata & kChainBusy)) {
        result.idle = apb_performed(h, read);
        result.status = read.rdata;
        return result;
      }
      if (read.done && !read.slverr) result.last_busy = read.setup_cycle + 1 + kPerformLat;
      if (h.cycle() > result.accepted_cycle + limit) {
        result.timeout = true;
        return result;
      }
    }
  }
  result.accepted = h.reg(via, true, kChainCtrl, command).ok();
  if (!result.accepted) return result;
  const uint64_t start = h.cycle();
  for (;;) {
    const RegResult read = h.reg(via, false, kChainStatus);
    if (read.ok() && !(read.rdata & kChainBusy)) {
      result.status = read.rdata;
      return result;
    }
    if (h.cycle() > start + limit) {
      result.timeout = true;
      return result;
    }
  }
}

// The command accepted and busy within the specification's bound
inline ChainCommand chain_run(Harness& h, uint32_t command, const std::string& when,
                              Master via = Master::kApb) {
  const ChainCommand result = chain_command(h, command, via);
  const char* name = chain_command_name(command);
  check(result.accepted, "%s: %s via %s refused", when.c_str(), name, master_name(via));
  check(!result.timeout, "%s: CHAIN_STATUS.busy still set long after %s", when.c_str(), name);
  const uint64_t bound = chain_busy_bound(h, command);
  check(!result.exact || result.busy_at_least() <= bound, "%s: %s busy at least %llu cycles, bound %llu",
        when.c_str(), name, static_cast<unsigned long long>(result.busy_at_least()),
        static_cast<unsigned long long>(bound));
  return result;
}

// SHIFT of one instance, the window it leaves
inline RepairWord chain_shift(Harness& h, uint32_t inst, Master via = Master::kApb) {
  write_ok(h, via, kChainInst, inst);
  chain_run(h, kChainShift, "SHIFT of instance " + std::to_string(inst), via);
  return read_window(h, via);
}

inline void chain_replace(Harness& h, uint32_t inst, const RepairWord& word, Master via = Master::kApb) {
  write_ok(h, via, kChainInst, inst);
  write_window(h, via, word);
  chain_run(h, kChainReplace, "REPLACE of instance " + std::to_string(inst), via);
}

// Every segment, one SHIFT each
inline std::vector<RepairWord> chain_segments(Harness& h, Master via = Master::kApb) {
  std::vector<RepairWord> words;
  for (int i = 0; i < h.num_inst(); ++i) words.push_back(chain_shift(h, static_cast<uint32_t>(i), via));
  return words;
}

// Repair words through CAPTURE and a SHIFT per instance: the merged word of an
// instance whose latest verdict is clean or repairable while RA_STATUS.valid is
// set, the applied word otherwise
inline std::vector<RepairWord> captured_words(Harness& h, Master via = Master::kApb) {
  chain_run(h, kCapture, "CAPTURE to read the repair words", via);
  return chain_segments(h, via);
}

inline RepairWord captured_word(Harness& h, int inst, Master via = Master::kApb) {
  chain_run(h, kCapture, "CAPTURE to read a repair word", via);
  return chain_shift(h, static_cast<uint32_t>(inst), via);
}

// MODEL
inline uint64_t splitmix(uint64_t& state) {
  uint64_t z = (state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

inline RunConfig make_config(Harness& h, uint32_t mode, uint32_t sel,
                             const std::vector<uint64_t>& program = {},
                             uint32_t toggle_budget = 0xFFFF) {
  RunConfig config;
  config.mode = mode;
  config.inst_sel = sel & h.all_inst_mask();
  config.toggle_budget = toggle_budget;
  for (size_t k = 0; k < program.size() && k < config.ucode.size(); ++k) config.ucode[k] = program[k];
  return config;
}

inline RunConfig make_config(Harness& h, const RunSpec& spec,
                             const std::vector<uint64_t>& program = {}) {
  RunConfig config = make_config(h, spec.mode, spec.inst_sel, program);
  config.step_budget = spec.step_budget;
  config.toggle_budget = spec.toggle_budget;
  return config;
}

inline RunSpec spec_of(const RunConfig& config, uint64_t timeout = RunSpec{}.timeout_cycles) {
  RunSpec spec;
  spec.mode = config.mode;
  spec.inst_sel = config.inst_sel;
  spec.step_budget = config.step_budget;
  spec.toggle_budget = config.toggle_budget;
  spec.timeout_cycles = timeout;
  return spec;
}

// Loads the program of a microcode run less its trailing empty entries, true when refused
inline bool load_run_program(Harness& h, const RunConfig& config) {
  if ((config.mode & 3) != kSrcUcode) return false;
  std::vector<uint64_t> program(config.ucode.begin(), config.ucode.end());
  while (program.size() > 1 && program.back() == 0 && program[program.size() - 2] == 0) program.pop_back();
  return h.load_ucode(program);
}

inline void load_program(Harness& h, const RunConfig& config) {
  check(!load_run_program(h, config), "microcode load refused");
}

inline std::vector<MemModel> snapshot(Harness& h) {
  std::vector<MemModel> copies;
  for (int i = 0; i < h.num_inst(); ++i) copies.push_back(h.mem(i));
  return copies;
}

// Reference outcome on copies of the harness memories as they are now
inline RunOutcome predict(Harness& h, const RunConfig& config) {
  std::vector<InstShape> shapes;
  std::vector<MemModel> copies = snapshot(h);
  std::vector<MemModel*> pointers;
  for (int i = 0; i < h.num_inst(); ++i) {
    shapes.push_back(h.shape(i));
    pointers.push_back(&copies[i]);
  }
  return RefModel(shapes).run(config, pointers);
}

inline RunOutcome predict(Harness& h, const RunSpec& spec,
                          const std::vector<uint64_t>& program = {}) {
  return predict(h, make_config(h, spec, program));
}

inline std::string fault_list(Harness& h, int inst) {
  std::string text;
  for (const std::string& fault : h.mem(inst).faults()) text += (text.empty() ? "" : ", ") + fault;
  return text.empty() ? "none" : text;
}

inline uint32_t sum_of(const std::vector<uint32_t>& counts) {
  uint32_t sum = 0;
  for (const uint32_t count : counts) sum += count;
  return sum;
}

// Completion, FAIL_COUNT and INST_FAIL of a run against the model
inline void compare_fail_counts(Harness& h, const RunResult& seen, const RunOutcome& want,
                                const char* label) {
  check(!seen.timeout, "%s: no done", label);
  check(!seen.start_refused, "%s: set-up or START refused", label);
  for (int i = 0; i < h.num_inst(); ++i) {
    const uint32_t count = i < static_cast<int>(seen.fail_count.size()) ? seen.fail_count[i] : 0xFFFFFFFFu;
    check(count == want.fail_count[i], "%s: FAIL_COUNT[%d] %u model %u (faults %s)", label, i, count,
          want.fail_count[i], fault_list(h, i).c_str());
  }
  check(seen.inst_fail == want.inst_fail, "%s: INST_FAIL 0x%02x model 0x%02x", label, seen.inst_fail,
        want.inst_fail);
}

// Done set and busy clear within the given cycles
inline bool wait_run_end(Harness& h, uint64_t cycles) {
  return h.run_until([&h] { return h.done() && !h.busy(); }, cycles);
}

// FUNCTIONAL PORTS
inline void functional_write(Harness& h, int inst, uint32_t addr, const Bits& data) {
  FnDrive& fn = h.fn(inst);
  fn.ce = true;
  fn.we = true;
  fn.addr = addr;
  fn.wdata = data;
  fn.wmask = Bits::ones(static_cast<int>(h.shape(inst).width));
  h.clock(1);
  fn.ce = false;
  fn.we = false;
  h.clock(1);
}

inline Bits functional_read(Harness& h, int inst, uint32_t addr) {
  FnDrive& fn = h.fn(inst);
  fn.ce = true;
  fn.we = false;
  fn.addr = addr;
  h.clock(1);
  fn.ce = false;
  h.clock(h.shape(inst).read_lat);
  const Bits read = h.fn_rdata(inst) & Bits::ones(static_cast<int>(h.shape(inst).width));
  h.clock(1);
  return read;
}

// PIN ACCESS
// Packed buses are plain integers or VlWide words, depending on their width
constexpr int kPortAddrW = 16;

template <typename T>
std::enable_if_t<std::is_integral_v<T>, uint64_t> pin(const T& signal, int lsb, int width) {
  const uint64_t mask = width >= 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1;
  return (static_cast<uint64_t>(signal) >> lsb) & mask;
}

template <std::size_t W>
uint64_t pin(const VlWide<W>& signal, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    value |= uint64_t((signal[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return value;
}

template <std::size_t W>
bool wide_equal(const VlWide<W>& a, const VlWide<W>& b) {
  for (std::size_t k = 0; k < W; ++k) {
    if (a[k] != b[k]) return false;
  }
  return true;
}

template <typename T>
void set_pin(T& signal, int lsb, int width, uint64_t value) {
  const uint64_t mask = (width >= 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1) << lsb;
  const uint64_t old = static_cast<uint64_t>(signal);
  signal = static_cast<T>((old & ~mask) | ((value << lsb) & mask));
}

// Presents a functional read on ROM r for one cycle. The harness drives the
// functional ROM inputs to 0 at every edge, so the pins are set between edges.
inline void present_fn_read(Harness& h, int r, uint32_t addr) {
  Vcmb_tb_top& dut = h.dut();
  set_pin(dut.i_fn_rom_ce, r, 1, 1);
  set_pin(dut.i_fn_rom_addr, r * kPortAddrW, kPortAddrW, addr);
  dut.eval();
}

// OPENOCD OVER REMOTE_BITBANG
inline std::string read_text(const std::string& path) {
  std::ifstream file(path);
  std::stringstream text;
  text << file.rdbuf();
  return text.str();
}

// Hex numbers after the first occurrence of key, up to the end of its line
inline std::vector<uint64_t> hex_after(const std::string& text, const std::string& key) {
  std::vector<uint64_t> values;
  const size_t position = text.find(key);
  if (position == std::string::npos) return values;
  const size_t begin = position + key.size();
  const size_t end = text.find('\n', begin);
  std::istringstream line(text.substr(begin, end == std::string::npos ? std::string::npos : end - begin));
  std::string token;
  while (line >> token) values.push_back(std::stoull(token, nullptr, 16));
  return values;
}

struct OpenOcdRun {
  bool started = false;  // listening and forked
  bool passed = false;   // exited with status 0
  bool quit = false;     // the client quit the server
  int port = 0;
  int exit_code = -1;
  std::string log;       // OpenOCD output
};

// Serves OpenOCD with the configuration given until it exits, for at most
// max_cycles i_clk cycles and two minutes. The output is kept in log_file.
inline OpenOcdRun run_openocd(Harness& h, const std::string& config_file,
                              const std::string& log_file, uint64_t max_cycles) {
  OpenOcdRun run;
  run.port = h.bitbang_listen(0);
  check(run.port > 0, "cannot listen on 127.0.0.1");
  if (run.port <= 0) return run;

  const pid_t child = fork();
  if (child == 0) {
    FILE* out = std::freopen(log_file.c_str(), "w", stdout);
    if (out) dup2(fileno(stdout), STDERR_FILENO);
    const std::string port_command = "set CMB_PORT " + std::to_string(run.port);
    execlp("openocd", "openocd", "-c", port_command.c_str(), "-f", config_file.c_str(),
           static_cast<char*>(nullptr));
    std::printf("openocd could not be started\n");
    _exit(127);
  }
  check(child > 0, "fork failed");
  if (child <= 0) return run;
  run.started = true;

  int status = 0;
  bool exited = false;
  try {
    run.quit = h.bitbang_serve(120.0, max_cycles, [&] {
      exited = waitpid(child, &status, WNOHANG) == child;
      return !exited;
    });
  } catch (...) {
    // A watchdog leaves the client connected, so it is stopped before the case ends
    if (!exited) {
      kill(child, SIGKILL);
      waitpid(child, &status, 0);
    }
    throw;
  }
  for (int k = 0; k < 100 && !exited; ++k) {
    exited = waitpid(child, &status, WNOHANG) == child;
    if (!exited) std::this_thread::sleep_for(std::chrono::milliseconds(100));
  }
  if (!exited) {
    kill(child, SIGKILL);
    waitpid(child, &status, 0);
  }
  run.log = read_text(log_file);
  run.exit_code = WIFEXITED(status) ? WEXITSTATUS(status) : -1;
  run.passed = exited && run.exit_code == 0;
  check(run.passed, "openocd missing or failed (exit %d), log in %s", run.exit_code,
        log_file.c_str());
  check(run.quit, "remote_bitbang client did not quit");
  return run;
}

}  // namespace cmb::test

#include <algorithm>
#include <array>
#include <cstdio>
#include <iterator>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "cmb_harness.h"
#include "cmb_ra_model.h"
#include "cmb_ref_model.h"
#include "cmb_repair_common.h"
#include "cmb_test_common.h"

using namespace cmb;
using namespace cmb::test;

namespace {

// PC REGISTER
constexpr uint32_t kDepthShift = 8;
constexpr uint32_t kPcFields = 0x73F;  // [5:0] program counter, [10:8] depth

constexpr uint32_t pc_word(uint32_t entry, uint32_t depth) { return entry | (depth << kDepthShift); }
constexpr uint32_t depth_of(uint32_t value) { return (value >> kDepthShift) & 7u; }

// A PC read is placed kLead cycles into its pause, past the instructions ahead
// of it, and counts as inside only with kMargin cycles to spare on both sides,
// because the START and the serving cycle of a read are known to a cycle or two.
constexpr uint32_t kLongPause = 2047;
constexpr uint64_t kLead = 256;
constexpr uint64_t kMargin = 4;
constexpr uint64_t kTapSlots = 1536;  // element slots that leave room for a TAP read

// One read of PC and the cycles in which it can have been served
struct PcRead {
  Master via = Master::kApb;
  bool ok = false;
  uint32_t value = 0;
  uint64_t first = 0;
  uint64_t last = 0;
};

PcRead read_pc(Harness& h, Master via) {
  PcRead read;
  read.via = via;
  read.first = h.cycle();
  const RegResult result = h.reg(via, false, kPc);
  read.last = h.cycle();
  read.ok = result.ok();
  read.value = result.rdata;
  return read;
}

// PC once a run has ended, over both masters
void expect_pc(Harness& h, uint32_t want, const std::string& when) {
  for (const Master via : {Master::kApb, Master::kTap}) {
    const PcRead read = read_pc(h, via);
    check(read.ok && read.value == want, "%s: PC via %s reads 0x%03x (ok %d), expected 0x%03x", when.c_str(),
          master_name(via), read.value, read.ok, want);
  }
}

// Whether a read lies in [low, high] with the margin, and its value, as one check
void check_read(const PcRead& read, uint64_t low, uint64_t high, uint32_t want, const std::string& what) {
  const bool inside = read.first >= low + kMargin && read.last + kMargin <= high;
  check(inside, "%s via %s: served in cycles %llu to %llu, outside the sure cycles %llu to %llu", what.c_str(),
        master_name(read.via), static_cast<unsigned long long>(read.first),
        static_cast<unsigned long long>(read.last), static_cast<unsigned long long>(low),
        static_cast<unsigned long long>(high));
  check(read.ok && read.value == want, "%s via %s: PC 0x%03x (ok %d), expected 0x%03x", what.c_str(),
        master_name(read.via), read.value, read.ok, want);
}

// RUNS OF PAUSES
// A program whose only timed instructions are pauses. Every other instruction
// adds a few cycles that the specification does not fix. A whole run bounds
// them, because RUN_CYCLES less the pause slots is at least the cycles ahead of
// any pause.
struct Pause {
  uint32_t entry;
  uint32_t depth;
  uint32_t cycles;
};

struct Program {
  std::string name;
  std::vector<uint64_t> words;
  std::vector<Pause> pauses;  // in execution order

  uint64_t slots_before(size_t k) const {
    uint64_t slots = 0;
    for (size_t j = 0; j < k; ++j) slots += uint64_t(pauses[j].cycles) + 1;
    return slots;
  }
  uint64_t slots() const { return slots_before(pauses.size()); }
};

struct PauseRun {
  uint64_t start = 0;  // PREADY of the START write
  std::vector<std::pair<size_t, PcRead>> reads;
  RunResult result;
};

uint64_t start_run(Harness& h, uint32_t mode, uint32_t sel, uint32_t budget = 0xFFFF,
                   uint32_t step_budget = 0x00100000) {
  write_ok(h, Master::kApb, kInstSel, sel);
  write_ok(h, Master::kApb, kToggleBudget, budget);
  write_ok(h, Master::kApb, kStepBudget, step_budget);
  write_ok(h, Master::kApb, kMode, mode);
  const uint64_t start = apb_write_cycle(h, kCtrl, kStart);
  check(start != 0, "START refused");
  return start;
}

// PC by APB, then by TAP, kLead cycles into pause k
void read_in_pause(Harness& h, const Program& program, PauseRun& run, size_t k, bool tap = true) {
  const uint64_t at = run.start + program.slots_before(k) + kLead;
  h.run_until([&h, at] { return h.cycle() >= at; }, at);
  run.reads.emplace_back(k, read_pc(h, Master::kApb));
  if (tap) run.reads.emplace_back(k, read_pc(h, Master::kTap));
}

// START is accepted one cycle before its PREADY and clears the loop stack
// within 3 cycles. The runs that call this start at entry 0 with depth 0, so PC
// then reads 0 whether or not the first instruction has been fetched.
constexpr uint64_t kClearCycles = 3;

void expect_cleared(Harness& h, uint64_t start, const std::string& when) {
  h.run_until([&h, start] { return h.cycle() >= start + kClearCycles; }, kClearCycles + 1);
  const PcRead read = read_pc(h, Master::kApb);
  check(read.ok && read.value == 0, "%s: PC 0x%03x (ok %d) in cycle %llu, %llu cycles after the START, expected 0",
        when.c_str(), read.value, read.ok, static_cast<unsigned long long>(read.last),
        static_cast<unsigned long long>(read.last - start));
}

RunResult wait_end(Harness& h, const PauseRun& run, uint64_t limit) {
  const RunResult result = h.wait_done(limit, run.start);
  check(!result.timeout, "run did not end within %llu cycles", static_cast<unsigned long long>(limit));
  return result;
}

// Cycles of a whole run beyond its pause slots
uint64_t overhead_of(const Program& program, const RunResult& result) {
  check(result.run_cycles >= program.slots(), "%s: RUN_CYCLES %u below the %llu pause slots",
        program.name.c_str(), result.run_cycles, static_cast<unsigned long long>(program.slots()));
  return result.run_cycles >= program.slots() ? result.run_cycles - program.slots() : 0;
}

void check_pause_reads(const Program& program, const PauseRun& run, uint64_t overhead, const char* tag) {
  for (const auto& [k, read] : run.reads) {
    const Pause& pause = program.pauses[k];
    const uint64_t begin = run.start + program.slots_before(k);
    char what[160];
    std::snprintf(what, sizeof(what), "%s %s, pause %zu at entry %u depth %u", program.name.c_str(), tag, k,
                  pause.entry, pause.depth);
    check_read(read, begin + overhead, begin + pause.cycles, pc_word(pause.entry, pause.depth), what);
  }
}

// Loads the program, runs it to its end with a read in each long pause, and
// checks the ending, STEPS and the error code against the model
struct FullRun {
  PauseRun run;
  uint64_t overhead = 0;
};

FullRun run_program(Harness& h, const Program& program, uint32_t sel, uint32_t end_pc,
                    uint32_t step_budget = 0x00100000) {
  check(!h.load_ucode(program.words), "%s: load refused", program.name.c_str());
  RunConfig config = make_config(h, mode_of(kSrcUcode), sel, program.words);
  config.step_budget = step_budget;
  const RunOutcome want = predict(h, config);
  arm(h, case_bound(run_bound(want)));

  FullRun full;
  full.run.start = start_run(h, config.mode, config.inst_sel, config.toggle_budget, step_budget);
  expect_cleared(h, full.run.start, program.name + ", START");
  for (size_t k = 0; k < program.pauses.size(); ++k) {
    if (program.pauses[k].cycles >= kLongPause) read_in_pause(h, program, full.run, k);
  }
  full.run.result = wait_end(h, full.run, 2 * run_bound(want));
  const RunResult& result = full.run.result;
  const uint32_t error = want.err_code != kErrNone ? kStError : 0;
  check((result.status & (kStDone | kStError | kStAborted | kStFail)) == (kStDone | error) &&
            result.err_code == want.err_code,
        "%s: STATUS 0x%08x, model error code %u", program.name.c_str(), result.status, want.err_code);
  check(result.steps == want.steps, "%s: STEPS %u, model %u", program.name.c_str(), result.steps, want.steps);
  full.overhead = overhead_of(program, result);
  check_pause_reads(program, full.run, full.overhead, "run");
  note("%s: RUN_CYCLES %u, %llu cycles beyond the pauses, %zu reads", program.name.c_str(), result.run_cycles,
       static_cast<unsigned long long>(full.overhead), full.run.reads.size());
  expect_pc(h, end_pc, program.name + ", after the run");
  return full;
}

// ABORT while pause k runs, which must stop the run at that pause's entry and depth
void abort_in_pause(Harness& h, const Program& program, const PauseRun& run, size_t k, uint64_t overhead,
                    Master via, const std::string& when) {
  const Pause& pause = program.pauses[k];
  const uint64_t begin = run.start + program.slots_before(k);
  const uint64_t first = h.cycle();
  write_ok(h, via, kCtrl, kAbort);
  const uint64_t last = h.cycle();
  check(first >= begin + overhead + kMargin && last + kMargin <= begin + pause.cycles,
        "%s: ABORT via %s served in cycles %llu to %llu, outside pause %zu (sure from %llu to %llu)", when.c_str(),
        master_name(via), static_cast<unsigned long long>(first), static_cast<unsigned long long>(last), k,
        static_cast<unsigned long long>(begin + overhead), static_cast<unsigned long long>(begin + pause.cycles));
  const RunResult ended = wait_end(h, run, 2000);
  check((ended.status & (kStDone | kStAborted | kStError)) == (kStDone | kStAborted), "%s: STATUS 0x%08x",
        when.c_str(), ended.status);
  expect_pc(h, pc_word(pause.entry, pause.depth), when);
}

// Nested loops of both kinds to the stack's four frames, a pause at every
// depth on the way in and out, and the outer loop run twice
Program nested_program() {
  const uint32_t p = kLongPause;
  Program program;
  program.name = "nested loops";
  program.words = {
      pause(p), rep_begin(1),            // entries 0 and 1
      pause(p), bg_begin(1u << kSolid),  // 2 and 3
      pause(p), rep_begin(0),            // 4 and 5
      pause(p), bg_begin(1u << kLfsr),   // 6 and 7
      pause(p), bg_end(),                // 8 and 9
      pause(p), rep_end(),               // 10 and 11
      pause(p), bg_end(),                // 12 and 13
      pause(p), rep_end(),               // 14 and 15
      pause(p), end(),                   // 16 and 17
  };
  program.pauses.push_back({0, 0, p});
  for (int pass = 0; pass < 2; ++pass) {
    const Pause inner[] = {{2, 1, p}, {4, 2, p}, {6, 3, p}, {8, 4, p}, {10, 3, p}, {12, 2, p}, {14, 1, p}};
    program.pauses.insert(program.pauses.end(), std::begin(inner), std::end(inner));
  }
  program.pauses.push_back({16, 0, p});
  return program;
}

constexpr uint32_t kPauseInst = 0x8;  // instance 3, untouched by pauses

// CASES: LIVE PC

// The run ends at END (entry 17) with an empty stack, and a second run clears
// that value at its START
void test_pc_nested() {
  auto h = make_harness(401, case_bound(0));
  for (const Master via : {Master::kApb, Master::kTap}) {
    const uint32_t value = read_ok(*h, via, kPc);
    check(value == 0, "PC after reset via %s reads 0x%x", master_name(via), value);
  }
  const Program program = nested_program();
  run_program(*h, program, kPauseInst, pc_word(17, 0));
  run_program(*h, program, kPauseInst, pc_word(17, 0));
}

// Reads in pauses 0 and 1, then an ABORT in pause 1. Pause 1 gets no TAP read,
// so a TAP write still lands in it.
void abort_at_depth_one(Harness& h, const Program& program, PauseRun& run, uint64_t overhead, Master via,
                        const std::string& when, const char* tag) {
  read_in_pause(h, program, run, 0);
  read_in_pause(h, program, run, 1, false);
  abort_in_pause(h, program, run, 1, overhead, via, when);
  check_pause_reads(program, run, overhead, tag);
}

// ABORT and core reset at depth 4, each followed by a run that starts from an
// empty stack. The first run gives the bound on the instructions ahead of each
// pause. An ABORT leaves PC at the pause it stopped.
void test_pc_abort() {
  auto h = make_harness(402, case_bound(0));
  const Program program = nested_program();
  const FullRun full = run_program(*h, program, kPauseInst, pc_word(17, 0));
  arm(*h, case_bound(2 * full.run.result.run_cycles));

  PauseRun aborted;
  aborted.start = start_run(*h, mode_of(kSrcUcode), kPauseInst);
  expect_cleared(*h, aborted.start, "START after END");
  for (size_t k = 0; k <= 4; ++k) read_in_pause(*h, program, aborted, k);
  abort_in_pause(*h, program, aborted, 4, full.overhead, Master::kApb, "ABORT in the depth 4 pause");
  check_pause_reads(program, aborted, full.overhead, "aborted run");

  // The next run starts at entry 0 with an empty stack, and this one is aborted
  // from the TAP
  PauseRun again;
  again.start = start_run(*h, mode_of(kSrcUcode), kPauseInst);
  expect_cleared(*h, again.start, "START after an ABORT at depth 4");
  abort_at_depth_one(*h, program, again, full.overhead, Master::kTap, "ABORT from the TAP at depth 1",
                     "run after the ABORT");

  // A core reset in the depth 4 pause returns PC to its reset value
  PauseRun cut;
  cut.start = start_run(*h, mode_of(kSrcUcode), kPauseInst);
  expect_cleared(*h, cut.start, "START after an ABORT at depth 1");
  read_in_pause(*h, program, cut, 4);
  check_pause_reads(program, cut, full.overhead, "run cut by i_rst_n");
  h->set_rst_n(false);
  h->clock(8);
  h->set_rst_n(true);
  h->clock(8);
  check(!h->busy(), "busy after the core reset");
  expect_pc(*h, 0, "after a core reset in the depth 4 pause");

  // The store keeps the program through i_rst_n
  PauseRun after;
  after.start = start_run(*h, mode_of(kSrcUcode), kPauseInst);
  abort_at_depth_one(*h, program, after, full.overhead, Master::kApb, "ABORT at depth 1 after the core reset",
                     "run after the core reset");
}

// Error stops with frames on the stack. Each program begins with a pause at
// depth 0. PC keeps the entry at which the error stopped the run, which reads 0
// for a fetch at entry 64, and the depth at that point. A second START clears it
// and the run stops at the same place again.
void test_pc_errors() {
  auto h = make_harness(403, case_bound(0));
  const uint32_t p = kLongPause;
  std::vector<uint64_t> range_words = {pause(p), rep_begin(0), rep_begin(0), pause(p)};
  while (range_words.size() < 64) range_words.push_back(pause(0));
  Program range{"program counter range", range_words, {{0, 0, p}, {3, 2, p}}};
  for (uint32_t entry = 4; entry < 64; ++entry) range.pauses.push_back({entry, 2, 0});

  struct ErrorCase {
    Program program;
    uint32_t code;
    uint32_t step_budget;
    uint32_t end_pc;
  };
  std::vector<ErrorCase> cases = {
      {{"stack overflow",
        {pause(p), rep_begin(0), bg_begin(1), rep_begin(0), bg_begin(1), pause(p), rep_begin(0), end()},
        {{0, 0, p}, {5, 4, p}}},
       kErrOverflow,
       0x00100000,
       pc_word(6, 4)},
      {{"stack underflow", {pause(p), rep_begin(0), pause(p), bg_end(), end()}, {{0, 0, p}, {2, 1, p}}},
       kErrUnderflow,
       0x00100000,
       pc_word(3, 1)},
      {range, kErrPcRange, 0x00100000, pc_word(0, 2)},
  };
  // Nine steps reach the pause at depth 4, and BG_END at entry 9 would be the tenth
  Program budget = nested_program();
  budget.name = "step budget";
  budget.pauses.resize(5);
  cases.push_back({budget, kErrStepBudget, 9, pc_word(9, 4)});

  for (const ErrorCase& item : cases) {
    for (int pass = 0; pass < 2; ++pass) {
      const FullRun full = run_program(*h, item.program, kPauseInst, item.end_pc, item.step_budget);
      check(full.run.result.err_code == item.code, "%s: error code %u, expected %u", item.program.name.c_str(),
            full.run.result.err_code, item.code);
    }
  }
}

// Two groups, each ending at END (entry 4) with two frames left on the stack.
// Groups that the model forms for a selection expected to split in two
std::vector<uint32_t> two_groups(Harness& h, uint32_t sel, uint32_t budget) {
  std::vector<InstShape> shapes;
  for (int i = 0; i < h.num_inst(); ++i) shapes.push_back(h.shape(i));
  uint32_t overweight = 0;
  const std::vector<uint32_t> groups = RefModel::form_groups(shapes, sel, budget, &overweight);
  check(groups.size() == 2, "INST_SEL 0x%x with budget %u forms %zu groups, expected 2", sel, budget, groups.size());
  return groups;
}

// The run ends with the depth at which the second group's END was executed.
void test_pc_groups() {
  auto h = make_harness(404, case_bound(0));
  const uint32_t p = kLongPause;
  const uint32_t sel = 0x88;
  const uint32_t budget = 5;
  const std::vector<uint32_t> groups = two_groups(*h, sel, budget);

  Program program{"frames left at END", {pause(p), rep_begin(0), bg_begin(1), pause(p), end()}, {}};
  for (size_t g = 0; g < groups.size(); ++g) {
    program.pauses.push_back({0, 0, p});
    program.pauses.push_back({3, 2, p});
  }
  check(!h->load_ucode(program.words), "load refused");
  RunConfig config = make_config(*h, mode_of(kSrcUcode), sel, program.words, budget);
  const RunOutcome want = predict(*h, config);
  arm(*h, case_bound(2 * run_bound(want)));

  for (int pass = 0; pass < 2; ++pass) {
    PauseRun run;
    run.start = start_run(*h, config.mode, sel, budget);
    expect_cleared(*h, run.start, pass == 0 ? "first START" : "second START");
    for (size_t k = 0; k < program.pauses.size(); ++k) read_in_pause(*h, program, run, k);
    run.result = wait_end(*h, run, 2 * run_bound(want));
    check((run.result.status & (kStDone | kStError | kStAborted)) == kStDone && run.result.steps == want.steps,
          "STATUS 0x%08x STEPS %u, model %u", run.result.status, run.result.steps, want.steps);
    check_pause_reads(program, run, overhead_of(program, run.result), "two groups");
    expect_pc(*h, pc_word(4, 2), "after the end of the second group");
  }
}

// BUILT-IN ALGORITHMS
// The program counter of a built-in run is the entry of the algorithm ROM. An
// element's slots are its in-range accesses on the memory port, so the access
// trace of one instance marks where each element ran.
struct RomElement {
  uint32_t entry;
  uint32_t depth;
  uint64_t accesses;
};

std::vector<RomElement> rom_elements(const InstShape& shape, uint32_t src, uint32_t alg) {
  std::vector<RomElement> elements;
  const auto& algorithms = builtin_algorithms();
  uint32_t entry = 0;
  for (uint32_t a = 0; a < kBuiltinSetSize; ++a) {
    uint32_t depth = 0;
    for (const uint64_t word : algorithms[a]) {
      const uint32_t opcode = static_cast<uint32_t>(word >> 44) & 0xF;
      const bool selected = src == kSrcSet || a == alg;
      if (opcode == kElement && selected) {
        uint64_t per_address = 0;
        for (uint32_t j = 0; j <= ((word >> 33) & 7u); ++j) {
          const uint32_t kind = (word >> (3 * j + 1)) & 3u;
          if (kind != kIdle) per_address += kind == kWrite ? ((word >> 25) & 0xFFu) + 1 : 1;
        }
        elements.push_back({entry, depth, per_address * own_length(shape, (word >> 40) & 3u)});
      }
      if (opcode == kBgBegin) {
        const uint32_t mask = (word >> 36) & 0xFFu;
        check(mask != 0 && (mask & (mask - 1)) == 0 && !(mask & ((1u << kWalkOnes) | (1u << kWalkZeros))),
              "ROM entry %u: a background loop of more than one pass", entry);
      }
      check(opcode != kRepBegin, "ROM entry %u: a repeat loop", entry);
      if (opcode == kBgBegin || opcode == kRepBegin) ++depth;
      if ((opcode == kBgEnd || opcode == kRepEnd) && depth > 0) --depth;
      ++entry;
    }
  }
  return elements;
}

// First entry of the run and PC once it has ended, the END of its last algorithm
struct RomSpan {
  uint32_t first;
  uint32_t end_pc;
};

RomSpan rom_span(uint32_t src, uint32_t alg) {
  const auto& algorithms = builtin_algorithms();
  RomSpan span{0, 0};
  uint32_t entry = 0;
  for (uint32_t a = 0; a < kBuiltinSetSize; ++a) {
    const bool selected = src == kSrcSet || a == alg;
    if (selected && (src != kSrcSet || a == 0)) span.first = entry;
    uint32_t depth = 0;
    for (const uint64_t word : algorithms[a]) {
      const uint32_t opcode = static_cast<uint32_t>(word >> 44) & 0xF;
      if (opcode == kEnd && selected) span.end_pc = pc_word(entry, depth);
      if (opcode == kBgBegin || opcode == kRepBegin) ++depth;
      if ((opcode == kBgEnd || opcode == kRepEnd) && depth > 0) --depth;
      ++entry;
    }
  }
  return span;
}

void test_pc_builtin() {
  auto h = make_harness(406, case_bound(0));
  const int inst = 6;
  const InstShape& shape = h->shape(inst);
  check(shape.depth == (1u << shape.aw()), "instance %d has out-of-range addresses", inst);
  const uint64_t delay = h->fabric_lat() + 6 - shape.read_lat;  // slot to memory access

  std::vector<uint64_t> accesses;
  h->add_monitor([&accesses, inst](Harness& edge) {
    const MemPort& port = edge.mem_port(inst);
    if (port.test_mode && port.ce) accesses.push_back(edge.cycle());
  });

  struct Source {
    uint32_t src;
    uint32_t alg;
  };
  const Source sources[] = {{kSrcSet, 0}, {kSrcOne, 0}, {kSrcOne, 2}};
  for (const Source& source : sources) {
    const uint32_t mode = mode_of(source.src, source.alg);
    const std::vector<RomElement> elements = rom_elements(shape, source.src, source.alg);
    const RunOutcome want = predict(*h, make_config(*h, mode, 1u << inst));
    arm(*h, case_bound(run_bound(want)));
    accesses.clear();

    const RomSpan span = rom_span(source.src, source.alg);
    const uint64_t start = start_run(*h, mode, 1u << inst);
    char label[40];
    std::snprintf(label, sizeof(label), "MODE 0x%x", mode);

    // Checkerboard starts at entry 14, which a read this early may or may not see
    if (span.first == 0) expect_cleared(*h, start, std::string("START of ") + label);
    std::vector<std::pair<size_t, PcRead>> reads;
    uint64_t before = 0;
    for (size_t e = 0; e < elements.size(); ++e) {
      const uint64_t at = before + 16;
      h->run_until([&] { return accesses.size() >= at; }, 2 * run_bound(want));
      reads.emplace_back(e, read_pc(*h, Master::kApb));
      if (elements[e].accesses >= kTapSlots) reads.emplace_back(e, read_pc(*h, Master::kTap));
      before += elements[e].accesses;
    }
    const RunResult result = h->wait_done(2 * run_bound(want), start);
    check((result.status & (kStDone | kStError | kStAborted | kStFail)) == kStDone, "%s: STATUS 0x%08x", label,
          result.status);
    check(accesses.size() == before, "%s: %zu accesses on instance %d, the elements have %llu", label,
          accesses.size(), inst, static_cast<unsigned long long>(before));

    uint64_t first = 0;
    for (size_t e = 0; e < elements.size() && accesses.size() == before; ++e) {
      const RomElement& element = elements[e];
      const uint64_t low = accesses[first] - delay;
      const uint64_t high = accesses[first + element.accesses - 1] - delay;
      for (const auto& [index, read] : reads) {
        if (index != e) continue;
        char what[80];
        std::snprintf(what, sizeof(what), "%s, element at ROM entry %u", label, element.entry);
        check_read(read, low, high, pc_word(element.entry, element.depth), what);
      }
      first += element.accesses;
    }
    note("%s: %zu elements, %zu PC reads, RUN_CYCLES %u", label, elements.size(), reads.size(),
         result.run_cycles);
    expect_pc(*h, span.end_pc, std::string("after the end of the built-in run, ") + label);
  }
}

// PROGRAM COUNTER RANGE ERRORS
// Error 4 ends a run at a fetch past the program, where PC keeps entry 0 and
// the depth of the stack at that fetch. A reserved algorithm fails at its
// first fetch, so it issues nothing and executes nothing.
struct RangeCase {
  std::string name;
  uint32_t mode;
  uint32_t sel;
  uint32_t budget;                // TOGGLE_BUDGET
  std::vector<uint64_t> program;  // store runs only, padded to 64 entries
  uint32_t end_pc;
};

// A store run that ends at END (entry 3) at depth 2
const std::vector<uint64_t> kMarker = {rep_begin(0), bg_begin(1u << kSolid), pause(0), end()};
constexpr uint32_t kMarkerPc = pc_word(3, 2);

std::vector<uint64_t> padded(std::vector<uint64_t> words) {
  while (words.size() < 64) words.push_back(pause(0));
  return words;
}

// Test accesses and writes of each instance
struct AccessCount {
  bool on = false;
  std::vector<uint64_t> accesses;
  std::vector<uint64_t> writes;

  explicit AccessCount(Harness& h) : accesses(h.num_inst()), writes(h.num_inst()) {
    h.add_monitor([this](Harness& edge) {
      if (!on) return;
      for (int i = 0; i < edge.num_inst(); ++i) {
        const MemPort& port = edge.mem_port(i);
        if (!port.test_mode || !port.ce) continue;
        ++accesses[i];
        if (port.we) ++writes[i];
      }
    });
  }

  void clear() {
    std::fill(accesses.begin(), accesses.end(), 0);
    std::fill(writes.begin(), writes.end(), 0);
  }
};

void run_marker(Harness& h) {
  check(!h.load_ucode(kMarker), "marker: load refused");
  const uint64_t start = start_run(h, mode_of(kSrcUcode), kPauseInst);
  const RunResult result = h.wait_done(2000, start);
  check(!result.timeout && (result.status & kStRunBits) == (kStReady | kStDone), "marker: STATUS 0x%08x",
        result.status);
  expect_pc(h, kMarkerPc, "marker run");
}

void run_range_case(Harness& h, AccessCount& count, const RangeCase& item, bool marker) {
  const std::string& name = item.name;
  RunConfig config = make_config(h, item.mode, item.sel, item.program, item.budget);
  const RunOutcome want = predict(h, config);
  const bool reserved = (item.mode & 3) == kSrcOne;
  check(want.err_code == kErrPcRange, "%s: model error code %u", name.c_str(), want.err_code);
  if (reserved) {
    check(want.steps == 0 && want.slots == 0 && want.pause_cycles == 0, "%s: model STEPS %u, %llu slots",
          name.c_str(), want.steps, static_cast<unsigned long long>(want.slots));
  }
  check(!want.groups.empty(), "%s: model forms no group", name.c_str());
  const uint32_t first_group = want.groups.empty() ? 0 : want.groups.front();

  if (marker) run_marker(h);
  if (!reserved) check(!h.load_ucode(item.program), "%s: load refused", name.c_str());
  write_ok(h, Master::kApb, kIrqStatus, 0xF);
  count.clear();
  count.on = true;
  const uint64_t start = start_run(h, item.mode, item.sel, item.budget);
  const RunResult result = h.wait_done(2 * run_bound(want), start);
  count.on = false;

  check(!result.timeout, "%s: run did not end", name.c_str());
  check((result.status & kStRunBits) == (kStReady | kStDone | kStError | (kErrPcRange << 8)),
        "%s: STATUS 0x%08x, expected done and error with code 4", name.c_str(), result.status);
  check(result.steps == want.steps, "%s: STEPS %u, model %u", name.c_str(), result.steps, want.steps);
  check(result.inst_fail == 0, "%s: INST_FAIL 0x%08x", name.c_str(), result.inst_fail);
  for (int i = 0; i < h.num_inst(); ++i) {
    check(result.fail_count[i] == 0, "%s: FAIL_COUNT[%d] %u", name.c_str(), i, result.fail_count[i]);
  }
  const uint32_t group = read_ok(h, Master::kApb, kGroup);
  check(group == first_group, "%s: GROUP 0x%08x, expected the first group 0x%08x", name.c_str(), group,
        first_group);
  const uint32_t irq = read_ok(h, Master::kApb, kIrqStatus) & (kIrqDone | kIrqError | kIrqStopped);
  check(irq == (kIrqDone | kIrqError), "%s: IRQ_STATUS 0x%x, expected done and error", name.c_str(), irq);

  // Later groups are not run, and a reserved algorithm issues nothing at all
  const bool transparent_run = (item.mode & kModeTransparentBit) != 0;
  for (int i = 0; i < h.num_inst(); ++i) {
    const bool silent = reserved || !((first_group >> i) & 1u);
    check(!silent || count.accesses[i] == 0, "%s: %llu test accesses on instance %d", name.c_str(),
          static_cast<unsigned long long>(count.accesses[i]), i);
    check(!transparent_run || count.writes[i] == 0, "%s: %llu test writes on instance %d in the prediction pass",
          name.c_str(), static_cast<unsigned long long>(count.writes[i]), i);
  }

  expect_pc(h, item.end_pc, name + ", after the run");
  note("%s: STEPS %u, RUN_CYCLES %u, GROUP 0x%02x", name.c_str(), result.steps, result.run_cycles, group);
}

void test_pc_range() {
  auto h = make_harness(407, case_bound(0));
  AccessCount count(*h);
  const uint32_t open = 1u << 6;
  const uint32_t split = 0x88;  // two groups at a budget of 5
  const uint32_t small = 5;
  const uint32_t full = 0xFFFF;

  two_groups(*h, split, small);

  std::vector<RangeCase> cases;
  for (uint32_t alg = 5; alg < 8; ++alg) {
    const std::string tag = "algorithm " + std::to_string(alg);
    cases.push_back({tag, mode_of(kSrcOne, alg), open, full, {}, 0});
    cases.push_back({tag + ", transparent", mode_of(kSrcOne, alg) | kModeTransparentBit, open, full, {}, 0});
    cases.push_back({tag + ", two groups", mode_of(kSrcOne, alg), split, small, {}, 0});
  }

  // Store runs that fetch entry 64
  const uint32_t store = mode_of(kSrcUcode);
  std::vector<uint64_t> closed = padded({rep_begin(2)});
  closed[63] = rep_end();
  std::vector<uint64_t> inner = padded({rep_begin(0), bg_begin((1u << kSolid) | (1u << kChecker))});
  inner[63] = bg_end();
  const std::vector<uint64_t> transparent = padded(
      {element(false, false, kLinear, 0, {kR0, kW1}), element(false, false, kLinear, 0, {kR1, kW0})});
  cases.push_back({"store, depth 0", store, open, full, padded({}), 0});
  cases.push_back({"store, repeat loop closed at entry 63", store, open, full, closed, 0});
  cases.push_back({"store, background loop closed at entry 63", store, open, full, inner, pc_word(0, 1)});
  cases.push_back({"store, four open frames", store, open, full,
                   padded({bg_begin(1u << kChecker), rep_begin(0), bg_begin(1u << kSolid), rep_begin(1)}),
                   pc_word(0, 4)});
  cases.push_back({"store, two groups", store, split, small, padded({element(false, false, kLinear, 0, {kW0})}), 0});
  cases.push_back({"store, transparent", store | kModeTransparentBit, open, full, transparent, 0});

  uint64_t cycles = 0;
  for (const RangeCase& item : cases) {
    cycles += run_bound(predict(*h, make_config(*h, item.mode, item.sel, item.program, item.budget)));
  }
  arm(*h, case_bound(2 * cycles + 4000 * cases.size()));

  // Each case after a run that leaves PC at a nonzero entry and depth, then
  // again straight after its own error
  for (const RangeCase& item : cases) {
    run_range_case(*h, count, item, true);
    run_range_case(*h, count, item, false);
  }

  // The built-in set ignores MODE.alg, so a reserved value there runs the set
  const RunConfig set = make_config(*h, mode_of(kSrcSet, 5), open);
  const RunOutcome want = predict(*h, set);
  arm(*h, case_bound(run_bound(want)));
  const uint64_t start = start_run(*h, set.mode, open);
  const RunResult result = h->wait_done(2 * run_bound(want), start);
  check(!result.timeout && (result.status & kStRunBits) == (kStReady | kStDone) && want.err_code == kErrNone,
        "built-in set with alg 5: STATUS 0x%08x, model error code %u", result.status, want.err_code);
  check(result.steps == want.steps, "built-in set with alg 5: STEPS %u, model %u", result.steps, want.steps);
  expect_pc(*h, rom_span(kSrcSet, 5).end_pc, "after the built-in set with alg 5");
}

// STOPS WITH A STATED PC
// Each case follows the marker run, so its own run must rewrite PC. The error
// code comes from the specification and must agree with the model, which also
// gives STEPS.
struct StopCase {
  std::string name;
  uint32_t mode;
  uint32_t sel;
  uint32_t budget;                // TOGGLE_BUDGET
  uint32_t step_budget;
  std::vector<uint64_t> program;  // store runs only
  uint32_t code;
  uint32_t end_pc;
};

constexpr uint32_t kOpen = 1u << 6;   // instance 6, 256 words
constexpr uint32_t kSplit = 0x48;     // instances 3 and 6, a group each at a budget of 4
constexpr uint32_t kSplitBudget = 4;
constexpr uint32_t kFullBudget = 0xFFFF;
constexpr uint32_t kStepReset = 0x00100000;  // STEP_BUDGET reset value
constexpr uint32_t kTransStore = kSrcUcode | kModeTransparentBit;

uint64_t stop_case_bound(Harness& h, const StopCase& item) {
  RunConfig config = make_config(h, item.mode, item.sel, item.program, item.budget);
  config.step_budget = item.step_budget;
  const uint64_t passes = (item.mode & kModeRetestBit) ? 2 : 1;
  return passes * run_bound(predict(h, config)) + 2000;
}

void run_stop_case(Harness& h, const StopCase& item) {
  const std::string& name = item.name;
  RunConfig config = make_config(h, item.mode, item.sel, item.program, item.budget);
  config.step_budget = item.step_budget;
  const RunOutcome want = predict(h, config);
  const bool retest = (item.mode & kModeRetestBit) != 0;
  check(want.err_code == item.code, "%s: model error code %u, expected %u", name.c_str(), want.err_code, item.code);
  check(item.end_pc != kMarkerPc, "%s: expected PC equals the marker's", name.c_str());

  run_marker(h);
  if ((item.mode & 3) == kSrcUcode) check(!h.load_ucode(item.program), "%s: load refused", name.c_str());
  const uint64_t start = start_run(h, item.mode, item.sel, item.budget, item.step_budget);
  const RunResult result = h.wait_done(stop_case_bound(h, item), start);
  check(!result.timeout, "%s: run did not end", name.c_str());

  const uint32_t error = item.code != kErrNone ? kStError | (item.code << 8) : 0;
  const uint32_t fail = want.inst_fail != 0 && !retest ? kStFail : 0;
  check((result.status & kStRunBits) == (kStReady | kStDone | error | fail), "%s: STATUS 0x%08x, expected 0x%08x",
        name.c_str(), result.status, kStReady | kStDone | error | fail);
  check(retest || result.steps == want.steps, "%s: STEPS %u, model %u", name.c_str(), result.steps, want.steps);
  if (item.code != kErrNone && want.groups.size() > 1) {
    const uint32_t group = read_ok(h, Master::kApb, kGroup);
    check(group == want.groups.front(), "%s: GROUP 0x%02x, expected the first group 0x%02x", name.c_str(), group,
          want.groups.front());
  }
  expect_pc(h, item.end_pc, name + ", after the run");
  note("%s: STATUS 0x%08x, STEPS %u, RUN_CYCLES %u", name.c_str(), result.status, result.steps, result.run_cycles);
}

void run_stop_cases(Harness& h, const std::vector<StopCase>& cases) {
  uint64_t cycles = 0;
  for (const StopCase& item : cases) cycles += stop_case_bound(h, item) + 4000;
  arm(h, case_bound(2 * cycles));
  for (const StopCase& item : cases) run_stop_case(h, item);
}

// Normal ends that the other cases leave out: the END entries of the ROM table,
// transparent runs, two groups and a repair and retest run
void test_pc_end_sources() {
  auto h = make_harness(408, case_bound(0));
  two_groups(*h, kSplit, kSplitBudget);
  const std::vector<uint64_t> frames = {rep_begin(1), bg_begin((1u << kSolid) | (1u << kChecker)),
                                        element(false, false, kLinear, 0, {kR0, kW1}),
                                        element(false, false, kLinear, 0, {kR1, kW0}), end()};
  const uint32_t trans_march = mode_of(kSrcOne, kAlgTransMarchC) | kModeTransparentBit;
  const std::vector<StopCase> cases = {
      {"March RAW", mode_of(kSrcOne, 1), kOpen, kFullBudget, kStepReset, {}, kErrNone, pc_word(13, 0)},
      {"address decoder", mode_of(kSrcOne, 3), kOpen, kFullBudget, kStepReset, {}, kErrNone, pc_word(54, 0)},
      {"algorithm 4, not transparent", mode_of(kSrcOne, 4), kOpen, kFullBudget, kStepReset, {}, kErrNone,
       pc_word(6, 0)},
      {"transparent March C-", trans_march, kOpen, kFullBudget, kStepReset, {}, kErrNone, pc_word(6, 0)},
      {"transparent March C-, two groups", trans_march, kSplit, kSplitBudget, kStepReset, {}, kErrNone, pc_word(6, 0)},
      {"built-in set, two groups", mode_of(kSrcSet), kSplit, kSplitBudget, kStepReset, {}, kErrNone, pc_word(54, 0)},
      {"checkerboard, two groups", mode_of(kSrcOne, 2), kSplit, kSplitBudget, kStepReset, {}, kErrNone,
       pc_word(20, 0)},
      {"transparent store, frames left at END", kTransStore, kOpen, kFullBudget, kStepReset, frames, kErrNone,
       pc_word(4, 2)},
      {"transparent store, two groups", kTransStore, kSplit, kSplitBudget, kStepReset, frames, kErrNone, pc_word(4, 2)},
      {"March C- with repair and retest", kMarchCm | kModeRetestBit, kOpen, kFullBudget, kStepReset, {}, kErrNone,
       pc_word(6, 0)},
  };
  run_stop_cases(*h, cases);
}

// Errors 1, 3, 5 and 6 where the other cases do not reach them, each at the
// entry and depth of the instruction that was not executed
void test_pc_error_codes() {
  auto h = make_harness(409, case_bound(0));
  two_groups(*h, kSplit, kSplitBudget);
  const uint64_t w0 = element(false, false, kLinear, 0, {kW0});
  const uint64_t r0 = element(false, false, kLinear, 0, {kR0});
  const uint64_t solid = bg_begin(1u << kSolid);
  const uint32_t store = mode_of(kSrcUcode);
  const uint32_t trans_march = mode_of(kSrcOne, kAlgTransMarchC) | kModeTransparentBit;
  const std::vector<uint64_t> loops = {rep_begin(0), solid, w0, r0, end()};
  const std::vector<StopCase> cases = {
      {"opcode 0x7 at depth 2", store, kOpen, kFullBudget, kStepReset,
       {rep_begin(0), solid, w0, pause(0), illegal_opcode(), end()}, kErrIllegal, pc_word(4, 2)},
      {"opcode 0xF at depth 1", store, kOpen, kFullBudget, kStepReset, {solid, w0, uint64_t(0xF) << 44, end()},
       kErrIllegal, pc_word(2, 1)},
      {"element mode 3", store, kOpen, kFullBudget, kStepReset,
       {rep_begin(0), w0, element(false, false, 3, 0, {kR0}), end()}, kErrIllegal, pc_word(2, 1)},
      {"empty background mask", store, kOpen, kFullBudget, kStepReset, {rep_begin(0), w0, bg_begin(0), end()},
       kErrIllegal, pc_word(2, 1)},
      {"empty mask as a fifth frame", store, kOpen, kFullBudget, kStepReset,
       {rep_begin(0), solid, rep_begin(0), solid, bg_begin(0), end()}, kErrIllegal, pc_word(4, 4)},
      {"REP_END on an empty stack", store, kOpen, kFullBudget, kStepReset, {w0, rep_end(), end()}, kErrUnderflow,
       pc_word(1, 0)},
      {"BG_END after the loop closed", store, kOpen, kFullBudget, kStepReset,
       {rep_begin(1), w0, rep_end(), bg_end(), end()}, kErrUnderflow, pc_word(3, 0)},
      {"step budget 0, store", store, kOpen, kFullBudget, 0, loops, kErrStepBudget, 0},
      {"step budget 2, two groups", store, kSplit, kSplitBudget, 2, loops, kErrStepBudget, pc_word(2, 2)},
      {"step budget 0, checkerboard", mode_of(kSrcOne, 2), kOpen, kFullBudget, 0, {}, kErrStepBudget,
       pc_word(14, 0)},
      {"step budget 3, checkerboard", mode_of(kSrcOne, 2), kOpen, kFullBudget, 3, {}, kErrStepBudget,
       pc_word(17, 1)},
      {"step budget 7, built-in set", mode_of(kSrcSet), kOpen, kFullBudget, 7, {}, kErrStepBudget, pc_word(7, 0)},
      {"step budget 0, transparent March C-", trans_march, kOpen, kFullBudget, 0, {}, kErrStepBudget,
       pc_word(1, 0)},
      {"step budget 5, transparent March C-", trans_march, kOpen, kFullBudget, 5, {}, kErrStepBudget,
       pc_word(6, 0)},
      {"no instance, store", store, 0, kFullBudget, kStepReset, loops, kErrNoInstance, 0},
      {"no instance, built-in set", mode_of(kSrcSet), 0, kFullBudget, kStepReset, {}, kErrNoInstance, 0},
      {"no instance, March C-", kMarchCm, 0, kFullBudget, kStepReset, {}, kErrNoInstance, 0},
      {"no instance, transparent store", kTransStore, 0, kFullBudget, kStepReset, loops, kErrNoInstance, 0},
  };
  run_stop_cases(*h, cases);

  // A ROM run executes no instruction, and its START clears PC
  const RomShape& rom = h->rom_shape(0);
  arm(*h, case_bound(4 * uint64_t(rom.depth) + 4000));
  run_marker(*h);
  write_ok(*h, Master::kApb, kMode, mode_of(kSrcRom));
  const uint64_t start = apb_write_cycle(*h, kCtrl, kStart);
  check(start != 0, "ROM run: START refused");
  const RunResult result = h->wait_done(4 * uint64_t(rom.depth) + 2000, start);
  check(!result.timeout && (result.status & (kStDone | kStError | kStAborted)) == kStDone, "ROM run: STATUS 0x%08x",
        result.status);
  expect_pc(*h, 0, "after a ROM run");
}

// Program rules 7 to 9 in the prediction pass, where the breaking instruction
// is not executed
void test_pc_rule_errors() {
  auto h = make_harness(410, case_bound(0));
  two_groups(*h, kSplit, kSplitBudget);
  const uint64_t up = element(false, false, kLinear, 0, {kR0, kW1});
  const uint64_t back = element(false, false, kLinear, 0, {kR1, kW0});
  const uint32_t t = kModeTransparentBit;
  std::vector<StopCase> cases = {
      {"built-in set, transparent", mode_of(kSrcSet) | t, kOpen, kFullBudget, kStepReset, {}, kErrTransFirstOp, 0},
      {"March C-, transparent", kMarchCm | t, kOpen, kFullBudget, kStepReset, {}, kErrTransFirstOp, 0},
      {"March C-, transparent, two groups", kMarchCm | t, kSplit, kSplitBudget, kStepReset, {}, kErrTransFirstOp, 0},
      {"March RAW, transparent", mode_of(kSrcOne, 1) | t, kOpen, kFullBudget, kStepReset, {}, kErrTransFirstOp,
       pc_word(7, 0)},
      {"checkerboard, transparent", mode_of(kSrcOne, 2) | t, kOpen, kFullBudget, kStepReset, {}, kErrTransFirstOp,
       pc_word(15, 1)},
      {"address decoder, transparent", mode_of(kSrcOne, 3) | t, kOpen, kFullBudget, kStepReset, {}, kErrTransFirstOp,
       pc_word(21, 0)},
      {"rule 7 at depth 2", kTransStore, kOpen, kFullBudget, kStepReset,
       {rep_begin(0), bg_begin(1u << kSolid), up, back, element(false, false, kLinear, 0, {kW0, kR0}), end()},
       kErrTransFirstOp, pc_word(4, 2)},
      {"rule 8 at depth 1", kTransStore, kOpen, kFullBudget, kStepReset,
       {rep_begin(0), up, element(false, false, kLinear, 0, {kR0}), end()}, kErrTransPolarity, pc_word(2, 1)},
      {"rule 8, two groups", kTransStore, kSplit, kSplitBudget, kStepReset,
       {rep_begin(0), up, element(false, false, kLinear, 0, {kR0}), end()}, kErrTransPolarity, pc_word(2, 1)},
      {"rule 9 at REP_END", kTransStore, kOpen, kFullBudget, kStepReset, {rep_begin(1), up, rep_end(), end()},
       kErrTransState, pc_word(2, 1)},
      {"rule 9 at BG_BEGIN", kTransStore, kOpen, kFullBudget, kStepReset, {up, bg_begin(1u << kSolid), back, end()},
       kErrTransState, pc_word(1, 0)},
      {"rule 9 at END", kTransStore, kOpen, kFullBudget, kStepReset,
       {rep_begin(0), up, back, rep_end(), pause(0), up, end()}, kErrTransState, pc_word(6, 0)},
  };
  run_stop_cases(*h, cases);
}

// ABORTS IN AN ELEMENT
// Accesses of one instance to each element of a straight program (no loop runs
// twice), with the entry and depth, in the order of a run that is not transparent
std::vector<RomElement> straight_elements(const InstShape& shape, const std::vector<uint64_t>& words) {
  std::vector<RomElement> elements;
  uint32_t depth = 0;
  for (uint32_t entry = 0; entry < words.size(); ++entry) {
    const uint64_t word = words[entry];
    const uint32_t opcode = static_cast<uint32_t>(word >> 44) & 0xF;
    if (opcode == kEnd) break;
    if (opcode == kElement) {
      uint64_t per_address = 0;
      for (uint32_t j = 0; j <= ((word >> 33) & 7u); ++j) {
        const uint32_t kind = (word >> (3 * j + 1)) & 3u;
        if (kind != kIdle) per_address += kind == kWrite ? ((word >> 25) & 0xFFu) + 1 : 1;
      }
      elements.push_back({entry, depth, per_address * own_length(shape, (word >> 40) & 3u)});
    }
    if (opcode == kBgBegin || opcode == kRepBegin) ++depth;
    if ((opcode == kBgEnd || opcode == kRepEnd) && depth > 0) --depth;
  }
  return elements;
}

// An ABORT written once `lead` accesses of element `index` have reached instance
// inst must stop the run inside that element, with PC at its entry and depth
constexpr uint64_t kAbortLead = 64;

void abort_in_element(Harness& h, AccessCount& count, const std::string& name, uint32_t mode, uint32_t sel,
                      uint32_t budget, int inst, const std::vector<RomElement>& elements, size_t index,
                      uint64_t before, Master via) {
  const RomElement& element = elements[index];
  check(element.accesses >= 4 * kAbortLead, "%s: element at entry %u has only %llu accesses", name.c_str(),
        element.entry, static_cast<unsigned long long>(element.accesses));
  const uint64_t bound = 4 * (before + element.accesses) + 4000;
  arm(h, case_bound(bound));

  count.clear();
  count.on = true;
  const uint64_t start = start_run(h, mode, sel, budget);
  const uint64_t at = before + kAbortLead;
  h.run_until([&] { return count.accesses[inst] >= at; }, bound);
  write_ok(h, via, kCtrl, kAbort);
  const RunResult result = h.wait_done(bound, start);
  count.on = false;

  check(!result.timeout && (result.status & (kStDone | kStError | kStAborted)) == (kStDone | kStAborted),
        "%s: STATUS 0x%08x, expected done and aborted", name.c_str(), result.status);
  const uint64_t seen = count.accesses[inst];
  check(seen > at && seen < before + element.accesses,
        "%s: %llu accesses on instance %d, the element at entry %u spans %llu to %llu", name.c_str(),
        static_cast<unsigned long long>(seen), inst, element.entry, static_cast<unsigned long long>(before),
        static_cast<unsigned long long>(before + element.accesses));
  expect_pc(h, pc_word(element.entry, element.depth), name + ", ABORT via " + master_name(via));
  note("%s: ABORT after %llu of %llu accesses of the element at entry %u", name.c_str(),
       static_cast<unsigned long long>(seen - before), static_cast<unsigned long long>(element.accesses),
       element.entry);
}

uint64_t accesses_before(const std::vector<RomElement>& elements, size_t index) {
  uint64_t before = 0;
  for (size_t e = 0; e < index; ++e) before += elements[e].accesses;
  return before;
}

void test_pc_abort_element() {
  auto h = make_harness(414, case_bound(0));
  AccessCount count(*h);
  const int inst = 6;
  const InstShape& shape = h->shape(inst);

  // Built-in runs, the ROM entry of the element
  struct Source {
    const char* name;
    uint32_t src;
    uint32_t alg;
    uint32_t entry;
  };
  const Source sources[] = {
      {"March C-", kSrcOne, 0, 3},
      {"March RAW", kSrcOne, 1, 10},
      {"checkerboard", kSrcOne, 2, 17},
      {"address decoder", kSrcOne, 3, 30},
      {"built-in set", kSrcSet, 0, 16},
      {"algorithm 4, not transparent", kSrcOne, 4, 4},
  };
  for (const Source& source : sources) {
    // Algorithm 4 outside a transparent run runs the March C- entries 1 to 6
    const bool trimmed = source.src == kSrcOne && source.alg == kAlgTransMarchC;
    std::vector<RomElement> elements = rom_elements(shape, source.src, trimmed ? 0 : source.alg);
    if (trimmed) elements.erase(elements.begin());
    size_t index = 0;
    while (index < elements.size() && elements[index].entry != source.entry) ++index;
    check(index < elements.size(), "%s: no element at entry %u", source.name, source.entry);
    if (index == elements.size()) continue;
    abort_in_element(*h, count, source.name, mode_of(source.src, source.alg), kOpen, kFullBudget, inst, elements,
                     index, accesses_before(elements, index), Master::kApb);
  }

  // A TAP ABORT needs a longer element, so checkerboard runs on instance 0
  {
    const std::vector<RomElement> elements = rom_elements(h->shape(0), kSrcOne, 2);
    abort_in_element(*h, count, "checkerboard on instance 0", mode_of(kSrcOne, 2), 1u, kFullBudget, 0, elements, 0,
                     0, Master::kTap);
  }

  // Store runs at depth 2, alone and in the second of two groups
  const std::vector<uint64_t> program = {
      rep_begin(0), bg_begin(1u << kSolid), element(false, false, kLinear, 0, {kW0}), pause(0),
      element(false, false, kLinear, 0, {kR0, kW1, kR1, kW0, kR0, kW1, kR1, kW0}), end()};
  check(!h->load_ucode(program), "store program: load refused");
  const std::vector<RomElement> elements = straight_elements(shape, program);
  abort_in_element(*h, count, "store at depth 2", mode_of(kSrcUcode), kOpen, kFullBudget, inst, elements, 1,
                   elements[0].accesses, Master::kApb);

  const std::vector<uint32_t> groups = two_groups(*h, kSplit, kSplitBudget);
  check(groups.size() == 2 && groups[1] == kOpen, "second group 0x%02x, expected instance 6 alone",
        groups.size() == 2 ? groups[1] : 0);
  abort_in_element(*h, count, "store, second group", mode_of(kSrcUcode), kSplit, kSplitBudget, inst, elements, 1,
                   elements[0].accesses, Master::kApb);
  const uint32_t group = read_ok(*h, Master::kApb, kGroup);
  check(group == kOpen, "store, second group: GROUP 0x%02x after the ABORT, expected 0x%02x", group, kOpen);

  // Transparent March C- in its prediction pass, which reads once per address
  // and element, so the ABORT lands in the element at entry 3
  std::vector<RomElement> reads;
  for (uint32_t entry = 1; entry <= 5; ++entry) reads.push_back({entry, 0, shape.depth});
  abort_in_element(*h, count, "transparent March C-, prediction pass",
                   mode_of(kSrcOne, kAlgTransMarchC) | kModeTransparentBit, kOpen, kFullBudget, inst, reads, 2,
                   2ull * shape.depth, Master::kApb);
  check(count.writes[inst] == 0, "prediction pass ABORT: %llu writes",
        static_cast<unsigned long long>(count.writes[inst]));
}

// HELD ABORT IN A TEST PASS
// PC shows the entry of the element after which the ABORT took effect, or of
// the instruction at which it took effect at once. The accesses tell where the
// test pass stopped.
struct HeldCase {
  std::string name;
  uint32_t mode;
  std::vector<uint64_t> program;  // store runs only
  uint64_t abort_at;              // accesses of the instance before the ABORT is written
  uint64_t settle;                // cycles after that before it is written
  uint64_t total;                 // accesses at the end of the run
  uint32_t end_pc;
};

void run_held_case(Harness& h, AccessCount& count, int inst, const HeldCase& item) {
  const std::string& name = item.name;
  RunConfig config = make_config(h, item.mode, 1u << inst, item.program);
  const RunOutcome want = predict(h, config);
  const uint64_t bound = 2 * run_bound(want) + 4000;
  arm(h, case_bound(bound));
  if ((item.mode & 3) == kSrcUcode) check(!h.load_ucode(item.program), "%s: load refused", name.c_str());
  count.clear();
  count.on = true;
  const uint64_t start = start_run(h, item.mode, 1u << inst);
  h.run_until([&] { return count.accesses[inst] >= item.abort_at; }, bound);
  h.clock(item.settle);
  write_ok(h, Master::kApb, kCtrl, kAbort);
  const RunResult result = h.wait_done(bound, start);
  count.on = false;
  check(!result.timeout && (result.status & kStRunBits) == (kStReady | kStDone | kStAborted),
        "%s: STATUS 0x%08x, expected done and aborted alone", name.c_str(), result.status);
  check(count.accesses[inst] == item.total, "%s: %llu accesses, expected %llu", name.c_str(),
        static_cast<unsigned long long>(count.accesses[inst]), static_cast<unsigned long long>(item.total));
  expect_pc(h, item.end_pc, name + ", after the held ABORT");
}

void test_pc_abort_held() {
  auto h = make_harness(415, case_bound(0));
  AccessCount count(*h);
  const int inst = 6;
  const uint64_t n = h->shape(inst).depth;
  for (int i = 0; i < h->num_inst(); ++i) h->mem(i).fill_random(0x5EED0415u + i);

  // Transparent March C-: the prediction pass reads 5N times, the test pass
  // elements at entries 1 to 4 make 2N accesses each and entry 5 makes N
  const uint32_t march = mode_of(kSrcOne, kAlgTransMarchC) | kModeTransparentBit;
  const uint64_t before = 5 * n;
  const uint64_t lead = kAbortLead;
  std::vector<HeldCase> cases = {
      {"ABORT in entry 1, s = 1 after it", march, {}, before + lead, 0, before + 4 * n, pc_word(2, 0)},
      {"ABORT in entry 2", march, {}, before + 2 * n + lead, 0, before + 4 * n, pc_word(2, 0)},
      {"ABORT in entry 3, s = 1 after it", march, {}, before + 4 * n + lead, 0, before + 8 * n, pc_word(4, 0)},
      {"ABORT in entry 5, the last element", march, {}, before + 8 * n + lead, 0, before + 9 * n, pc_word(5, 0)},
  };

  // A pause with s = 0 takes the ABORT at once, and one with s = 1 ends at once
  // and lets the next element restore the memory, inside a loop that would run
  // again
  const uint64_t up = element(false, false, kLinear, 0, {kR0, kW1});
  const uint64_t back = element(false, false, kLinear, 0, {kR1, kW0});
  const uint64_t final_read = element(false, false, kLinear, 0, {kR0});
  cases.push_back({"ABORT in a pause with s = 0", kTransStore, {up, back, pause(kLongPause), final_read, end()},
                   3 * n + 4 * n, kLead, 3 * n + 4 * n, pc_word(2, 0)});
  cases.push_back({"ABORT in a pause with s = 1 inside a loop", kTransStore,
                   {rep_begin(1), up, pause(kLongPause), back, rep_end(), end()}, 4 * n + 2 * n, kLead,
                   4 * n + 4 * n, pc_word(3, 1)});
  for (const HeldCase& item : cases) run_held_case(*h, count, inst, item);
}

// STOP MODE
// A stuck-at cell read early in a long element stops the run there. PC keeps
// that element while stopped and after an ABORT, and a resumed run ends at END.
void test_pc_stop_mode() {
  auto h = make_harness(416, case_bound(0));
  const int inst = 6;
  const InstShape& shape = h->shape(inst);
  const uint32_t addr = static_cast<uint32_t>(element_address(shape, kLinear, false, false, 0, 10));
  h->mem(inst).add_fault(saf(addr, 0, true));
  const std::vector<uint64_t> program = {rep_begin(0), bg_begin(1u << kSolid),
                                         element(false, false, kLinear, 0, {kW0}), pause(0),
                                         element(false, false, kLinear, 0, {kR0}), end()};
  check(!h->load_ucode(program), "load refused");
  const uint32_t mode = mode_of(kSrcUcode) | stop_bits(0);
  const RunOutcome want = predict(*h, make_config(*h, mode, 1u << inst, program));
  check(want.fails.size() == 1, "model: %zu fails, expected 1", want.fails.size());
  const uint64_t bound = 2 * run_bound(want) + 20000;
  arm(*h, case_bound(4 * bound));

  auto wait_stopped = [&](const char* when) {
    const uint64_t end = h->cycle() + bound;
    uint32_t status = 0;
    do status = read_ok(*h, Master::kApb, kStatus); while (!(status & (kStStopped | kStDone)) && h->cycle() < end);
    check((status & (kStStopped | kStDone)) == kStStopped, "%s: STATUS 0x%08x, expected stopped", when, status);
  };

  for (const bool resume : {false, true}) {
    const char* when = resume ? "resumed run" : "aborted run";
    const uint64_t start = start_run(*h, mode, 1u << inst);
    wait_stopped(when);
    for (const Master via : {Master::kApb, Master::kTap}) {
      const uint32_t value = read_ok(*h, via, kPc);
      check(value == pc_word(4, 2), "%s: PC via %s reads 0x%03x while stopped, expected 0x%03x", when,
            master_name(via), value, pc_word(4, 2));
    }
    if (resume) {
      check(h->resume(Master::kApb).ok(), "RESUME refused");
    } else {
      write_ok(*h, Master::kApb, kCtrl, kAbort);
    }
    const RunResult result = h->wait_done(bound, start);
    const uint32_t ending = resume ? kStFail : kStFail | kStAborted;  // the stopping fail sets INST_FAIL
    check(!result.timeout && (result.status & (kStDone | kStError | kStAborted | kStFail)) == (kStDone | ending),
          "%s: STATUS 0x%08x", when, result.status);
    expect_pc(*h, resume ? pc_word(5, 2) : pc_word(4, 2), std::string(when) + ", after the run");
  }
}

// ABORT AROUND AN ERROR
// An ABORT accepted while the run drains after error 1 keeps the error and its
// code, and PC keeps the entry of the illegal instruction. ABORTs are swept over
// the end of the run, one cycle apart, and their outcomes must come in the order
// aborted alone, aborted with the error, error alone.
void test_pc_abort_drain() {
  auto h = make_harness(417, case_bound(0));
  const int inst = 6;
  const std::vector<uint64_t> program = {rep_begin(0), bg_begin(1u << kSolid), pause(0),
                                         element(false, false, kLinear, 0, {kW0}), illegal_opcode(), end()};
  const uint32_t mode = mode_of(kSrcUcode);
  check(!h->load_ucode(program), "load refused");
  const RunOutcome want = predict(*h, make_config(*h, mode, 1u << inst, program));
  check(want.err_code == kErrIllegal, "model error code %u", want.err_code);
  const uint64_t bound = 2 * run_bound(want) + 2000;
  const uint64_t R = reg_lat(*h);
  const int64_t span = 80;
  arm(*h, case_bound((span + 3) * (bound + 4000)));

  // The straight run gives the cycle in which done rises
  const uint64_t first = start_run(*h, mode, 1u << inst);
  const RunResult straight = h->wait_done(bound, first);
  check(!straight.timeout && (straight.status & kStRunBits) == (kStReady | kStDone | kStError | (kErrIllegal << 8)),
        "straight run: STATUS 0x%08x", straight.status);
  expect_pc(*h, pc_word(4, 2), "straight run");
  const uint64_t done_offset = straight.run_cycles;  // from START accepted

  enum Outcome { kAbortOnly, kBoth, kErrorOnly, kOther };
  const char* names[] = {"aborted alone", "aborted with error 1", "error 1 alone", "other"};
  std::vector<uint64_t> seen(4, 0);
  int last = kAbortOnly;
  bool ordered = true;
  bool element_pc = false;
  bool illegal_pc = false;
  for (int64_t ahead = span; ahead >= -2; --ahead) {
    h->apb().wait_idle();
    const uint64_t start = start_run(*h, mode, 1u << inst);
    const uint64_t accepted_start = start - R + kAcceptLat;
    const uint64_t target = static_cast<uint64_t>(static_cast<int64_t>(accepted_start + done_offset) - ahead);
    const uint64_t post = target - kAcceptLat - 3;  // served 3 cycles after it is posted
    if (h->cycle() < post) h->clock(post - h->cycle());
    const size_t index = h->apb().post(apb_transfer(true, kCtrl, kAbort));
    h->apb().wait_idle();
    const ApbBfm::Transfer abort = h->apb().results()[index];
    const uint64_t accepted = abort.end_cycle - R + kAcceptLat;
    const RunResult result = h->wait_done(bound, start);
    const uint32_t bits = result.status & (kStDone | kStError | kStAborted);
    const bool code_ok = (result.status & 0xF00) == ((bits & kStError) ? (kErrIllegal << 8) : 0u);
    int outcome = kOther;
    if (bits == (kStDone | kStAborted) && code_ok) outcome = kAbortOnly;
    if (bits == (kStDone | kStAborted | kStError) && code_ok) outcome = kBoth;
    if (bits == (kStDone | kStError) && code_ok) outcome = kErrorOnly;
    ++seen[outcome];
    check(outcome != kOther && !result.timeout, "ABORT accepted %lld cycles before done: STATUS 0x%08x",
          static_cast<long long>(accepted_start + done_offset) - static_cast<long long>(accepted), result.status);
    if (outcome < last) ordered = false;
    if (outcome != kOther) last = outcome;

    const PcRead read = read_pc(*h, Master::kApb);
    if (outcome == kAbortOnly) {
      check(read.ok && (read.value == pc_word(3, 2) || read.value == pc_word(4, 2)),
            "aborted alone: PC 0x%03x, expected the element or the illegal entry", read.value);
      element_pc |= read.value == pc_word(3, 2);
      illegal_pc |= read.value == pc_word(4, 2);
    } else if (outcome != kOther) {
      char when[96];
      std::snprintf(when, sizeof(when), "%s, ABORT accepted %lld cycles before done", names[outcome],
                    static_cast<long long>(accepted_start + done_offset) - static_cast<long long>(accepted));
      expect_pc(*h, pc_word(4, 2), when);
    }
  }
  check(ordered, "outcomes out of order over the sweep");
  check(seen[kAbortOnly] > 0 && seen[kBoth] > 0 && seen[kErrorOnly] > 0,
        "sweep missed an outcome: %llu aborted alone, %llu both, %llu error alone",
        static_cast<unsigned long long>(seen[kAbortOnly]), static_cast<unsigned long long>(seen[kBoth]),
        static_cast<unsigned long long>(seen[kErrorOnly]));
  note("%llu aborted alone (PC at the element %s, at the illegal entry %s), %llu aborted with the error, "
       "%llu error alone",
       static_cast<unsigned long long>(seen[kAbortOnly]), element_pc ? "seen" : "not seen",
       illegal_pc ? "seen" : "not seen", static_cast<unsigned long long>(seen[kBoth]),
       static_cast<unsigned long long>(seen[kErrorOnly]));
}

// DATA BITS ABOVE THE WIDTH
const char* high_bits_name(Harness::HighBits mode) {
  switch (mode) {
    case Harness::HighBits::kRandom: return "random bits";
    case Harness::HighBits::kOnes: return "all ones";
    default: return "no noise";
  }
}

constexpr Harness::HighBits kHighModes[] = {Harness::HighBits::kZero, Harness::HighBits::kRandom,
                                            Harness::HighBits::kOnes};

// Write data and bit enables above the width on every test write, and the noise
// seen back through o_fn_rdata, which always equals i_mem_rdata
struct WidthWatch {
  uint64_t writes = 0;
  uint64_t wide_writes = 0;
  std::vector<uint64_t> noisy;   // cycles with a bit set above the width of o_fn_rdata
  std::vector<uint64_t> sample;  // cycles looked at while noise was on
  std::vector<uint64_t> short_ones;  // all-ones cycles in which a bit above the width was 0
  Harness::HighBits driven = Harness::HighBits::kZero;  // mode of the value on the pins now

  explicit WidthWatch(Harness& h)
      : noisy(h.num_inst()), sample(h.num_inst()), short_ones(h.num_inst()) {
    h.add_monitor([this](Harness& edge) {
      const Harness::HighBits mode = driven;
      driven = edge.high_bits;
      for (int i = 0; i < edge.num_inst(); ++i) {
        const int width = static_cast<int>(edge.shape(i).width);
        const DataWord above = DataWord::ones(144) & ~DataWord::ones(width);
        const MemPort& port = edge.mem_port(i);
        if (port.test_mode && port.ce && port.we) {
          ++writes;
          if (((port.wdata | port.wmask) & above).any()) {
            if (wide_writes == 0) {
              note("cycle %llu: instance %d writes data %s mask %s above its width of %d",
                   static_cast<unsigned long long>(edge.cycle()), i, (port.wdata & above).hex(144).c_str(),
                   (port.wmask & above).hex(144).c_str(), width);
            }
            ++wide_writes;
          }
        }
        if (mode == Harness::HighBits::kZero || !above.any()) continue;
        const DataWord seen = edge.fn_rdata(i) & above;
        ++sample[i];
        noisy[i] += seen.any() ? 1 : 0;
        if (mode == Harness::HighBits::kOnes && seen != above) ++short_ones[i];
      }
    });
  }

  void check_all(Harness& h) const {
    check(writes > 0, "no test write seen");
    check(wide_writes == 0, "%llu of %llu test writes with data or mask bits above the width",
          static_cast<unsigned long long>(wide_writes), static_cast<unsigned long long>(writes));
    for (int i = 0; i < h.num_inst(); ++i) {
      if (h.shape(i).width >= 144) continue;
      check(noisy[i] > 0, "instance %d: no noise seen above its width in %llu cycles", i,
            static_cast<unsigned long long>(sample[i]));
      check(short_ones[i] == 0, "instance %d: %llu all-ones cycles with a bit above the width low", i,
            static_cast<unsigned long long>(short_ones[i]));
    }
  }
};

std::vector<uint32_t> read_log(Harness& h, uint32_t count) {
  std::vector<uint32_t> words;
  for (uint32_t r = 0; r < count && r < kLogRecords; ++r) {
    const std::array<uint32_t, 8> record = h.read_log_record(Master::kApb, r);
    words.insert(words.end(), record.begin(), record.end());
  }
  return words;
}

void test_high_clean() {
  auto h = make_harness(411, case_bound(0));
  WidthWatch watch(*h);
  const uint32_t sel = h->all_inst_mask();
  const uint64_t bound = march_cm_bound(*h, sel);
  arm(*h, case_bound(3 * bound));

  uint32_t clean_cycles = 0;
  for (const Harness::HighBits mode : kHighModes) {
    h->high_bits = mode;
    const char* name = high_bits_name(mode);
    const RunResult result = h->run(kMarchCm, sel, 0x00100000, 2 * bound);
    check(!result.timeout && (result.status & (kStDone | kStFail | kStError | kStAborted)) == kStDone,
          "%s: STATUS 0x%08x", name, result.status);
    check(result.inst_fail == 0, "%s: INST_FAIL 0x%02x", name, result.inst_fail);
    for (int i = 0; i < h->num_inst(); ++i) {
      check(result.fail_count[i] == 0, "%s: FAIL_COUNT[%d] %u", name, i, result.fail_count[i]);
    }
    check(read_ok(*h, kLogTotal) == 0, "%s: records logged", name);
    check(result.run_cycles <= bound, "%s: RUN_CYCLES %u above 10N + 64 = %llu", name, result.run_cycles,
          static_cast<unsigned long long>(bound));
    if (mode == Harness::HighBits::kZero) clean_cycles = result.run_cycles;
    check(result.run_cycles == clean_cycles, "%s: RUN_CYCLES %u, %u without noise", name, result.run_cycles,
          clean_cycles);
    note("%s: March C- on every instance in %u cycles", name, result.run_cycles);
  }
  watch.check_all(*h);
}

// Everything the host reads after a run with fails
struct FaultReadout {
  RunResult result;
  uint32_t log_count = 0;
  uint32_t log_overflow = 0;
  uint32_t log_total = 0;
  std::vector<uint32_t> log;
  uint32_t ra_status = 0;
  uint32_t verdict_lo = 0;
  std::vector<RepairWord> words;
};

void test_high_fault() {
  auto h = make_harness(412, case_bound(0));
  WidthWatch watch(*h);
  const uint32_t sel = h->all_inst_mask();
  const uint64_t bound = march_cm_bound(*h, sel);
  uint32_t search = 0;
  for (int i = 0; i < h->num_inst(); ++i) search = std::max(search, ra_shape_of(h->shape(i)).search_bound());
  arm(*h, case_bound(3 * (bound + search)));

  // One stuck-at cell per instance on its top bit inside the width
  uint64_t rng = 0x5EED0412;
  for (int i = 0; i < h->num_inst(); ++i) {
    const InstShape& shape = h->shape(i);
    uint32_t addr = 0;
    do addr = static_cast<uint32_t>(splitmix(rng) & ((1u << shape.aw()) - 1)); while (!shape.in_range(addr));
    h->mem(i).add_fault(saf(addr, shape.width - 1, i % 2 == 1));
    note("instance %d: %s", i, fault_list(*h, i).c_str());
  }
  const RunConfig config = make_config(*h, kMarchCm, sel);
  std::vector<MemModel> copies = snapshot(*h);
  const PassPrediction want = predict_pass(*h, copies, config, std::vector<RepairWord>(h->num_inst()));
  const LogPrediction& log = want.outcome.log;
  std::vector<uint32_t> log_words;
  for (const FailRecord& record : log.held) {
    const LogWords words = record.words();
    log_words.insert(log_words.end(), words.begin(), words.end());
  }

  FaultReadout clean;
  for (const Harness::HighBits mode : kHighModes) {
    h->high_bits = mode;
    const char* name = high_bits_name(mode);
    FaultReadout seen;
    seen.result = h->run(spec_of(config, 2 * bound));
    compare_fail_counts(*h, seen.result, want.outcome, name);
    seen.log_count = read_ok(*h, kLogCount);
    seen.log_overflow = read_ok(*h, kLogOverflow);
    seen.log_total = read_ok(*h, kLogTotal);
    seen.log = read_log(*h, seen.log_count);
    check(seen.log_count == log.log_count && seen.log_overflow == log.log_overflow &&
              seen.log_total == log.log_total,
          "%s: LOG_COUNT %u LOG_OVERFLOW %u LOG_TOTAL %u, model %u %u %u", name, seen.log_count,
          seen.log_overflow, seen.log_total, log.log_count, log.log_overflow, log.log_total);
    for (size_t w = 0; w < seen.log.size() && w < log_words.size(); ++w) {
      check(seen.log[w] == log_words[w], "%s: record %zu word %zu reads 0x%08x, model 0x%08x", name, w / 8, w % 8,
            seen.log[w], log_words[w]);
    }

    const uint64_t end = h->cycle() + search + 1000;
    do seen.ra_status = read_ok(*h, kRaStatus); while (!(seen.ra_status & kRaValid) && h->cycle() < end);
    check(seen.ra_status == kRaValid, "%s: RA_STATUS 0x%x, expected valid alone", name, seen.ra_status);
    seen.verdict_lo = read_ok(*h, kRaVerdictLo);
    seen.words = captured_words(*h);
    for (int i = 0; i < h->num_inst(); ++i) {
      check(verdict_field(seen.verdict_lo, i) == static_cast<uint32_t>(want.verdict[i]),
            "%s: instance %d verdict %s, model %s", name, i,
            ra_verdict_name(static_cast<RaVerdict>(verdict_field(seen.verdict_lo, i))),
            ra_verdict_name(want.verdict[i]));
      check(seen.words[i] == want.captured[i], "%s: instance %d repair word %s, model %s", name, i,
            text_of(seen.words[i]).c_str(), text_of(want.captured[i]).c_str());
    }

    if (mode == Harness::HighBits::kZero) {
      clean = seen;
      continue;
    }
    check(seen.result.fail_count == clean.result.fail_count && seen.result.inst_fail == clean.result.inst_fail &&
              seen.result.run_cycles == clean.result.run_cycles,
          "%s: FAIL_COUNT, INST_FAIL or RUN_CYCLES %u differ from the run without noise (%u)", name,
          seen.result.run_cycles, clean.result.run_cycles);
    check(seen.log == clean.log && seen.log_total == clean.log_total && seen.log_overflow == clean.log_overflow,
          "%s: log differs from the run without noise", name);
    check(seen.ra_status == clean.ra_status && seen.verdict_lo == clean.verdict_lo && seen.words == clean.words,
          "%s: analysis differs from the run without noise", name);
  }
  note("%u fails, %u logged, verdicts 0x%08x", log.log_total + log.log_overflow, log.log_count, clean.verdict_lo);
  watch.check_all(*h);
}

// MISR of the fault-free ROM contents, each word folded to 32 bits
uint32_t rom_signature(Harness& h, int rom, uint32_t poly) {
  uint32_t misr = 0xFFFFFFFFu;
  for (uint32_t addr = 0; addr < h.rom_shape(rom).depth; ++addr) {
    const DataWord data = h.rom_data(rom, addr) & DataWord::ones(static_cast<int>(h.rom_shape(rom).width));
    uint32_t fold = 0;
    for (int lsb = 0; lsb < 144; lsb += 32) fold ^= static_cast<uint32_t>(data.field(lsb, std::min(32, 144 - lsb)));
    misr = ((misr << 1) ^ ((misr >> 31) ? poly : 0u)) ^ fold;
  }
  return misr;
}

void test_high_rom() {
  auto h = make_harness(413, case_bound(0));
  check(h->has_rom() && h->num_rom() > 0, "build without a ROM");
  const uint32_t poly = read_ok(*h, kMisrPoly);
  const uint32_t swept = (1u << h->num_rom()) - 1;
  uint32_t deepest = 0;
  for (int r = 0; r < h->num_rom(); ++r) {
    deepest = std::max(deepest, h->rom_shape(r).depth);
    write_ok(*h, kRomExp + r, rom_signature(*h, r, poly));
  }
  const uint32_t cycles = deepest + h->fabric_lat() + 15;
  arm(*h, case_bound(3 * uint64_t(cycles)));

  std::vector<uint32_t> clean;
  for (const Harness::HighBits mode : kHighModes) {
    h->high_bits = mode;
    const char* name = high_bits_name(mode);
    write_ok(*h, kMode, mode_of(kSrcRom));
    const uint64_t start = apb_write_cycle(*h, kCtrl, kStart);
    check(start != 0, "%s: START refused", name);
    const RunResult result = h->wait_done(4 * cycles, start);
    check(!result.timeout && (result.status & (kStDone | kStFail | kStError)) == kStDone, "%s: STATUS 0x%08x",
          name, result.status);
    check(result.run_cycles == cycles, "%s: RUN_CYCLES %u, expected %u", name, result.run_cycles, cycles);
    const uint32_t status = read_ok(*h, kRomStatus);
    check(status == swept, "%s: ROM_STATUS 0x%03x, expected 0x%03x", name, status, swept);
    std::vector<uint32_t> signatures;
    for (int r = 0; r < h->num_rom(); ++r) {
      signatures.push_back(read_ok(*h, kRomSig + r));
      check(signatures[r] == rom_signature(*h, r, poly), "%s: ROM_SIG[%d] 0x%08x, model 0x%08x", name, r,
            signatures[r], rom_signature(*h, r, poly));
    }
    if (mode == Harness::HighBits::kZero) clean = signatures;
    check(signatures == clean, "%s: signatures differ from the run without noise", name);
    note("%s: ROM_SIG[0] 0x%08x", name, signatures[0]);
  }
}

}  // namespace

int main(int argc, char** argv) {
  const std::vector<Case> cases = {
      {"pc_nested_loops", test_pc_nested},
      {"pc_abort_reset", test_pc_abort},
      {"pc_errors", test_pc_errors},
      {"pc_groups", test_pc_groups},
      {"pc_builtin", test_pc_builtin},
      {"pc_range", test_pc_range},
      {"pc_end_sources", test_pc_end_sources},
      {"pc_error_codes", test_pc_error_codes},
      {"pc_rule_errors", test_pc_rule_errors},
      {"pc_abort_element", test_pc_abort_element},
      {"pc_abort_held", test_pc_abort_held},
      {"pc_stop_mode", test_pc_stop_mode},
      {"pc_abort_drain", test_pc_abort_drain},
      {"high_bits_clean", test_high_clean},
      {"high_bits_fault", test_high_fault},
      {"high_bits_rom", test_high_rom},
  };
  CaseHooks hooks;
  hooks.before = [] { harness_assertions = 0; };
  hooks.after = [] {
    check(harness_assertions == 0, "%llu assertion errors", static_cast<unsigned long long>(harness_assertions));
  };
  return run_selected(Arguments(argc, argv).names(), cases, {}, hooks);
}

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "Vcmb_tb_top.h"
#include "cmb_harness.h"
#include "cmb_ref_model.h"
#include "cmb_test_common.h"
#include "verilated.h"

using namespace cmb;
using namespace cmb::test;

namespace {

// REGISTERS AND MODE
constexpr uint32_t kStartErr = 0x014;
constexpr uint32_t kRunWords = 0x200;
constexpr uint32_t kWordsPerInst = 16;
constexpr uint32_t kLanes = 5;
constexpr uint32_t kTstateWord = 15;
constexpr uint32_t kContentLost = 1u << 0;

constexpr uint32_t sig_pred(uint32_t inst, uint32_t lane) { return kRunWords + kWordsPerInst * inst + lane; }
constexpr uint32_t sig_test(uint32_t inst, uint32_t lane) { return kRunWords + kWordsPerInst * inst + 8 + lane; }
constexpr uint32_t tstate(uint32_t inst) { return kRunWords + kWordsPerInst * inst + kTstateWord; }

constexpr uint32_t kTransparent = 1u << 17;
constexpr uint32_t kStopEn = 1u << 11;
constexpr uint32_t kRetest = 1u << 16;
constexpr uint32_t kTransMarch = mode_of(kSrcOne, 4) | kTransparent;
constexpr uint32_t kTransUcode = mode_of(kSrcUcode) | kTransparent;

constexpr uint32_t kErrFirstOp = 7;
constexpr uint32_t kErrReadPol = 8;
constexpr uint32_t kErrState = 9;
constexpr uint32_t kRefusedStop = 0xA;
constexpr uint32_t kRefusedRetest = 0xB;
constexpr uint32_t kRefusedRom = 0xC;

constexpr uint32_t kSigSeed = 0xFFFFFFFFu;
constexpr uint32_t kSigPoly = 0x04C11DB7u;
constexpr uint32_t kAllBytes = 0x3FFFF;

// Transparent March C-, ROM entries 1 to 6
const std::vector<uint64_t> kTransMarchProgram = {0x10020000000Aull, 0x100200000003ull, 0x18020000000Aull,
                                                  0x180200000003ull, 0x100000000002ull, 0x000000000000ull};
constexpr uint32_t kTransMarchSteps = 6;

// BUILDS
struct Build {
  std::string name;
  bool transparent = true;
  bool repair = true;
  bool diag = true;
  bool rom = true;
  bool apb = true;
  uint32_t turnaround = 4;  // G
  bool behavioral = true;   // memories are harness models, seen at o_mem_*
};

Build build_named(const std::string& name) {
  Build build;
  build.name = name;
  if (name == "pnr") {
    build.rom = false;
    build.turnaround = 2;
    build.behavioral = false;
  } else if (name == "lean") {
    build.transparent = build.repair = build.diag = build.rom = build.apb = false;
  } else if (name == "no-repair") {
    build.repair = false;
  } else if (name == "no-diag") {
    build.diag = false;
  } else if (name == "no-rom") {
    build.rom = false;
  } else if (name == "no-apb") {
    build.apb = false;
  } else if (name == "no-transparent") {
    build.transparent = false;
  }
  return build;
}

Build build;

// PORT WATCH
// Memory accesses of every instance while armed, and the outputs that a
// transparent run must leave alone
struct PortWatch {
  bool armed = false;
  std::vector<uint64_t> reads;
  std::vector<uint64_t> writes;
  std::vector<uint64_t> first_write;  // cycle, 0 before the first write
  uint64_t ecc_bypass = 0;            // cycles with o_mem_ecc_bypass high
  uint64_t test_mode = 0;             // cycles with any o_test_mode high
  uint64_t busy = 0;                  // cycles with o_busy high
  int masked_inst = -1;               // byte write instance whose byte 0 must stay unwritten
  uint64_t masked_writes = 0;

  void arm(Harness& h) {
    armed = true;
    reads.assign(h.num_inst(), 0);
    writes.assign(h.num_inst(), 0);
    first_write.assign(h.num_inst(), 0);
    ecc_bypass = test_mode = busy = masked_writes = 0;
  }

  void sample(Harness& h) {
    if (!armed) return;
    for (int i = 0; i < h.num_inst(); ++i) {
      const MemPort& port = h.mem_port(i);
      if (h.test_mode(i)) ++test_mode;
      if (h.shape(i).ecc && port.ecc_bypass) ++ecc_bypass;
      if (!port.ce) continue;
      if (!port.we) {
        ++reads[i];
        continue;
      }
      ++writes[i];
      if (first_write[i] == 0) first_write[i] = h.cycle();
      if (i == masked_inst && port.wmask.field(0, 8) != 0) ++masked_writes;
    }
    if (h.busy()) ++busy;
  }

  uint64_t all_writes() const {
    uint64_t sum = 0;
    for (const uint64_t count : writes) sum += count;
    return sum;
  }
  uint64_t all_accesses() const {
    uint64_t sum = all_writes();
    for (const uint64_t count : reads) sum += count;
    return sum;
  }
};

PortWatch watch;

// The fakeram models of the layout top read plusargs, so every harness gets
// the command line, and otherwise starts like make_harness
std::unique_ptr<Harness> trans_harness(uint64_t seed, uint64_t cycles) {
  static std::string program = "cmb_trans_test";
  static char* argv[] = {program.data(), nullptr};
  auto h = std::make_unique<Harness>(seed, 1, argv);
  auto seen = std::make_shared<uint64_t>(UINT64_MAX);
  h->add_monitor([seen](Harness& edge) {
    if (*seen == UINT64_MAX) return;
    const uint64_t errors = edge.assertion_errors();
    harness_assertions += errors - *seen;
    *seen = errors;
  });
  add_watchdog(*h, &watchdog_limit);
  arm(*h, kResetCycles);
  h->reset_all();
  *seen = note_reset_assertions(*h);
  arm(*h, cycles);
  if (!build.apb) h->master = Master::kTap;
  h->add_monitor([](Harness& edge) { watch.sample(edge); });
  watch.armed = false;
  return h;
}

// CONTENT
// One word per port address, in-range addresses only
using Content = std::vector<Bits>;

Bits random_word(uint64_t& state, uint32_t width) {
  Bits word;
  for (uint64_t& part : word.w) part = splitmix(state);
  return word & Bits::ones(static_cast<int>(width));
}

std::vector<uint32_t> addresses(const InstShape& shape) {
  std::vector<uint32_t> list;
  for (uint32_t a = 0; a < (1u << shape.aw()); ++a) {
    if (shape.in_range(a)) list.push_back(a);
  }
  return list;
}

// Random start content. On the layout top the macros are written through the
// functional port, since their arrays are not harness models.
void fill(Harness& h, int inst, uint64_t seed) {
  if (build.behavioral) {
    h.mem(inst).fill_random(seed);
    return;
  }
  uint64_t state = seed;
  for (const uint32_t a : addresses(h.shape(inst))) {
    functional_write(h, inst, a, random_word(state, h.shape(inst).width));
  }
}

// Stored words, or the words an ECC memory returns when corrected is set
Content content(Harness& h, int inst, bool corrected = false) {
  const InstShape& shape = h.shape(inst);
  Content words(1u << shape.aw());
  if (build.behavioral) {
    const MemModel& memory = h.mem(inst);
    for (const uint32_t a : addresses(shape)) words[a] = corrected ? memory.corrected_word(a) : memory.word(a);
  } else {
    for (const uint32_t a : addresses(shape)) words[a] = functional_read(h, inst, a);
  }
  return words;
}

void compare_content(Harness& h, int inst, const Content& want, const char* label) {
  const Content seen = content(h, inst);
  const int width = static_cast<int>(h.shape(inst).width);
  uint32_t wrong = 0;
  for (const uint32_t a : addresses(h.shape(inst))) {
    if (seen[a] == want[a]) continue;
    if (++wrong <= 4) {
      check(false, "%s: instance %d word %u holds %s, start %s", label, inst, a, seen[a].hex(width).c_str(),
            want[a].hex(width).c_str());
    }
  }
  check(wrong == 0, "%s: instance %d has %u words changed", label, inst, wrong);
}

// SIGNATURES FROM THE SPECIFICATION
using Lanes = std::array<uint32_t, kLanes>;

uint32_t lanes_of(const InstShape& shape) { return (shape.width + 31) / 32; }

uint32_t misr_step(uint32_t m, uint32_t d) { return ((m << 1) ^ ((m >> 31) ? kSigPoly : 0)) ^ d; }

Lanes seed_lanes(const InstShape& shape) {
  Lanes lanes{};
  for (uint32_t k = 0; k < lanes_of(shape); ++k) lanes[k] = kSigSeed;
  return lanes;
}

// Elements in execution order with the background each one runs under
struct ElementRun {
  uint64_t word;
  Background bg;
};

struct Stream {
  std::vector<ElementRun> elements;
  uint32_t steps = 0;
  uint64_t pause_cycles = 0;
};

Stream element_stream(const std::vector<uint64_t>& program) {
  struct Frame {
    bool background;
    uint32_t body;
    uint32_t left;
    std::vector<std::pair<uint32_t, uint32_t>> iterations;  // pattern, walk index
    size_t at;
  };
  Stream stream;
  std::vector<Frame> stack;
  uint32_t lfsr = kLfsrSeed;
  auto current = [&] {
    Background bg;
    bg.lfsr = lfsr;
    for (auto frame = stack.rbegin(); frame != stack.rend(); ++frame) {
      if (!frame->background) continue;
      bg.pattern = frame->iterations[frame->at].first;
      bg.walk = frame->iterations[frame->at].second;
      break;
    }
    return bg;
  };
  for (uint32_t pc = 0; pc < program.size();) {
    const uint64_t word = program[pc];
    ++stream.steps;
    switch ((word >> 44) & 0xF) {
      case kElement:
        stream.elements.push_back({word, current()});
        ++pc;
        break;
      case kBgBegin: {
        Frame frame{true, pc + 1, 0, {}, 0};
        const uint32_t mask = (word >> 36) & 0xFF;
        const uint32_t walk_last = (word >> 28) & 0xFF;
        for (uint32_t p = 0; p < 8; ++p) {
          if (!((mask >> p) & 1u)) continue;
          const bool walking = p == kWalkOnes || p == kWalkZeros;
          for (uint32_t walk = 0; walk <= (walking ? walk_last : 0); ++walk) frame.iterations.push_back({p, walk});
        }
        stack.push_back(frame);
        ++pc;
        break;
      }
      case kBgEnd:
        lfsr = lfsr_step(lfsr);
        if (++stack.back().at < stack.back().iterations.size()) {
          pc = stack.back().body;
        } else {
          stack.pop_back();
          ++pc;
        }
        break;
      case kRepBegin:
        stack.push_back({false, pc + 1, static_cast<uint32_t>((word >> 28) & 0xFFFF), {}, 0});
        ++pc;
        break;
      case kRepEnd:
        if (stack.back().left-- > 0) {
          pc = stack.back().body;
        } else {
          stack.pop_back();
          ++pc;
        }
        break;
      case kPause:
        stream.pause_cycles += (word & 0xFFFFFFFFull) + 1;
        ++pc;
        break;
      default:
        return stream;
    }
  }
  return stream;
}

struct ElementFields {
  bool down;
  bool row_fast;
  uint32_t mode;
  uint32_t pow_bit;
  uint32_t ops;
  std::vector<Op> list;
};

ElementFields fields_of(uint64_t word) {
  ElementFields f;
  f.down = (word >> 43) & 1;
  f.row_fast = (word >> 42) & 1;
  f.mode = (word >> 40) & 3;
  f.pow_bit = (word >> 36) & 0xF;
  f.ops = static_cast<uint32_t>((word >> 33) & 7) + 1;
  for (uint32_t j = 0; j < f.ops; ++j) {
    const uint32_t op = (word >> (3 * j)) & 7;
    f.list.push_back({op >> 1, op & 1});
  }
  return f;
}

// Both signatures of a fault-free run: every compare read steps each lane with
// the start content XOR the mask of its polarity, ANDed with the byte mask
Lanes expected_signature(const InstShape& shape, const Content& start, const std::vector<uint64_t>& program,
                         uint32_t byte_mask = kAllBytes) {
  const int width = static_cast<int>(std::min<uint32_t>(shape.width, 144));
  const Bits ones = Bits::ones(width);
  Bits compare = Bits();
  for (int j = 0; j < 18; ++j) {
    if ((byte_mask >> j) & 1u) compare.set_field(8 * j, 8, 0xFF);
  }
  compare = compare & ones;
  Lanes lanes = seed_lanes(shape);
  for (const ElementRun& run : element_stream(program).elements) {
    const ElementFields f = fields_of(run.word);
    const uint64_t n = own_length(shape, f.mode);
    for (uint64_t k = 0; k < n; ++k) {
      const int64_t a = element_address(shape, f.mode, f.down, f.row_fast, f.pow_bit, k);
      if (a < 0) continue;
      const Bits mask = ~background(shape, run.bg, static_cast<uint32_t>(a)) & ones;
      for (const Op& op : f.list) {
        if (op.kind != kRead) continue;
        const Bits value = (op.pol ? start[a] ^ mask : start[a]) & compare;
        for (uint32_t lane = 0; lane < lanes_of(shape); ++lane) {
          lanes[lane] = misr_step(lanes[lane], static_cast<uint32_t>(value.field(32 * lane, 32)));
        }
      }
    }
  }
  return lanes;
}

// Cycles of one transparent run, for the watchdog only: each element costs its
// operations, the turnaround and a few cycles of margin per address of the
// group's longest sequence, in both passes
uint64_t trans_bound(Harness& h, uint32_t sel, uint32_t budget, const std::vector<uint64_t>& program) {
  std::vector<InstShape> shapes;
  for (int i = 0; i < h.num_inst(); ++i) shapes.push_back(h.shape(i));
  uint32_t overweight = 0;
  const Stream stream = element_stream(program);
  uint64_t cycles = 0;
  for (const uint32_t group : RefModel::form_groups(shapes, sel & h.all_inst_mask(), budget, &overweight)) {
    for (const ElementRun& run : stream.elements) {
      const ElementFields f = fields_of(run.word);
      uint64_t length = 0;
      for (int i = 0; i < h.num_inst(); ++i) {
        if ((group >> i) & 1u) length = std::max(length, own_length(h.shape(i), f.mode));
      }
      cycles += (2 * f.ops + build.turnaround * f.ops + 4) * length + 16;
    }
    cycles += 2 * stream.pause_cycles + 256;
  }
  return cycles;
}

// RUN AND RESULTS
struct TransRun {
  RunSpec spec;
  std::vector<uint64_t> program = kTransMarchProgram;
  uint32_t byte_mask = kAllBytes;
  std::vector<Content> start;      // stored words at START
  std::vector<Content> corrected;  // as read through ECC
  RunResult result;
  uint32_t groups = 0;
  RunOutcome model;              // reference model from the start content
  std::vector<MemModel> after;   // the model's memories after its run
};

uint32_t group_count(Harness& h, uint32_t sel, uint32_t budget) {
  std::vector<InstShape> shapes;
  for (int i = 0; i < h.num_inst(); ++i) shapes.push_back(h.shape(i));
  uint32_t overweight = 0;
  return static_cast<uint32_t>(RefModel::form_groups(shapes, sel & h.all_inst_mask(), budget, &overweight).size());
}

// REFERENCE MODEL
// Runs on copies of the start content. The layout top's macros are not harness
// models, so their content is loaded into fresh models by backdoor.
void model_run(Harness& h, TransRun& run) {
  std::vector<InstShape> shapes;
  for (int i = 0; i < h.num_inst(); ++i) {
    shapes.push_back(h.shape(i));
    if (build.behavioral) {
      run.after.push_back(h.mem(i));
      continue;
    }
    MemModel fresh(h.shape(i));
    for (size_t a = 0; a < run.start[i].size(); ++a) {
      if (h.shape(i).in_range(static_cast<uint32_t>(a))) fresh.set_word(static_cast<uint32_t>(a), run.start[i][a]);
    }
    run.after.push_back(fresh);
  }
  std::vector<MemModel*> pointers;
  for (MemModel& memory : run.after) pointers.push_back(&memory);
  RunConfig config = make_config(h, run.spec, (run.spec.mode & 3) == kSrcUcode ? run.program : std::vector<uint64_t>{});
  config.byte_mask = run.byte_mask;
  config.has_diag = build.diag;
  config.has_repair = build.repair;
  config.has_transparent = build.transparent;
  config.gap = build.turnaround;
  run.model = RefModel(shapes).run(config, pointers);
}

// Results, signatures of the members and their content against the model
void compare_model(Harness& h, const TransRun& run, const char* label) {
  const RunOutcome& want = run.model;
  const RunResult& seen = run.result;
  check(want.transparent, "%s: the model did not run a transparent run", label);
  check(seen.err_code == want.err_code, "%s: error code %u, model %u", label, seen.err_code, want.err_code);
  check(seen.inst_fail == want.inst_fail, "%s: INST_FAIL 0x%x, model 0x%x", label, seen.inst_fail, want.inst_fail);
  check(seen.steps == want.steps, "%s: STEPS %u, model %u", label, seen.steps, want.steps);
  for (int i = 0; i < h.num_inst(); ++i) {
    check(seen.fail_count[i] == want.fail_count[i], "%s: FAIL_COUNT[%d] %u, model %u", label, i,
          seen.fail_count[i], want.fail_count[i]);
    if (!((run.spec.inst_sel >> i) & 1u)) continue;
    for (uint32_t lane = 0; lane < kLanes; ++lane) {
      const uint32_t pred = read_ok(h, sig_pred(i, lane));
      const uint32_t test = read_ok(h, sig_test(i, lane));
      check(pred == want.sig_pred[i][lane] && test == want.sig_test[i][lane],
            "%s: instance %d lane %u signatures 0x%08x 0x%08x, model 0x%08x 0x%08x", label, i, lane, pred, test,
            want.sig_pred[i][lane], want.sig_test[i][lane]);
    }
    Content model_words(run.start[i].size());
    for (const uint32_t a : addresses(h.shape(i))) model_words[a] = run.after[i].word(a);
    compare_content(h, i, model_words, label);
  }
}

TransRun run_trans(Harness& h, RunSpec spec, const std::vector<uint64_t>& program = kTransMarchProgram,
                   uint32_t byte_mask = kAllBytes) {
  TransRun run;
  run.spec = spec;
  run.program = program;
  run.byte_mask = byte_mask;
  for (int i = 0; i < h.num_inst(); ++i) {
    const bool member = (spec.inst_sel >> i) & 1u;
    run.start.push_back(member || build.behavioral ? content(h, i) : Content());
    run.corrected.push_back(member && h.shape(i).ecc ? content(h, i, true) : run.start.back());
  }
  run.groups = group_count(h, spec.inst_sel, spec.toggle_budget);
  model_run(h, run);
  if ((spec.mode & 3) == kSrcUcode) check(!h.load_ucode(program), "microcode load refused");
  write_ok(h, kByteMask, byte_mask);
  if (spec.timeout_cycles == RunSpec{}.timeout_cycles) {
    spec.timeout_cycles = 2 * trans_bound(h, spec.inst_sel, spec.toggle_budget, program) + 10000;
  }
  watch.arm(h);
  run.result = h.run(spec);
  watch.armed = false;
  return run;
}

// The 16 words of an instance: both signatures, the unused words and TSTATE
void check_words(Harness& h, int inst, const Lanes& pred, const Lanes& test, uint32_t tstate_value,
                 const char* label) {
  for (uint32_t w = 0; w < kWordsPerInst; ++w) {
    uint32_t want = 0;
    const char* name = "unused word";
    if (w < kLanes) {
      want = pred[w];
      name = "SIG_PRED";
    } else if (w >= 8 && w < 8 + kLanes) {
      want = test[w - 8];
      name = "SIG_TEST";
    } else if (w == kTstateWord) {
      want = tstate_value;
      name = "TSTATE";
    }
    const uint32_t seen = read_ok(h, kRunWords + kWordsPerInst * inst + w);
    check(seen == want, "%s: instance %d %s word %u reads 0x%08x, expected 0x%08x", label, inst, name, w, seen,
          want);
  }
}

// Completion of a transparent run without fail: status, counters, log and analysis
void check_clean(Harness& h, const TransRun& run, const char* label) {
  const RunResult& result = run.result;
  check(!result.timeout && !result.start_refused, "%s: timeout %d, START refused %d", label, result.timeout,
        result.start_refused);
  const uint32_t status = result.status & kStRunBits;
  check(status == (kStReady | kStDone), "%s: STATUS 0x%08x, expected done only", label, result.status);
  check(!h.fail() && h.done() && !h.busy(), "%s: pins fail %d done %d busy %d", label, h.fail(), h.done(),
        h.busy());
  check(result.inst_fail == 0, "%s: INST_FAIL 0x%x", label, result.inst_fail);
  for (int i = 0; i < h.num_inst(); ++i) {
    check(result.fail_count[i] == 0, "%s: FAIL_COUNT[%d] %u", label, i, result.fail_count[i]);
  }
  const uint32_t steps = 2 * element_stream(run.program).steps * run.groups;
  check(result.steps == steps, "%s: STEPS %u, expected %u for %u groups", label, result.steps, steps, run.groups);
  check(read_ok(h, kStartErr) == 0, "%s: START_ERR not 0 after an accepted START", label);
  if (build.diag) {
    check(read_ok(h, kLogCount) == 0, "%s: LOG_COUNT not 0", label);
    check(read_ok(h, kLogTotal) == 0, "%s: LOG_TOTAL not 0", label);
  }
  if (build.repair) {
    check((read_ok(h, kRaStatus) & kRaValid) == 0, "%s: RA_STATUS.valid set", label);
    check(read_ok(h, kRaVerdictLo) == kAllNotRun, "%s: RA_VERDICT_LO not all \"not run\"", label);
  }
  check(watch.ecc_bypass == 0, "%s: o_mem_ecc_bypass high for %llu cycles", label,
        static_cast<unsigned long long>(watch.ecc_bypass));
}

// Every member restored, both signatures equal to the specification's, and
// every other instance left at the seed
void check_members(Harness& h, const TransRun& run, const char* label, bool all_instances = true,
                   uint32_t tstate_value = 0) {
  for (int i = 0; i < h.num_inst(); ++i) {
    const InstShape& shape = h.shape(i);
    if (!((run.spec.inst_sel >> i) & 1u)) {
      if (all_instances) check_words(h, i, seed_lanes(shape), seed_lanes(shape), 0, label);
      if (build.behavioral) compare_content(h, i, run.start[i], label);
      continue;
    }
    const Lanes want = expected_signature(shape, run.corrected[i], run.program, run.byte_mask);
    check_words(h, i, want, want, tstate_value, label);
    compare_content(h, i, run.corrected[i], label);
  }
}

// Error before the test pass: code, no write at any port, content unchanged
void check_rule_error(Harness& h, const TransRun& run, uint32_t code, const char* label) {
  const RunResult& result = run.result;
  check(!result.timeout && !result.start_refused, "%s: timeout %d, START refused %d", label, result.timeout,
        result.start_refused);
  const uint32_t status = kStReady | kStDone | kStError | (code << 8);
  check((result.status & kStRunBits) == status, "%s: STATUS 0x%08x, expected 0x%08x", label, result.status,
        status);
  check(result.inst_fail == 0, "%s: INST_FAIL 0x%x", label, result.inst_fail);
  if (build.behavioral) {
    check(watch.all_writes() == 0, "%s: %llu memory writes", label,
          static_cast<unsigned long long>(watch.all_writes()));
  }
  for (int i = 0; i < h.num_inst(); ++i) {
    if ((run.spec.inst_sel >> i) & 1u) compare_content(h, i, run.start[i], label);
  }
}

RunSpec spec_for(uint32_t mode, uint32_t sel, uint32_t budget = 0xFFFF) {
  RunSpec spec;
  spec.mode = mode;
  spec.inst_sel = sel;
  spec.toggle_budget = budget;
  return spec;
}

// INSTANCE CHOICE
// The smallest instance of each read latency of the build, topped up to three
// with the smallest others, and a toggle budget that splits them into two
// groups or more, one of them with mixed latencies where the build has them
struct Choice {
  uint32_t sel = 0;
  uint32_t budget = 0xFFFF;
};

std::vector<int> by_depth(Harness& h) {
  std::vector<int> order;
  for (int i = 0; i < h.num_inst(); ++i) order.push_back(i);
  std::stable_sort(order.begin(), order.end(), [&](int a, int b) {
    if (h.shape(a).ecc != h.shape(b).ecc) return !h.shape(a).ecc;
    return h.shape(a).depth < h.shape(b).depth;
  });
  return order;
}

uint32_t latencies_of(Harness& h, uint32_t sel) {
  uint32_t latencies = 0;
  for (int i = 0; i < h.num_inst(); ++i) {
    if ((sel >> i) & 1u) latencies |= 1u << h.shape(i).read_lat;
  }
  return latencies;
}

Choice small_mixed(Harness& h) {
  const std::vector<int> order = by_depth(h);
  Choice choice;
  for (const int i : order) {
    if (!(latencies_of(h, choice.sel) & (1u << h.shape(i).read_lat))) choice.sel |= 1u << i;
  }
  for (const int i : order) {
    if (__builtin_popcount(choice.sel) < 3) choice.sel |= 1u << i;
  }
  const bool mixed_build = __builtin_popcount(latencies_of(h, choice.sel)) >= 2;
  std::vector<InstShape> shapes;
  for (int i = 0; i < h.num_inst(); ++i) shapes.push_back(h.shape(i));
  uint32_t total = 0;
  for (int i = 0; i < h.num_inst(); ++i) {
    if ((choice.sel >> i) & 1u) total += h.shape(i).weight;
  }
  for (uint32_t budget = total - 1; budget > 0; --budget) {
    uint32_t overweight = 0;
    const auto groups = RefModel::form_groups(shapes, choice.sel, budget, &overweight);
    if (overweight != 0 || groups.size() < 2) continue;
    bool mixed = false;
    for (const uint32_t group : groups) mixed |= __builtin_popcount(latencies_of(h, group)) >= 2;
    if (mixed || !mixed_build) {
      choice.budget = budget;
      break;
    }
  }
  return choice;
}

std::string mask_text(Harness& h, uint32_t sel) {
  std::string text;
  for (int i = 0; i < h.num_inst(); ++i) {
    if (!((sel >> i) & 1u)) continue;
    char item[64];
    std::snprintf(item, sizeof(item), "%s%d (%ux%u, latency %u)", text.empty() ? "" : ", ", i, h.shape(i).depth,
                  h.shape(i).width, h.shape(i).read_lat);
    text += item;
  }
  return text;
}

void fill_members(Harness& h, uint32_t sel, uint64_t seed) {
  for (int i = 0; i < h.num_inst(); ++i) {
    if ((sel >> i) & 1u) fill(h, i, seed + 977 * static_cast<uint64_t>(i));
  }
}

// FAULT-FREE RUNS

void test_march_groups() {
  auto h = trans_harness(701, case_bound(0));
  const Choice choice = small_mixed(*h);
  check(choice.budget != 0xFFFF, "no toggle budget splits the instances into mixed groups");
  note("instances %s, TOGGLE_BUDGET %u, %u groups", mask_text(*h, choice.sel).c_str(), choice.budget,
       group_count(*h, choice.sel, choice.budget));
  fill_members(*h, choice.sel, 0x7A11);
  arm(*h, case_bound(trans_bound(*h, choice.sel, choice.budget, kTransMarchProgram)));
  const TransRun run = run_trans(*h, spec_for(kTransMarch, choice.sel, choice.budget));
  check(run.groups >= 2, "only %u groups", run.groups);
  check_clean(*h, run, "transparent March C-");
  check_members(*h, run, "transparent March C-");
  compare_model(*h, run, "transparent March C-");
  case_cycles = run.result.wall_cycles;
  check_assertions(*h);
}

// Every background pattern, walking patterns over two walk indices, a repeat
// with a pause while the words are inverted, idle and ignored operations
std::vector<uint64_t> loop_program() {
  const Op kIdle0{kIdle, 0};
  return {bg_begin(0xFF, 1),
          element(false, false, kLinear, 0, {kR0, kW1}),
          element(true, true, kLinear, 0, {kR1, kIdle0, kW0}),
          bg_end(),
          rep_begin(1),
          element(false, false, kComplement, 0, {kR0, kSkip0, kW1}),
          pause(40),
          element(true, false, kPow2, 1, {kR1, kW0, kR0}, 1),
          rep_end(),
          element(false, true, kLinear, 0, {kR0, kIdle0}),
          end()};
}

void test_loaded_program() {
  auto h = trans_harness(711, case_bound(0));
  const std::vector<uint64_t> program = loop_program();

  // The two smallest instances, of different read latencies where the build has them, in one group
  const std::vector<int> order = by_depth(*h);
  uint32_t sel = 1u << order[0];
  for (const int i : order) {
    if (h->shape(i).read_lat != h->shape(order[0]).read_lat) {
      sel |= 1u << i;
      break;
    }
  }
  if (sel == (1u << order[0])) sel |= 1u << order[1];
  note("instances %s", mask_text(*h, sel).c_str());
  fill_members(*h, sel, 0x10AD);
  arm(*h, case_bound(trans_bound(*h, sel, 0xFFFF, program)));
  const TransRun run = run_trans(*h, spec_for(kTransUcode, sel), program);
  check(run.groups == 1, "%u groups", run.groups);
  check_clean(*h, run, "loaded program");
  check_members(*h, run, "loaded program", false);
  compare_model(*h, run, "loaded program");
  case_cycles = run.result.wall_cycles;
  check_assertions(*h);
}

// CYCLE BUDGET

void test_cycle_budget() {
  auto h = trans_harness(721, case_bound(0));
  const uint32_t g = build.turnaround;
  const uint64_t per_word = 5 + 9 + 4 * g;
  const uint32_t n = h->shape(0).depth;
  check(n == 4096, "instance 0 has %u words", n);
  const uint64_t alone_limit = per_word * n + 128;
  check(trans_march_cycle_bound(n, g) == alone_limit, "model bound %llu",
        static_cast<unsigned long long>(trans_march_cycle_bound(n, g)));
  arm(*h, case_bound(2 * alone_limit));

  fill(*h, 0, 0xB0D6);
  const TransRun alone = run_trans(*h, spec_for(kTransMarch, 0x1));
  check_clean(*h, alone, "instance 0 alone");
  compare_content(*h, 0, alone.corrected[0], "instance 0 alone");
  note("transparent March C- on 4096 words: RUN_CYCLES %u, limit (5 + 9 + 4 x %u) x %u + 128 = %llu",
       alone.result.run_cycles, g, n, static_cast<unsigned long long>(alone_limit));
  check(alone.result.run_cycles <= alone_limit, "RUN_CYCLES %u over %llu", alone.result.run_cycles,
        static_cast<unsigned long long>(alone_limit));

  // Four depths in one group, the deepest being instance 0
  const uint32_t sel = 0x4D;  // 4096, 1024, 512 and 256 words
  fill_members(*h, sel, 0xB0D7);
  const TransRun group = run_trans(*h, spec_for(kTransMarch, sel));
  check(group.groups == 1, "%u groups", group.groups);
  check_clean(*h, group, "four instances");
  for (int i = 0; i < h->num_inst(); ++i) {
    if ((sel >> i) & 1u) compare_content(*h, i, group.corrected[i], "four instances");
  }
  const uint64_t limit = alone.result.run_cycles + 128ull;
  note("four instances %s together: RUN_CYCLES %u, deepest alone %u, limit %llu", mask_text(*h, sel).c_str(),
       group.result.run_cycles, alone.result.run_cycles, static_cast<unsigned long long>(limit));
  check(group.result.run_cycles <= limit, "group RUN_CYCLES %u over %llu", group.result.run_cycles,
        static_cast<unsigned long long>(limit));
  case_cycles = alone.result.wall_cycles + group.result.wall_cycles;
  check_assertions(*h);
}

// PROGRAM RULES

struct RuleCase {
  const char* name;
  uint32_t mode;
  std::vector<uint64_t> program;
  uint32_t step_budget;
  uint32_t code;
};

std::vector<RuleCase> rule_cases() {
  const uint32_t budget = RunSpec{}.step_budget;
  const Op kIdle0{kIdle, 0};
  const uint64_t up_r0_w1 = element(false, false, kLinear, 0, {kR0, kW1});
  const uint64_t up_r1_w0 = element(false, false, kLinear, 0, {kR1, kW0});
  return {
      {"write first", kTransUcode, {element(false, false, kLinear, 0, {kW0}), end()}, budget, kErrFirstOp},
      {"idle then write", kTransUcode, {element(false, false, kLinear, 0, {kIdle0, kW1, kR1}), end()}, budget,
       kErrFirstOp},
      {"write first in the third element", kTransUcode,
       {up_r0_w1, up_r1_w0, element(true, false, kLinear, 0, {kW1, kR1}), end()}, budget, kErrFirstOp},
      {"built-in set", mode_of(kSrcSet) | kTransparent, {}, budget, kErrFirstOp},
      {"March C-", mode_of(kSrcOne, 0) | kTransparent, {}, budget, kErrFirstOp},
      {"March RAW", mode_of(kSrcOne, 1) | kTransparent, {}, budget, kErrFirstOp},
      {"checkerboard", mode_of(kSrcOne, 2) | kTransparent, {}, budget, kErrFirstOp},
      {"address decoder", mode_of(kSrcOne, 3) | kTransparent, {}, budget, kErrFirstOp},
      {"read of polarity 1 first", kTransUcode, {element(false, false, kLinear, 0, {kR1, kW0}), end()}, budget,
       kErrReadPol},
      {"read after a write of the other polarity", kTransUcode,
       {element(false, false, kLinear, 0, {kR0, kW1, kR0}), end()}, budget, kErrReadPol},
      {"ignored read of the wrong polarity", kTransUcode,
       {up_r0_w1, element(false, false, kLinear, 0, {kSkip0, kW0}), end()}, budget, kErrReadPol},
      {"state 1 at END", kTransUcode, {up_r0_w1, end()}, budget, kErrState},
      {"state 1 at REP_BEGIN", kTransUcode, {up_r0_w1, rep_begin(1), up_r1_w0, rep_end(), end()}, budget,
       kErrState},
      {"state 1 at REP_END", kTransUcode, {rep_begin(1), up_r0_w1, rep_end(), up_r1_w0, end()}, budget, kErrState},
      {"state 1 at BG_BEGIN", kTransUcode, {up_r0_w1, bg_begin(1u << kChecker), up_r1_w0, bg_end(), end()},
       budget, kErrState},
      {"state 1 at BG_END", kTransUcode, {bg_begin(1u << kChecker), up_r0_w1, bg_end(), up_r1_w0, end()}, budget,
       kErrState},
      {"step budget before rule 7", kTransUcode, {element(false, false, kLinear, 0, {kW0}), end()}, 0,
       kErrStepBudget},
      {"stack underflow before rule 9", kTransUcode, {up_r0_w1, rep_end(), end()}, budget, kErrUnderflow},
      {"reserved algorithm 5", mode_of(kSrcOne, 5) | kTransparent, {}, budget, kErrPcRange},
      {"reserved algorithm 7", mode_of(kSrcOne, 7) | kTransparent, {}, budget, kErrPcRange},
  };
}

void test_rule_errors() {
  auto h = trans_harness(731, case_bound(0));
  const uint32_t sel = (1u << 3) | (1u << 6);
  fill_members(*h, sel, 0x5E7E);
  for (const RuleCase& item : rule_cases()) {
    RunSpec spec = spec_for(item.mode, sel);
    spec.step_budget = item.step_budget;
    spec.timeout_cycles = 400000;
    arm(*h, case_bound(spec.timeout_cycles));
    const TransRun run = run_trans(*h, spec, item.program);
    check_rule_error(*h, run, item.code, item.name);
    check(run.model.err_code == item.code, "%s: model error %u", item.name, run.model.err_code);
  }
  check_assertions(*h);
}

// DESIGN REVIEW CASES

// TR-1: a second element reads polarity 0 although the first one left the words inverted
void test_tr1() {
  auto h = trans_harness(741, case_bound(400000));
  const uint32_t sel = 1u << 3;
  fill_members(*h, sel, 0x7101);
  const std::vector<uint64_t> program = {element(false, false, kLinear, 0, {kR0, kW1}),
                                         element(false, false, kLinear, 0, {kR0, kW0}), end()};
  RunSpec spec = spec_for(kTransUcode, sel);
  spec.timeout_cycles = 200000;
  const TransRun run = run_trans(*h, spec, program);
  check_rule_error(*h, run, kErrReadPol, "TR-1");
  compare_model(*h, run, "TR-1");
  // The element that breaks the rule is not executed, so only the first one counts
  check(run.result.steps == 1, "TR-1: STEPS %u, expected 1", run.result.steps);
  check_assertions(*h);
}

// TR-2: six steps per pass, so a budget of 7 holds each pass and 5 ends the first
void test_tr2() {
  auto h = trans_harness(751, case_bound(0));
  const uint32_t sel = 1u << 3;
  fill_members(*h, sel, 0x7202);
  arm(*h, case_bound(2 * trans_bound(*h, sel, 0xFFFF, kTransMarchProgram)));

  RunSpec spec = spec_for(kTransMarch, sel);
  spec.step_budget = 7;
  const TransRun seven = run_trans(*h, spec);
  check_clean(*h, seven, "TR-2 budget 7");
  check_members(*h, seven, "TR-2 budget 7", false);
  compare_model(*h, seven, "TR-2 budget 7");

  fill_members(*h, sel, 0x7203);
  spec.step_budget = 5;
  const TransRun five = run_trans(*h, spec);
  check_rule_error(*h, five, kErrStepBudget, "TR-2 budget 5");
  check(five.result.steps == 5, "TR-2 budget 5: STEPS %u", five.result.steps);
  compare_model(*h, five, "TR-2 budget 5");
  check_assertions(*h);
}

// TR-4: addresses 5 and 6 of a 64-bit instance both reach word 6, so each
// error inverts the whole word
void test_tr4() {
  auto h = trans_harness(761, case_bound(0));
  int inst = -1;
  for (int i = 0; i < h->num_inst() && inst < 0; ++i) {
    if (h->shape(i).width == 64 && !h->shape(i).ecc) inst = i;
  }
  check(inst >= 0, "no 64-bit instance without ECC");
  if (inst < 0) return;
  const uint32_t sel = 1u << inst;
  fill(*h, inst, 0x7404);
  h->mem(inst).add_fault("AF alias 5 6");
  arm(*h, case_bound(trans_bound(*h, sel, 0xFFFF, kTransMarchProgram)));

  // March C- on the model catches it
  const RunOutcome march = predict(*h, make_config(*h, kMarchCm, sel));
  check(march.inst_fail == sel, "TR-4: model March C- INST_FAIL 0x%x", march.inst_fail);

  const TransRun run = run_trans(*h, spec_for(kTransMarch, sel));
  const RunResult& result = run.result;
  check(!result.timeout && !result.start_refused, "TR-4: timeout %d, START refused %d", result.timeout,
        result.start_refused);
  check((result.status & kStRunBits) == (kStReady | kStDone | kStFail), "TR-4: STATUS 0x%08x", result.status);
  check(result.inst_fail == sel, "TR-4: INST_FAIL 0x%x, expected 0x%x", result.inst_fail, sel);
  check(result.fail_count[inst] == 1, "TR-4: FAIL_COUNT[%d] %u, the check counts one", inst,
        result.fail_count[inst]);
  uint32_t differ = 0;
  for (uint32_t lane = 0; lane < lanes_of(h->shape(inst)); ++lane) {
    if (read_ok(*h, sig_pred(inst, lane)) != read_ok(*h, sig_test(inst, lane))) differ |= 1u << lane;
  }
  note("instance %d, lanes with differing signatures 0x%x", inst, differ);
  check(differ == 0x3, "TR-4: lanes 0x%x differ, both lanes of the word expected", differ);
  if (build.diag) check(read_ok(*h, kLogCount) == 0, "TR-4: LOG_COUNT not 0");
  compare_model(*h, run, "TR-4");
  check_assertions(*h);
}

// TR-5: byte 0 of a byte write instance is left out of BYTE_MASK
void test_tr5() {
  auto h = trans_harness(771, case_bound(0));
  int inst = -1;
  for (int i = 0; i < h->num_inst() && inst < 0; ++i) {
    if (h->shape(i).byte_write) inst = i;
  }
  check(inst >= 0, "no byte write instance");
  if (inst < 0) return;
  const uint32_t sel = 1u << inst;
  const uint32_t byte_mask = kAllBytes & ~1u;
  fill(*h, inst, 0x7505);
  arm(*h, case_bound(trans_bound(*h, sel, 0xFFFF, kTransMarchProgram)));
  watch.masked_inst = inst;
  const TransRun run = run_trans(*h, spec_for(kTransMarch, sel), kTransMarchProgram, byte_mask);
  watch.masked_inst = -1;
  check_clean(*h, run, "TR-5");
  check_members(*h, run, "TR-5", false);
  check(watch.masked_writes == 0, "TR-5: %llu writes with byte 0 enabled",
        static_cast<unsigned long long>(watch.masked_writes));
  check(watch.writes[inst] != 0, "TR-5: no write seen");
  write_ok(*h, kByteMask, kAllBytes);
  compare_model(*h, run, "TR-5");
  check_assertions(*h);
}

// ECC: a stuck-at fault added and cleared again leaves one stored bit flipped
// with its check bits as written, which the memory corrects on every read
void test_ecc_correction() {
  auto h = trans_harness(781, case_bound(0));
  int inst = -1;
  for (int i = 0; i < h->num_inst() && inst < 0; ++i) {
    if (h->shape(i).ecc) inst = i;
  }
  check(inst >= 0, "no ECC instance");
  if (inst < 0) return;
  const uint32_t sel = 1u << inst;
  const InstShape& shape = h->shape(inst);
  fill(*h, inst, 0xECC0);
  uint64_t state = 0xECC1;
  std::vector<uint32_t> flipped;
  for (int k = 0; k < 12; ++k) {
    const uint32_t a = static_cast<uint32_t>(splitmix(state) % shape.depth);
    const uint32_t bit = static_cast<uint32_t>(splitmix(state) % shape.width);
    if (std::find(flipped.begin(), flipped.end(), a) != flipped.end() || !shape.in_range(a)) continue;
    h->mem(inst).add_fault(saf(a, bit, !h->mem(inst).peek(a, bit)));
    h->mem(inst).clear_faults();
    flipped.push_back(a);
  }
  arm(*h, case_bound(trans_bound(*h, sel, 0xFFFF, kTransMarchProgram)));
  const TransRun run = run_trans(*h, spec_for(kTransMarch, sel));
  uint32_t differing = 0;
  for (const uint32_t a : flipped) differing += run.start[inst][a] != run.corrected[inst][a];
  check(differing == flipped.size(), "ECC: %u of %zu words hold a correctable error at START", differing,
        flipped.size());
  check_clean(*h, run, "ECC");
  check_members(*h, run, "ECC", false);
  note("instance %d, %zu words with a single-bit error corrected", inst, flipped.size());
  compare_model(*h, run, "ECC");
  check_assertions(*h);
}

// START AND ITS REFUSALS

struct Snapshot {
  uint32_t status;
  uint32_t run_cycles;
  uint32_t steps;
  uint32_t inst_fail;
  uint32_t signature;
};

Snapshot snapshot_of(Harness& h, int inst) {
  return {read_ok(h, kStatus), read_ok(h, kRunCycles), read_ok(h, kSteps), read_ok(h, kInstFail),
          read_ok(h, sig_pred(inst, 0))};
}

// One refused START through a master: the error answer, START_ERR, and nothing
// else changed
void refuse(Harness& h, Master via, uint32_t mode, uint32_t start_err, const std::string& label, int inst) {
  check(start_refusal(mode, build.diag, build.repair) == start_err || (!build.rom && (mode & 3) == kSrcRom),
        "%s: model START_ERR 0x%x, expected 0x%x", label.c_str(), start_refusal(mode, build.diag, build.repair),
        start_err);
  write_ok(h, via, kMode, mode);
  const Snapshot before = snapshot_of(h, inst);
  watch.arm(h);
  const RegResult answer = h.reg(via, true, kCtrl, kStart);
  h.clock(40);
  watch.armed = false;
  check(refused(answer), "%s via %s: START not answered with an error (%s)", label.c_str(), master_name(via),
        response_text(answer).c_str());
  const uint32_t code = read_ok(h, via, kStartErr);
  check(code == start_err, "%s via %s: START_ERR 0x%x, expected 0x%x", label.c_str(), master_name(via), code,
        start_err);
  const Snapshot after = snapshot_of(h, inst);
  check(after.status == before.status, "%s via %s: STATUS 0x%08x, before 0x%08x", label.c_str(),
        master_name(via), after.status, before.status);
  check(after.run_cycles == before.run_cycles && after.steps == before.steps && after.inst_fail == before.inst_fail,
        "%s via %s: RUN_CYCLES %u STEPS %u INST_FAIL 0x%x, before %u %u 0x%x", label.c_str(), master_name(via),
        after.run_cycles, after.steps, after.inst_fail, before.run_cycles, before.steps, before.inst_fail);
  check(after.signature == before.signature, "%s via %s: signature changed", label.c_str(), master_name(via));
  check(watch.busy == 0 && watch.test_mode == 0, "%s via %s: busy for %llu cycles, test mode for %llu",
        label.c_str(), master_name(via), static_cast<unsigned long long>(watch.busy),
        static_cast<unsigned long long>(watch.test_mode));
  if (build.behavioral) {
    check(watch.all_accesses() == 0, "%s via %s: %llu memory accesses", label.c_str(), master_name(via),
          static_cast<unsigned long long>(watch.all_accesses()));
  }
}

// An accepted START clears START_ERR, and the run is a transparent one
void accept(Harness& h, uint32_t mode, uint32_t sel, const char* label, uint32_t tstate_value = 0) {
  RunSpec spec = spec_for(mode, sel);
  const TransRun run = run_trans(h, spec);
  check_clean(h, run, label);
  check_members(h, run, label, false, tstate_value);
}

void test_start_refusals() {
  auto h = trans_harness(791, case_bound(0));
  int inst = 0;
  for (int i = 0; i < h->num_inst(); ++i) {
    if (h->shape(i).depth < h->shape(inst).depth) inst = i;
  }
  const uint32_t sel = 1u << inst;
  fill(*h, inst, 0x5A5A);
  arm(*h, case_bound(8 * trans_bound(*h, sel, 0xFFFF, kTransMarchProgram)));
  accept(*h, kTransMarch, sel, "first run");

  std::vector<Master> masters = {Master::kTap};
  if (build.apb) masters.insert(masters.begin(), Master::kApb);
  const uint32_t rom = mode_of(kSrcRom) | kTransparent;
  const uint32_t stop = kTransMarch | kStopEn;
  const uint32_t retest = kTransMarch | kRetest;
  for (const Master via : masters) {
    if (build.diag) {
      refuse(*h, via, stop, kRefusedStop, "stop mode", inst);
      refuse(*h, via, stop | kRetest, kRefusedStop, "stop mode with retest", inst);
    }
    if (build.repair) refuse(*h, via, retest, kRefusedRetest, "retest", inst);
    if (build.rom) {
      refuse(*h, via, rom, kRefusedRom, "ROM run", inst);
      refuse(*h, via, rom | kStopEn | kRetest, kRefusedRom, "ROM run in stop mode with retest", inst);
    } else {
      // The build refuses a ROM run ahead of the transparent causes, so START_ERR keeps its value
      const uint32_t kept = read_ok(*h, via, kStartErr);
      check(kept != 0 || (!build.diag && !build.repair), "START_ERR 0 ahead of the ROM run");
      refuse(*h, via, rom | kStopEn | kRetest, kept, "ROM run without the ROM test", inst);
    }
  }

  // Options left out drop their MODE bits, and the START is accepted
  if (!build.diag) {
    fill(*h, inst, 0x5A5B);
    accept(*h, stop, sel, "stop mode without diagnostics");
  }
  if (!build.repair) {
    fill(*h, inst, 0x5A5C);
    accept(*h, retest, sel, "retest without repair");
  }

  // A START while busy is refused and START_ERR keeps the 0 of the accepted one
  fill(*h, inst, 0x5A5D);
  write_ok(*h, kMode, kTransMarch);
  check(!h->start(spec_for(kTransMarch, sel)), "START refused");
  h->clock(20);
  check(h->busy(), "run not busy");
  for (const Master via : masters) {
    check(refused(h->reg(via, true, kCtrl, kStart)), "START while busy via %s not refused", master_name(via));
    check(read_ok(*h, via, kStartErr) == 0, "START_ERR changed by a START while busy");
  }
  check(wait_run_end(*h, 2 * trans_bound(*h, sel, 0xFFFF, kTransMarchProgram)), "run did not end");
  check((read_ok(*h, kStatus) & kStRunBits) == (kStReady | kStDone), "run after refusals while busy: STATUS 0x%08x",
        read_ok(*h, kStatus));
  check_assertions(*h);
}

// RESETS
// Accesses in the first cycles after each reset ends, and resets in mid-run

// Waits until the first write of the test pass has reached the memory
bool wait_test_pass(Harness& h, int inst, uint64_t cycles) {
  return h.run_until([&] { return watch.writes[inst] > 16; }, cycles);
}

// APB reads posted right after the release of a core reset pin
std::vector<uint32_t> first_reads(Harness& h, const std::function<void(bool)>& pin,
                                  const std::vector<uint32_t>& addrs, const char* label) {
  pin(false);
  h.clock(5);
  pin(true);
  std::vector<size_t> posted;
  for (const uint32_t addr : addrs) posted.push_back(h.apb().post(apb_transfer(false, addr)));
  check(h.run_until([&] { return h.apb().results()[posted.back()].done; }, 2000), "%s: reads after the reset stuck",
        label);
  std::vector<uint32_t> values;
  for (const size_t k : posted) {
    const ApbBfm::Transfer& t = h.apb().results()[k];
    check(t.done && !t.slverr, "%s: read of 0x%03x after the reset answered with an error", label, t.addr);
    values.push_back(t.rdata);
  }
  return values;
}

void test_resets() {
  auto h = trans_harness(801, case_bound(0));
  const int inst = 3;
  const int other = 2;
  const uint32_t sel = 1u << inst;
  const uint64_t run_cycles = 2 * trans_bound(*h, sel, 0xFFFF, kTransMarchProgram);
  arm(*h, case_bound(10 * run_cycles));
  const std::vector<uint32_t> words = {kStartErr, sig_pred(inst, 0), sig_test(inst, 0), tstate(inst), tstate(other)};
  const uint32_t stop = kTransMarch | kStopEn;

  // Results of a run and a refused START to look for after each reset
  auto prepare = [&](uint64_t seed) {
    fill(*h, inst, seed);
    accept(*h, kTransMarch, sel, "run ahead of a reset", kContentLost);
    write_ok(*h, kMode, stop);
    check(refused(h->reg(true, kCtrl, kStart)), "START in stop mode not refused");
    check(read_ok(*h, kStartErr) == kRefusedStop, "START_ERR not 0xA");
  };
  auto start_run = [&](uint64_t seed) {
    fill(*h, inst, seed);
    write_ok(*h, kByteMask, kAllBytes);
    watch.arm(*h);
    check(!h->start(spec_for(kTransMarch, sel)), "START refused");
  };

  // i_rst_n in the test pass marks the content lost, and the run is gone
  start_run(0x8001);
  check(wait_test_pass(*h, inst, run_cycles), "no write of the test pass");
  std::vector<uint32_t> seen = first_reads(*h, [&](bool level) { h->set_rst_n(level); }, words, "i_rst_n in the test pass");
  watch.armed = false;
  check(seen[0] == 0 && seen[1] == kSigSeed && seen[2] == kSigSeed,
        "i_rst_n in the test pass: START_ERR 0x%x, signatures 0x%08x 0x%08x", seen[0], seen[1], seen[2]);
  check(seen[3] == kContentLost && seen[4] == 0, "i_rst_n in the test pass: TSTATE[%d] 0x%x, TSTATE[%d] 0x%x", inst,
        seen[3], other, seen[4]);
  check(!h->busy() && (read_ok(*h, kStatus) & kStRunBits) == kStReady, "i_rst_n in the test pass: STATUS 0x%08x",
        read_ok(*h, kStatus));

  // i_rst_n outside a run keeps TSTATE and seeds the signatures
  prepare(0x8002);
  seen = first_reads(*h, [&](bool level) { h->set_rst_n(level); }, words, "i_rst_n after a run");
  check(seen[0] == 0 && seen[1] == kSigSeed && seen[2] == kSigSeed && seen[3] == kContentLost,
        "i_rst_n after a run: START_ERR 0x%x, signatures 0x%08x 0x%08x, TSTATE 0x%x", seen[0], seen[1], seen[2],
        seen[3]);

  // TRST changes none of them, in a run or after it
  prepare(0x8003);
  const uint32_t signature = read_ok(*h, sig_pred(inst, 0));
  h->set_trst_n(false);
  h->clock(30);
  h->set_trst_n(true);
  h->tap().reset_tms();
  const std::vector<uint32_t> expected = {kRefusedStop, signature, signature, kContentLost, 0};
  for (size_t k = 0; k < words.size(); ++k) {
    const RegResult read = h->tap().reg_access(false, words[k], 0);
    check(read.ok() && read.rdata == expected[k], "TRST: 0x%03x through the TAP reads 0x%x (ok %d), expected 0x%x",
          words[k], read.rdata, read.ok(), expected[k]);
  }
  start_run(0x8004);
  const Content start = content(*h, inst);
  check(wait_test_pass(*h, inst, run_cycles), "no write of the test pass");
  h->set_trst_n(false);
  h->clock(30);
  h->set_trst_n(true);
  check(wait_run_end(*h, run_cycles), "run with TRST did not end");
  watch.armed = false;
  h->tap().reset_tms();
  check((read_ok(*h, kStatus) & kStRunBits) == (kStReady | kStDone), "run with TRST: STATUS 0x%08x",
        read_ok(*h, kStatus));
  compare_content(*h, inst, start, "run with TRST");
  const Lanes want = expected_signature(h->shape(inst), start, kTransMarchProgram);
  check_words(*h, inst, want, want, kContentLost, "run with TRST");

  // i_por_n in the test pass clears TSTATE
  start_run(0x8005);
  check(wait_test_pass(*h, inst, run_cycles), "no write of the test pass");
  seen = first_reads(*h, [&](bool level) { h->set_por_n(level); }, words, "i_por_n in the test pass");
  watch.armed = false;
  check(seen[0] == 0 && seen[1] == kSigSeed && seen[2] == kSigSeed && seen[3] == 0,
        "i_por_n in the test pass: START_ERR 0x%x, signatures 0x%08x 0x%08x, TSTATE 0x%x", seen[0], seen[1],
        seen[2], seen[3]);
  h->wait_repair_load();

  // i_por_n after a run with TSTATE set
  start_run(0x8006);
  check(wait_test_pass(*h, inst, run_cycles), "no write of the test pass");
  h->set_rst_n(false);
  h->clock(5);
  h->set_rst_n(true);
  watch.armed = false;
  h->clock(10);
  check(read_ok(*h, tstate(inst)) == kContentLost, "TSTATE not set by i_rst_n in the test pass");
  prepare(0x8007);
  seen = first_reads(*h, [&](bool level) { h->set_por_n(level); }, words, "i_por_n after a run");
  check(seen[0] == 0 && seen[1] == kSigSeed && seen[2] == kSigSeed && seen[3] == 0,
        "i_por_n after a run: START_ERR 0x%x, signatures 0x%08x 0x%08x, TSTATE 0x%x", seen[0], seen[1], seen[2],
        seen[3]);
  h->wait_repair_load();

  // i_rst_n in the prediction pass leaves TSTATE and the content alone
  start_run(0x8008);
  const Content before = content(*h, inst);
  check(h->run_until([&] { return watch.reads[inst] > 100; }, run_cycles), "no read of the prediction pass");
  check(watch.writes[inst] == 0, "write before the test pass");
  seen = first_reads(*h, [&](bool level) { h->set_rst_n(level); }, words, "i_rst_n in the prediction pass");
  watch.armed = false;
  check(seen[3] == 0, "i_rst_n in the prediction pass: TSTATE 0x%x", seen[3]);
  compare_content(*h, inst, before, "i_rst_n in the prediction pass");

  // TSTATE is write-1-to-clear, also while busy
  start_run(0x8009);
  check(wait_test_pass(*h, inst, run_cycles), "no write of the test pass");
  h->set_rst_n(false);
  h->clock(5);
  h->set_rst_n(true);
  watch.armed = false;
  h->clock(10);
  write_ok(*h, tstate(inst), 0);
  check(read_ok(*h, tstate(inst)) == kContentLost, "TSTATE cleared by a write of 0");
  start_run(0x800A);
  h->clock(200);
  write_ok(*h, tstate(inst), kContentLost);
  check(read_ok(*h, tstate(inst)) == 0, "TSTATE not cleared by a write of 1 while busy");
  check(wait_run_end(*h, run_cycles), "run did not end");
  watch.armed = false;
  check((read_ok(*h, kStatus) & kStRunBits) == (kStReady | kStDone), "run with the TSTATE clear: STATUS 0x%08x",
        read_ok(*h, kStatus));
  check_assertions(*h);
}

// BUILDS WITHOUT THE OPTION

void test_option_off() {
  auto h = trans_harness(811, case_bound(0));
  write_ok(*h, kMode, kTransMarch);
  const uint32_t mode = read_ok(*h, kMode);
  check((mode & kTransparent) == 0, "MODE 0x%08x, transparent reads 1", mode);
  check((read_ok(*h, kBuild) & (1u << 20)) == 0, "BUILD.HAS_TRANSPARENT set");
  check(read_ok(*h, kStartErr) == 0, "START_ERR not 0");
  const std::vector<Master> masters = build.apb ? std::vector<Master>{Master::kApb, Master::kTap}
                                                : std::vector<Master>{Master::kTap};
  for (const Master via : masters) {
    for (const uint32_t addr : {sig_pred(0, 0), sig_test(0, 0), tstate(0), tstate(7), 0x3FFu}) {
      expect_read_refused(*h, via, addr);
    }
    expect_write_refused(*h, via, tstate(0), kContentLost, "to TSTATE");
  }

  // The transparent bit is dropped, so START runs the entries of algorithm 4 as a normal run
  const uint32_t inst = static_cast<uint32_t>(by_depth(*h)[0]);
  write_ok(*h, kInstSel, 1u << inst);
  write_ok(*h, kMode, kTransMarch);
  const RegResult answer = h->reg(true, kCtrl, kStart);
  check(answer.ok(), "START with the transparent bit refused (%s)", response_text(answer).c_str());
  check(read_ok(*h, kStartErr) == 0, "START_ERR not 0 after START");
  check(wait_run_end(*h, case_bound(march_cm_bound(*h, 1u << inst))), "run did not end");
  check((read_ok(*h, kStatus) & kStError) == 0, "run ended with an error");
  check_assertions(*h);
}

}  // namespace

// SUITE

int main(int argc, char** argv) {
  Arguments arguments(argc, argv);
  build = build_named(arguments.option("--build", "default"));
  std::printf("build %s\n", build.name.c_str());
  std::vector<Case> cases;
  if (!build.transparent) {
    cases = {{"trans_option_off", test_option_off}};
  } else {
    cases = {{"trans_march_groups", test_march_groups},
             {"trans_loaded_program", test_loaded_program},
             {"trans_start_refusals", test_start_refusals}};
  }
  const std::vector<CaseGroup> groups = {
      {"default",
       {{"trans_march_groups", test_march_groups},
        {"trans_loaded_program", test_loaded_program},
        {"trans_cycle_budget", test_cycle_budget},
        {"trans_rule_errors", test_rule_errors},
        {"trans_tr1_rule_8", test_tr1},
        {"trans_tr2_step_budget", test_tr2},
        {"trans_tr4_address_decoder", test_tr4},
        {"trans_tr5_byte_mask", test_tr5},
        {"trans_ecc_correction", test_ecc_correction},
        {"trans_start_refusals", test_start_refusals},
        {"trans_resets", test_resets}}},
  };
  return run_selected(arguments.names(), cases, groups);
}

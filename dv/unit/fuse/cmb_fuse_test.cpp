#include <verilated.h>

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vcmb_fuse_tb.h"
#include "cmb_fuse_image.h"
#include "cmb_regs.h"

using namespace cmb;

namespace {

// RESULTS
int passed = 0;
int failed = 0;
std::string current_case;
int case_failures = 0;

void record_failure(const char* format, va_list args) {
  char text[512];
  std::vsnprintf(text, sizeof(text), format, args);
  if (case_failures < 8) std::printf("  %s: %s\n", current_case.c_str(), text);
  case_failures++;
}

void fail(const char* format, ...) {
  va_list args;
  va_start(args, format);
  record_failure(format, args);
  va_end(args);
}

void expect(bool ok, const char* format, ...) {
  if (ok) return;
  va_list args;
  va_start(args, format);
  record_failure(format, args);
  va_end(args);
}

void begin_case(const std::string& name) {
  current_case = name;
  case_failures = 0;
}

void end_case() {
  if (case_failures == 0) {
    passed++;
    std::printf("PASS %s\n", current_case.c_str());
  } else {
    failed++;
    std::printf("FAIL %s  %d checks failed\n", current_case.c_str(), case_failures);
  }
}

// REPAIR WORDS
constexpr int kRepairBits = 94;

RepairWord word_from_wide(const uint32_t* wide) {
  Bits bits;
  bits.w[0] = uint64_t(wide[0]) | (uint64_t(wide[1]) << 32);
  bits.w[1] = wide[2] & 0x3FFFFFFFu;
  return RepairWord::from_packed(bits);
}

void word_to_wide(const RepairWord& word, uint32_t* wide) {
  const Bits bits = word.packed();
  wide[0] = static_cast<uint32_t>(bits.w[0]);
  wide[1] = static_cast<uint32_t>(bits.w[0] >> 32);
  wide[2] = static_cast<uint32_t>(bits.w[1]) & 0x3FFFFFFFu;
}

// The word as a segment of the instance holds it: fields of absent spares are 0
RepairWord restrict_to(const RepairWord& word, const fuse::InstSpares& spares) {
  RepairWord kept;
  for (uint32_t k = 0; k < spares.rows; ++k) {
    kept.rows[k].en = word.rows[k].en;
    kept.rows[k].addr = word.rows[k].addr & 0x3FFFF;
  }
  for (uint32_t k = 0; k < spares.cols; ++k) {
    kept.cols[k].en = word.cols[k].en;
    kept.cols[k].bit = word.cols[k].bit & 0xFF;
  }
  return kept;
}

std::string text_of(const RepairWord& word) { return word.packed().hex(kRepairBits); }

// FUSE MACRO
// Word read while the strobe is high, one bit blown per pulse. A stuck bit
// never blows.
struct FuseMacro {
  fuse::Array array{};
  std::set<std::pair<uint32_t, uint32_t>> stuck;
  bool sense_r = false;
  bool pgm_r = false;
  std::vector<uint32_t> reads;  // word of every strobe, in order
  uint64_t pulses = 0;
  uint64_t last_op = 0;  // cycle in which the last strobe or pulse started

  void edge(uint32_t addr, bool sense, bool pgm, uint32_t bit, uint64_t cycle) {
    if ((sense && !sense_r) || (pgm && !pgm_r)) last_op = cycle;
    if (sense && !sense_r) reads.push_back(addr);
    if (pgm && !pgm_r) {
      pulses++;
      if (!stuck.count({addr, bit})) array[addr] |= uint64_t(1) << bit;
    }
    sense_r = sense;
    pgm_r = pgm;
  }
};

// CHAIN
// Behavioral chain controller: segments by instance, a rotation position in
// shifts, and the answer times of the chain controller (a target answers 3
// cycles after its last shift is issued, or 2 cycles after the go when it has
// already passed). Extra random delay can be added. Every step the fuse
// controller takes is checked against the order rules of the interface.
struct ChainOut {
  bool clear, capture, update, open, go, close, subst, sense, pgm;
  uint32_t target;
  RepairWord word;
};

struct Chain {
  std::vector<fuse::InstSpares> spares;
  std::vector<uint32_t> stop;  // shifts after which a segment has passed the controller
  uint32_t length = 0;
  std::vector<RepairWord> segments;
  std::vector<RepairWord> applied;
  std::vector<RepairWord> source;  // words taken by a capture
  bool valid = false;
  bool expect_subst = true;
  uint32_t jitter = 0;
  std::mt19937_64 random{7};

  // rotation
  bool open = false;
  bool moving = false;
  bool closing = false;
  bool went = false;
  uint32_t target = 0;
  uint32_t position = 0;
  uint64_t due = 0;
  uint64_t last_step = 0;
  bool any_step = false;

  // to the fuse controller in the next cycle
  bool at = false;
  bool closed = false;
  RepairWord at_word;
  bool busy = false;

  // record of the current command
  uint32_t clears = 0;
  uint32_t captures = 0;
  uint32_t updates = 0;
  uint32_t opens = 0;
  uint32_t closes = 0;
  std::vector<uint32_t> targets;
  std::vector<uint64_t> step_cycles;  // clear, update, open, close cycles of the command
  std::vector<char> step_kinds;
  uint64_t wait_cycles = 0;  // cycles with a go or close outstanding
  uint64_t update_cycle = 0;
  std::vector<std::string> errors;

  void configure(const std::vector<fuse::InstSpares>& build) {
    spares = build;
    stop.clear();
    length = 0;
    for (const auto& item : spares) {
      length += 19 * item.rows + 9 * item.cols;
      stop.push_back(length);
    }
    segments.assign(spares.size(), RepairWord());
    applied.assign(spares.size(), RepairWord());
    source.assign(spares.size(), RepairWord());
  }

  void core_reset() {
    segments.assign(spares.size(), RepairWord());
    valid = false;
    open = moving = closing = went = false;
    at = closed = busy = false;
    any_step = false;
  }

  void forget() {
    clears = captures = updates = opens = closes = 0;
    targets.clear();
    step_cycles.clear();
    step_kinds.clear();
    wait_cycles = 0;
    errors.clear();
  }

  void error(const std::string& text, uint64_t cycle) {
    if (errors.size() < 8) errors.push_back(text + " in cycle " + std::to_string(cycle));
  }

  void step(char kind, uint64_t cycle) {
    step_cycles.push_back(cycle);
    step_kinds.push_back(kind);
    last_step = cycle;
    any_step = true;
  }

  // Called with the outputs of cycle c, computes the inputs of cycle c + 1.
  void edge(const ChainOut& o, uint64_t c) {
    at = false;
    closed = false;
    if (moving) wait_cycles++;

    const int pulses = o.clear + o.capture + o.update + o.open + o.go + o.close;
    if (pulses > 1) error("two chain steps at once", c);
    if (moving && (o.sense || o.pgm)) error("fuse macro used while the chain rotates", c);
    if ((o.clear || o.capture || o.update) && open) {
      error("clear, capture or update in a rotation", c);
    }

    if (o.clear) {
      clears++;
      segments.assign(spares.size(), RepairWord());
      valid = false;
      step('c', c);
    }
    if (o.capture) {
      captures++;
      for (size_t i = 0; i < spares.size(); ++i) segments[i] = restrict_to(source[i], spares[i]);
      valid = true;
      step('p', c);
    }
    if (o.update) {
      updates++;
      applied = segments;
      valid = true;
      update_cycle = c;
      step('u', c);
    }
    if (o.open) {
      if (open) error("open in a rotation", c);
      opens++;
      open = true;
      closing = false;
      went = false;
      position = 0;
      step('o', c);
    }
    if (o.go) {
      if (!open || moving || closing) error("go outside a paused rotation", c);
      if (o.target >= spares.size()) {
        error("go past the last instance", c);
      } else {
        if (went && o.target <= target) error("targets not ascending", c);
        if (o.subst != expect_subst) error("go of the wrong kind", c);
        targets.push_back(o.target);
        went = true;
        target = o.target;
        const uint32_t shifts = stop[target] > position ? stop[target] - position : 0;
        position = std::max(position, stop[target]);
        if (o.subst) segments[target] = restrict_to(o.word, spares[target]);
        at_word = segments[target];
        due = c + (shifts == 0 ? 2 : shifts + 3) + extra();
        moving = true;
      }
    }
    if (o.close) {
      if (!open || moving || closing) error("close outside a paused rotation", c);
      closes++;
      closing = true;
      const uint32_t shifts = length + 1 - position;
      position = length + 1;
      due = c + shifts + 3 + extra();
      moving = true;
      step('x', c);
    }

    if (moving && due == c + 1) {
      moving = false;
      if (closing) {
        closed = true;
        open = false;
        closing = false;
      } else {
        at = true;
      }
    }
    busy = open || moving || (any_step && c + 1 - last_step <= 3);
  }

  uint64_t extra() { return jitter == 0 ? 0 : random() % (jitter + 1); }
};

// BENCH
class Bench {
 public:
  std::unique_ptr<Vcmb_fuse_tb> top;
  FuseMacro macro;
  Chain chain;
  std::vector<fuse::InstSpares> spares;
  uint64_t cycle = 0;
  uint32_t sense = 8;
  uint32_t retry = 0x0303;
  uint64_t irq_cycle = 0;
  bool irq_seen = false;
  std::vector<uint64_t> pulse_cycles;  // program pulses of the current command
  std::vector<uint32_t> pulse_words;

  explicit Bench(VerilatedContext* context) : top(std::make_unique<Vcmb_fuse_tb>(context)) {
    top->i_clk = 0;
    top->i_rst_n = 0;
    top->i_por_n = 0;
    top->i_reg_valid = 0;
    top->i_run_busy = 0;
    top->i_chain_busy = 0;
    top->i_ra_valid = 1;
    top->i_chain_update = 0;
    top->i_fuse_at = 0;
    top->i_fuse_closed = 0;
    top->i_prog_qualify = 0;
    top->eval();
    for (uint32_t i = 0; i < top->o_num_inst; ++i) {
      const uint32_t rows = (get(top->o_spare_rows, 3 * i) & 7);
      const uint32_t cols = (get(top->o_spare_cols, 2 * i) & 3);
      spares.push_back({rows, cols});
    }
    chain.configure(spares);
  }

  static uint32_t get(const VlWide<3>& wide, uint32_t lsb) {
    const uint64_t low = wide[lsb / 32];
    const uint64_t high = (lsb / 32 + 1 < 3) ? wide[lsb / 32 + 1] : 0;
    return static_cast<uint32_t>(((high << 32) | low) >> (lsb % 32));
  }
  static uint32_t get(uint64_t value, uint32_t lsb) { return static_cast<uint32_t>(value >> lsb); }

  uint32_t num_inst() const { return static_cast<uint32_t>(spares.size()); }

  void settle() {
    top->i_clk = 0;
    top->eval();
    top->i_fuse_rdata = top->o_fuse_sense ? macro.array[top->o_fuse_addr] : 0;
    top->eval();
  }

  void tick() {
    settle();
    ChainOut o{};
    o.clear = top->o_fuse_clear;
    o.capture = top->o_fuse_capture;
    o.update = top->o_fuse_update;
    o.open = top->o_fuse_open;
    o.go = top->o_fuse_go;
    o.close = top->o_fuse_close;
    o.subst = top->o_fuse_subst;
    o.sense = top->o_fuse_sense;
    o.pgm = top->o_fuse_pgm;
    o.target = top->o_fuse_target;
    const uint32_t go_word[3] = {top->o_fuse_word[0], top->o_fuse_word[1], top->o_fuse_word[2]};
    o.word = word_from_wide(go_word);
    if (top->o_irq) {
      irq_seen = true;
      irq_cycle = cycle;
    }
    if (top->o_fuse_pgm && !macro.pgm_r) {
      pulse_cycles.push_back(cycle);
      pulse_words.push_back(top->o_fuse_addr);
    }
    const uint32_t addr = top->o_fuse_addr;
    const bool sense_now = top->o_fuse_sense;
    const bool pgm_now = top->o_fuse_pgm;
    const uint32_t bit = top->o_fuse_bit;

    top->i_clk = 1;
    top->eval();

    macro.edge(addr, sense_now, pgm_now, bit, cycle);
    if (top->i_rst_n) chain.edge(o, cycle);
    cycle++;
    top->i_fuse_at = chain.at;
    top->i_fuse_closed = chain.closed;
    top->i_chain_busy = chain.busy;
    // The collected word is valid only with the at pulse.
    uint32_t wide[3];
    word_to_wide(chain.at_word, wide);
    for (int k = 0; k < 3; ++k) {
      top->i_fuse_word[k] = chain.at ? wide[k] : static_cast<uint32_t>(chain.random());
    }
  }

  void clock(uint64_t cycles) {
    for (uint64_t k = 0; k < cycles; ++k) tick();
  }

  struct Access {
    bool hit;
    bool err;
    uint32_t rdata;
  };

  // The request is a one-cycle pulse. The controller registers it, performs
  // it in the next cycle and answers from a register one cycle later.
  Access access(bool write, uint32_t addr, uint32_t data) {
    top->i_reg_valid = 1;
    top->i_reg_write = write;
    top->i_reg_addr = addr;
    top->i_reg_wdata = data;
    tick();
    top->i_reg_valid = 0;
    settle();
    expect(!top->o_reg_hit, "register response one cycle after the request");
    tick();
    settle();
    Access result{static_cast<bool>(top->o_reg_hit), static_cast<bool>(top->o_reg_err),
                  top->o_reg_rdata};
    return result;
  }

  uint32_t rd(uint32_t addr) { return access(false, addr, 0).rdata; }
  bool wr(uint32_t addr, uint32_t data) {
    const Access result = access(true, addr, data);
    return result.hit && !result.err;
  }

  void core_reset(uint32_t cycles = 4) {
    top->i_rst_n = 0;
    chain.core_reset();
    clock(cycles);
    top->i_rst_n = 1;
  }

  // Power-on reset of the given length with the macro holding the given
  // array. Returns when the reset ends and the power-on load begins.
  void start_power_on(const fuse::Array& array, uint64_t cycles) {
    macro.array = array;
    top->i_por_n = 0;
    top->i_rst_n = 0;
    chain.core_reset();
    clock(cycles);
    top->i_por_n = 1;
    top->i_rst_n = 1;
    sense = 8;
    retry = 0x0303;
    begin_command(true);
  }

  // Power-on of the whole block, so the wrappers hold no repair. Returns once
  // the power-on load has ended.
  void power_on(const fuse::Array& array) {
    chain.applied.assign(spares.size(), RepairWord());
    start_power_on(array, 4);
    wait_irq();
  }

  void begin_command(bool load) {
    chain.forget();
    chain.expect_subst = load;
    macro.reads.clear();
    pulse_cycles.clear();
    pulse_words.clear();
    irq_seen = false;
  }

  bool wait_irq(uint64_t limit = 4000000) {
    const uint64_t end = cycle + limit;
    while (!irq_seen && cycle < end) tick();
    expect(irq_seen, "no interrupt within %llu cycles", static_cast<unsigned long long>(limit));
    tick();
    return irq_seen;
  }

  void timing(uint32_t sense_cycles, uint32_t pulse_cycles_value, uint32_t retry_value) {
    wr(CMB_REG_FUSE_SENSE, sense_cycles);
    wr(CMB_REG_FUSE_PULSE, pulse_cycles_value);
    wr(CMB_REG_FUSE_RETRY, retry_value);
    sense = sense_cycles == 0 ? 1 : sense_cycles;
    retry = retry_value;
  }

  // Fuse command, false when refused
  bool command(uint32_t bits) {
    begin_command(bits == CMB_FUSE_CMD_LOAD);
    if (!wr(CMB_REG_FUSE_CMD, bits)) return false;
    wait_irq();
    return true;
  }

  uint32_t status() { return rd(CMB_REG_FUSE_STATUS); }

  uint32_t result() {
    return (status() & CMB_FUSE_STATUS_RESULT_MASK) >> CMB_FUSE_STATUS_RESULT_SHIFT;
  }

  // Every step of the chain in order and closed rotations
  void check_chain(const char* label) {
    for (const std::string& text : chain.errors) fail("%s: chain: %s", label, text.c_str());
    expect(chain.opens == chain.closes, "%s: %u rotations opened, %u closed", label, chain.opens,
           chain.closes);
    expect(!chain.open && !chain.moving, "%s: rotation still open at the end", label);
  }

  // Attempts start at a clear and end at the next clear, the update or the
  // interrupt. Each must stay within the specification's bound.
  void check_attempt_bound(const char* label, bool final_clear) {
    const auto& kinds = chain.step_kinds;
    const auto& cycles = chain.step_cycles;
    std::vector<size_t> starts;
    for (size_t k = 0; k < kinds.size(); ++k) {
      if (kinds[k] == 'c') starts.push_back(k);
    }
    if (final_clear && !starts.empty()) starts.pop_back();
    for (size_t n = 0; n < starts.size(); ++n) {
      uint32_t streamed = 0;
      uint64_t end = irq_cycle;
      for (size_t k = starts[n] + 1; k < kinds.size(); ++k) {
        if (kinds[k] == 'o') streamed++;
        if (kinds[k] == 'c' || kinds[k] == 'u') {
          end = cycles[k];
          break;
        }
      }
      const uint64_t bound =
          256 * (uint64_t(sense) + 3) + 4 + uint64_t(streamed) * (chain.length + 16);
      const uint64_t took = end - cycles[starts[n]];
      expect(took <= bound, "%s: attempt %zu took %llu cycles, bound %llu", label, n + 1,
             static_cast<unsigned long long>(took), static_cast<unsigned long long>(bound));
      attempt_log.push_back({took, streamed});
    }
  }

  struct AttemptTime {
    uint64_t cycles;
    uint32_t streamed;
  };
  std::vector<AttemptTime> attempt_log;

  // Outcome of a load that has just ended against the model
  void check_load(const fuse::LoadResult& model, const std::vector<RepairWord>& before,
                  const char* label) {
    check_chain(label);
    const uint32_t st = status();
    const bool corrupt = model.corrupt();
    const bool good = model.image == fuse::LoadResult::Class::kGood;
    const bool blank = model.image == fuse::LoadResult::Class::kBlank;
    expect(!(st & CMB_FUSE_STATUS_BUSY), "%s: still busy", label);
    expect(((st & CMB_FUSE_STATUS_BLANK) != 0) == blank &&
               ((st & CMB_FUSE_STATUS_CORRUPT) != 0) == corrupt &&
               ((st & CMB_FUSE_STATUS_APPLIED) != 0) == good,
           "%s: FUSE_STATUS 0x%04x, model %s (%s)", label, st,
           corrupt ? "corrupt" : (good ? "good" : "blank"), model.reason.c_str());
    expect(((st & CMB_FUSE_STATUS_INTERRUPTED) != 0) == model.interrupted &&
               ((st & CMB_FUSE_STATUS_VOID) != 0) == model.void_word,
           "%s: FUSE_STATUS 0x%04x, interrupted %d and void %d expected", label, st,
           model.interrupted, model.void_word);
    const uint32_t attempts = corrupt ? (retry & 0xF) + 1 : 1;
    const uint32_t attempts_read = std::min<uint32_t>(attempts, 15);  // field saturates
    expect(((st & CMB_FUSE_STATUS_ATTEMPTS_MASK) >> CMB_FUSE_STATUS_ATTEMPTS_SHIFT) ==
               attempts_read,
           "%s: FUSE_STATUS 0x%04x, %u attempts expected", label, st, attempts_read);
    const uint32_t image = rd(CMB_REG_FUSE_IMAGE);
    if (!corrupt) {
      expect(image == model.fuse_image_reg(), "%s: FUSE_IMAGE 0x%08x, model 0x%08x", label, image,
             model.fuse_image_reg());
    } else {
      expect((image >> 16) == 0, "%s: FUSE_IMAGE 0x%08x counts a corrupt image", label, image);
    }

    // One update for a good image, none otherwise, and a clear at every
    // attempt start plus one after a corrupt last attempt
    expect(chain.updates == (good ? 1u : 0u), "%s: %u updates", label, chain.updates);
    expect(chain.clears == attempts + (corrupt ? 1u : 0u), "%s: %u clears for %u attempts", label,
           chain.clears, attempts);
    expect(chain.valid == good, "%s: chain valid %d", label, chain.valid);
    if (!chain.step_kinds.empty()) {
      expect(chain.step_kinds.front() == 'c', "%s: the load did not start with a clear", label);
    }
    if (corrupt && !chain.step_kinds.empty()) {
      expect(chain.step_kinds.back() == 'c', "%s: a corrupt load did not end with a clear", label);
    }
    // The wrappers take the update 4 cycles after its pulse.
    if (good) {
      expect(irq_cycle >= chain.update_cycle + 5, "%s: load ended %llu cycles after the update",
             label, static_cast<unsigned long long>(irq_cycle - chain.update_cycle));
    }

    const std::vector<RepairWord>& want = good ? model.applied : before;
    for (uint32_t i = 0; i < num_inst(); ++i) {
      const RepairWord expected = good ? restrict_to(want[i], spares[i]) : want[i];
      expect(chain.applied[i] == expected, "%s: instance %u applied %s, expected %s", label, i,
             text_of(chain.applied[i]).c_str(), text_of(expected).c_str());
    }
    expect(static_cast<bool>(top->o_repair_valid) || corrupt, "%s: o_repair_valid low", label);

    // Every word is sensed at most once per attempt, and the body of an
    // interrupted segment never
    std::vector<uint32_t> counts(256, 0);
    for (const uint32_t word : macro.reads) counts[word]++;
    for (uint32_t w = 0; w < 256; ++w) {
      if (counts[w] > attempts) {
        fail("%s: word %u sensed %u times in %u attempts", label, w, counts[w], attempts);
        break;
      }
    }
    // Below its last word the model's walk leaves out only the bodies of
    // interrupted segments. A corrupt walk stops early, so later words are free.
    std::vector<bool> walked(fuse::kWords, false);
    uint32_t reach = 0;
    for (const uint32_t word : model.read) {
      walked[word] = true;
      reach = std::max(reach, word + 1);
    }
    for (uint32_t w = 0; w < reach; ++w) {
      if (!walked[w] && counts[w] != 0) {
        fail("%s: word %u of an interrupted segment sensed", label, w);
        break;
      }
    }
    check_attempt_bound(label, corrupt);
  }

  // LOAD command against the model
  fuse::LoadResult load(const fuse::Array& array, const char* label) {
    macro.array = array;
    const std::vector<RepairWord> before = chain.applied;
    const fuse::LoadResult model = fuse::load(array, spares);
    const bool accepted = command(CMB_FUSE_CMD_LOAD);
    expect(accepted, "%s: LOAD refused", label);
    if (accepted) check_load(model, before, label);
    return model;
  }
};

// IMAGES
RepairWord random_word(std::mt19937_64& random, const fuse::InstSpares& spares) {
  RepairWord word;
  for (uint32_t k = 0; k < spares.rows; ++k) {
    word.rows[k].en = random() & 1;
    word.rows[k].addr = random() & 0x3FFFF;
  }
  for (uint32_t k = 0; k < spares.cols; ++k) {
    word.cols[k].en = random() & 1;
    word.cols[k].bit = random() & 0xFF;
  }
  return word;
}

std::vector<fuse::Record> random_records(std::mt19937_64& random,
                                         const std::vector<fuse::InstSpares>& spares,
                                         uint32_t count) {
  std::vector<uint32_t> pick(spares.size());
  for (uint32_t i = 0; i < pick.size(); ++i) pick[i] = i;
  std::shuffle(pick.begin(), pick.end(), random);
  pick.resize(std::min<size_t>(count, pick.size()));
  std::sort(pick.begin(), pick.end());
  std::vector<fuse::Record> records;
  for (const uint32_t inst : pick) records.push_back({inst, random_word(random, spares[inst])});
  return records;
}

// CASES
void case_good_one_segment(Bench& bench, std::mt19937_64& random) {
  begin_case("load_good_one_segment");
  bench.timing(2, 3, 0x0000);
  fuse::Image image;
  image.append(random_records(random, bench.spares, std::min<uint32_t>(5, bench.num_inst())));
  const fuse::LoadResult model = bench.load(image.raw, "one segment");
  expect(model.image == fuse::LoadResult::Class::kGood, "model: image not good");
  expect(bench.chain.opens == 1, "%u rotations for one segment", bench.chain.opens);
  expect(bench.chain.targets.size() == 5 || bench.num_inst() < 5, "%zu records streamed",
         bench.chain.targets.size());
  end_case();
}

void case_every_instance(Bench& bench, std::mt19937_64& random) {
  begin_case("load_every_instance_in_one_segment");
  bench.timing(1, 3, 0x0000);
  fuse::Image image;
  image.append(random_records(random, bench.spares, bench.num_inst()));
  bench.load(image.raw, "every instance");
  expect(bench.chain.targets.size() == bench.num_inst(), "%zu records streamed",
         bench.chain.targets.size());
  end_case();
}

void case_last_record_wins(Bench& bench, std::mt19937_64& random) {
  begin_case("load_last_record_wins");
  bench.timing(3, 3, 0x0000);
  const uint32_t last = bench.num_inst() - 1;
  fuse::Image image;
  image.append({{1, random_word(random, bench.spares[1])},
                 {last, random_word(random, bench.spares[last])}});
  image.append({{0, random_word(random, bench.spares[0])},
                 {last, random_word(random, bench.spares[last])}});
  const fuse::LoadResult model = bench.load(image.raw, "two segments");
  expect(bench.chain.opens == 2, "%u rotations for two segments", bench.chain.opens);
  expect(model.segments == 2, "model: %u segments", model.segments);
  end_case();
}

void case_out_of_order(Bench& bench, std::mt19937_64& random) {
  begin_case("load_out_of_order_corrupt");
  bench.timing(2, 3, 0x0001);
  // A good image first, so that a corrupt load has something to keep
  fuse::Image good;
  good.append(random_records(random, bench.spares, 3));
  bench.load(good.raw, "good image before");

  fuse::Image image;
  image.append({{3, random_word(random, bench.spares[3])},
                 {1, random_word(random, bench.spares[1])}});
  const fuse::LoadResult model = bench.load(image.raw, "descending records");
  expect(model.corrupt(), "model: descending records not corrupt");
  expect(bench.chain.opens == 2, "%u rotations in two attempts", bench.chain.opens);
  expect(bench.chain.targets.size() == 2, "%zu records streamed before the failure",
         bench.chain.targets.size());
  end_case();

  begin_case("load_repeated_instance_corrupt");
  fuse::Image twice;
  twice.append({{2, random_word(random, bench.spares[2])},
                 {2, random_word(random, bench.spares[2])}});
  const fuse::LoadResult repeated = bench.load(twice.raw, "repeated instance");
  expect(repeated.corrupt(), "model: repeated instance not corrupt");
  end_case();

  begin_case("load_order_across_segments");
  fuse::Image across;
  across.append({{4, random_word(random, bench.spares[4])}});
  across.append({{2, random_word(random, bench.spares[2])}});
  const fuse::LoadResult ordered = bench.load(across.raw, "descending across segments");
  expect(!ordered.corrupt(), "model: order across segments is free");
  end_case();
}

// A check that fails inside a streamed segment still completes its rotation.
void case_failure_mid_segment(Bench& bench, std::mt19937_64& random) {
  struct Variant {
    const char* name;
    uint32_t word;  // offset in the segment
    int kind;       // 0 uncorrectable, 1 CRC, 2 instance past the build, 3 missing spare
  };
  const Variant variants[] = {{"load_uncorrectable_record_word", 6, 0},
                              {"load_crc_mismatch", 0, 1},
                              {"load_instance_past_build", 5, 2},
                              {"load_missing_spare", 0, 3}};
  for (const Variant& variant : variants) {
    begin_case(variant.name);
    bench.timing(2, 3, 0x0002);
    std::vector<fuse::Record> records = random_records(random, bench.spares, 3);
    fuse::Image image;
    uint32_t spare_less = bench.num_inst();
    for (uint32_t i = 0; i < bench.num_inst(); ++i) {
      if (bench.spares[i].rows < 4) spare_less = i;
    }
    if (variant.kind == 2) records[1].inst = bench.num_inst() + 1;
    if (variant.kind == 3 && spare_less < bench.num_inst()) {
      records = {{spare_less, RepairWord()}};
      records[0].repair.rows[3].en = true;
    }
    image.append(records);
    const uint32_t length = fuse::segment_length(records.size());
    if (variant.kind == 0) image.raw[variant.word] ^= 0x3;
    if (variant.kind == 1) {
      image.raw[length - 2] = fuse::encode(fuse::decode(image.raw[length - 2]).data ^ 1);
    }
    const fuse::LoadResult model = bench.load(image.raw, variant.name);
    expect(model.corrupt(), "model: image not corrupt");
    expect(bench.chain.opens == 3, "%u rotations in three attempts", bench.chain.opens);
    end_case();
  }
}

void case_blank_and_interrupted(Bench& bench, std::mt19937_64& random) {
  begin_case("load_blank");
  bench.timing(4, 3, 0x0003);
  fuse::Image good;
  good.append(random_records(random, bench.spares, 2));
  bench.load(good.raw, "good image before");
  fuse::Array blank{};
  const fuse::LoadResult model = bench.load(blank, "blank");
  expect(model.image == fuse::LoadResult::Class::kBlank, "model: not blank");
  expect(bench.chain.opens == 0, "%u rotations for a blank array", bench.chain.opens);
  end_case();

  // A partly burnt commit word makes the image corrupt, so its segment is
  // not streamed.
  begin_case("load_partial_commit_not_streamed");
  fuse::Image half;
  half.append(random_records(random, bench.spares, 2));
  const uint32_t commit = fuse::segment_length(2) - 1;
  half.raw[commit] &= ~uint64_t(0xF0F0);
  const fuse::LoadResult partial = bench.load(half.raw, "partial commit");
  expect(partial.corrupt(), "model: partial commit word not corrupt");
  expect(bench.chain.opens == 0, "%u rotations for a partly committed segment", bench.chain.opens);
  end_case();

  begin_case("load_interrupted_segment_not_streamed");
  fuse::Image image;
  image.append(random_records(random, bench.spares, 2));
  image.append_interrupted(random_records(random, bench.spares, 3), 9);
  image.append(random_records(random, bench.spares, 1));
  const fuse::LoadResult cut = bench.load(image.raw, "interrupted");
  expect(cut.interrupted && !cut.corrupt(), "model: not interrupted");
  expect(bench.chain.opens == 2, "%u rotations for two committed segments", bench.chain.opens);
  end_case();
}

// Sixteen attempts read back as 15
void case_attempts_saturate(Bench& bench, std::mt19937_64& random) {
  begin_case("load_attempts_saturate");
  bench.timing(1, 3, 0x000F);
  fuse::Image image;
  image.append({{3, random_word(random, bench.spares[3])},
                 {1, random_word(random, bench.spares[1])}});
  const fuse::LoadResult model = bench.load(image.raw, "sixteen attempts");
  expect(model.corrupt(), "model: descending records not corrupt");
  expect(bench.chain.opens == 16, "%u rotations in sixteen attempts", bench.chain.opens);
  end_case();
}

void case_power_on(Bench& bench, std::mt19937_64& random) {
  begin_case("power_on_load");
  fuse::Image image;
  image.append(random_records(random, bench.spares, 4));
  image.append(random_records(random, bench.spares, 2));
  const std::vector<RepairWord> before(bench.num_inst());
  const fuse::LoadResult model = fuse::load(image.raw, bench.spares);
  bench.power_on(image.raw);
  bench.check_load(model, before, "power-on");
  end_case();

  // A core reset in a paused rotation restarts the load from the pending flag.
  begin_case("core_reset_in_rotation");
  bench.start_power_on(image.raw, 3);
  const auto paused = [&] {
    return bench.chain.open && !bench.chain.moving && bench.chain.targets.size() == 2;
  };
  const uint64_t limit = bench.cycle + 100000;
  while (!paused() && bench.cycle < limit) bench.tick();
  expect(paused(), "no pause after the second record within 100000 cycles");
  bench.clock(5);
  bench.core_reset(3);
  bench.begin_command(true);
  bench.wait_irq();
  bench.check_load(model, before, "reset in rotation");
  end_case();
}

void case_random_loads(Bench& bench, std::mt19937_64& random, int count) {
  begin_case("load_random_images");
  for (int n = 0; n < count; ++n) {
    bench.chain.jitter = (n % 3 == 2) ? 6 : 0;
    bench.timing(1 + random() % 4, 3, random() % 3);
    fuse::Image image;
    const int segments = random() % 4;
    bool done = false;
    for (int s = 0; s < segments && !done; ++s) {
      const uint32_t records = 1 + random() % std::min<uint32_t>(bench.num_inst(), 10);
      std::vector<fuse::Record> list = random_records(random, bench.spares, records);
      if (random() % 6 == 0 && list.size() > 1) std::swap(list[0], list[1]);
      if (image.end + fuse::segment_length(list.size()) + 1 > fuse::kWords) break;
      switch (random() % 6) {
        case 0:
          image.append_interrupted(list, 1 + random() % (fuse::segment_length(list.size()) - 1));
          break;
        case 1:
          image.append_void();
          image.append(list);
          break;
        default:
          image.append(list);
      }
    }
    // One bit flip in some words, two in rare ones
    for (uint32_t w = 0; w < image.end; ++w) {
      if (random() % 8 == 0) image.raw[w] ^= uint64_t(1) << (random() % fuse::kWordBits);
    }
    if (random() % 5 == 0 && image.end > 0) {
      const uint32_t w = random() % image.end;
      image.raw[w] ^= uint64_t(3) << (random() % (fuse::kWordBits - 1));
    }
    char label[64];
    std::snprintf(label, sizeof(label), "random image %d", n);
    bench.load(image.raw, label);
  }
  bench.chain.jitter = 0;
  end_case();
}

// The example segment of the specification, word for word, and its load
void case_image_example(Bench& bench) {
  begin_case("image_format_example");
  const std::string text = "123456789";
  const uint8_t check = fuse::crc8(reinterpret_cast<const uint8_t*>(text.data()), text.size());
  expect(check == 0xF4 && fuse::length_check(7) == 0x15, "CRC-8 0x%02x, length check of 7 0x%02x",
         check, fuse::length_check(7));

  RepairWord word;
  word.cols[0].en = true;
  word.cols[0].bit = 5;
  const std::vector<fuse::Record> records = {{3, word}};
  const std::vector<uint32_t> data = fuse::segment_data(records);
  const uint64_t want[] = {0x49C5B01507, 0x0C00000003, 0x0000000000, 0x0000000000,
                           0x4F00105000, 0x7216A92D02, 0x05F3CF3CF3};
  expect(data.size() == 7, "%zu words", data.size());
  for (size_t k = 0; k < data.size() && k < 7; ++k) {
    expect(fuse::encode(data[k]) == want[k], "word %zu %s, specification %s", k,
           fuse::hex_word(fuse::encode(data[k])).c_str(), fuse::hex_word(want[k]).c_str());
  }

  if (fuse::record_legal(records[0], bench.spares)) {
    bench.timing(2, 3, 0x0000);
    fuse::Image image;
    image.append(records);
    const fuse::LoadResult model = bench.load(image.raw, "example");
    expect(model.image == fuse::LoadResult::Class::kGood, "model: %s", model.reason.c_str());
  }
  end_case();
}

// A PROGRAM that fails before its commit word can leave the commit constant in
// a record word or the CRC word. The load skips the segment without reading
// it, and the segments around it still apply.
void case_cut_segment_holds_commit(Bench& bench, std::mt19937_64& random) {
  struct Variant {
    const char* name;
    uint32_t word;  // offset in the cut segment, 0 for its CRC word
    uint64_t flip;  // bits flipped in that word
    bool segment_after;
  };
  const Variant variants[] = {{"load_cut_segment_commit_in_record_word", 2, 0, false},
                              {"load_cut_segment_commit_in_crc_word", 0, uint64_t(1) << 36, true}};
  for (const Variant& variant : variants) {
    begin_case(variant.name);
    bench.timing(2, 3, 0x0002);
    fuse::Image image;
    std::vector<std::vector<fuse::Record>> good = {random_records(random, bench.spares, 2)};
    image.append(good[0]);
    const uint32_t start = image.end;
    const std::vector<fuse::Record> cut = random_records(random, bench.spares, 2);
    const uint32_t length = fuse::segment_length(cut.size());
    image.append_interrupted(cut, length - 1);
    const uint32_t offset = variant.word == 0 ? length - 2 : variant.word;
    image.raw[start + offset] = fuse::encode(fuse::kCommit) ^ variant.flip;
    if (variant.segment_after) {
      good.push_back(random_records(random, bench.spares, 1));
      image.append(good.back());
    }
    const fuse::LoadResult model = bench.load(image.raw, variant.name);
    expect(model.image == fuse::LoadResult::Class::kGood && model.interrupted,
           "model: not good and interrupted (%s)", model.reason.c_str());

    const uint32_t st = bench.status();
    expect((st & CMB_FUSE_STATUS_APPLIED) && (st & CMB_FUSE_STATUS_INTERRUPTED) &&
               !(st & CMB_FUSE_STATUS_CORRUPT),
           "FUSE_STATUS 0x%04x, applied and interrupted expected", st);
    uint32_t records = 0;
    for (const auto& segment : good) records += static_cast<uint32_t>(segment.size());
    const uint32_t expected_image = image.end | (uint32_t(good.size()) << 16) | (records << 24);
    const uint32_t fuse_image = bench.rd(CMB_REG_FUSE_IMAGE);
    expect(fuse_image == expected_image, "FUSE_IMAGE 0x%08x, 0x%08x expected", fuse_image,
           expected_image);
    const std::vector<RepairWord> want = fuse::merge(good, bench.spares);
    for (uint32_t i = 0; i < bench.num_inst(); ++i) {
      expect(bench.chain.applied[i] == want[i], "instance %u applied %s, expected %s", i,
             text_of(bench.chain.applied[i]).c_str(), text_of(want[i]).c_str());
    }
    for (const uint32_t word : bench.macro.reads) {
      expect(word <= start || word >= start + length - 1, "word %u of the cut segment sensed",
             word);
    }
    end_case();
  }
}

// PROGRAM, then a load of what it wrote
void check_program(Bench& bench, const std::vector<RepairWord>& source, uint32_t qualify,
                   const fuse::Array& before_array, const char* label, uint32_t shift = 0) {
  bench.check_chain(label);
  expect(bench.chain.captures == 1, "%s: %u captures", label, bench.chain.captures);
  expect(bench.chain.opens == 1, "%s: %u rotations", label, bench.chain.opens);
  std::vector<uint32_t> want;
  for (uint32_t i = 0; i < bench.num_inst(); ++i) {
    if ((qualify >> i) & 1) want.push_back(i);
  }
  expect(bench.chain.targets == want, "%s: %zu records collected, %zu qualify", label,
         bench.chain.targets.size(), want.size());

  // Capture before the first pulse of the header, no pulse while rotating,
  // CRC and commit after the rotation has closed
  uint64_t capture_cycle = 0;
  uint64_t close_cycle = 0;
  for (size_t k = 0; k < bench.chain.step_kinds.size(); ++k) {
    if (bench.chain.step_kinds[k] == 'p') capture_cycle = bench.chain.step_cycles[k];
    if (bench.chain.step_kinds[k] == 'x') close_cycle = bench.chain.step_cycles[k];
  }
  expect(!bench.pulse_cycles.empty() && bench.pulse_cycles.front() > capture_cycle,
         "%s: pulse before the capture", label);
  const fuse::LoadResult before = fuse::load(before_array, bench.spares);
  const uint32_t length = 4 * static_cast<uint32_t>(want.size()) + 3;
  const uint32_t crc_word = before.end + shift + length - 2;
  for (size_t k = 0; k < bench.pulse_cycles.size(); ++k) {
    if (bench.pulse_words[k] >= crc_word) {
      expect(bench.pulse_cycles[k] > close_cycle, "%s: CRC or commit pulsed in the rotation",
             label);
    }
  }

  // The new segment holds the captured words of the qualifying instances.
  const fuse::LoadResult after = fuse::load(bench.macro.array, bench.spares);
  expect(after.image == fuse::LoadResult::Class::kGood, "%s: image after PROGRAM %s", label,
         after.reason.c_str());
  expect(after.segments == before.segments + 1, "%s: %u segments after PROGRAM", label,
         after.segments);
  for (const uint32_t i : want) {
    const RepairWord expected = restrict_to(source[i], bench.spares[i]);
    expect(after.applied[i] == expected, "%s: instance %u programmed %s, captured %s", label, i,
           text_of(after.applied[i]).c_str(), text_of(expected).c_str());
  }
}

void random_sources(Bench& bench, std::mt19937_64& random) {
  for (uint32_t i = 0; i < bench.num_inst(); ++i) {
    bench.chain.source[i] = random_word(random, bench.spares[i]);
  }
}

// A PROGRAM that must append a segment
void program_written(Bench& bench, uint32_t qualify, const fuse::Array& before_array,
                     const char* label, uint32_t shift = 0) {
  expect(bench.command(CMB_FUSE_CMD_PROGRAM), "PROGRAM refused");
  expect(bench.result() == 1, "result %u", bench.result());
  check_program(bench, bench.chain.source, qualify, before_array, label, shift);
}

void case_program(Bench& bench, std::mt19937_64& random) {
  begin_case("program_blank_array");
  bench.timing(2, 2, 0x0200);
  bench.macro.array = fuse::Array{};
  uint32_t qualify = 0;
  for (uint32_t i = 0; i < bench.num_inst(); ++i) {
    bench.chain.source[i] = random_word(random, bench.spares[i]);
    if (random() % 2) qualify |= 1u << i;
  }
  qualify |= 1u << (bench.num_inst() - 1);
  bench.top->i_prog_qualify = qualify;
  fuse::Array before = bench.macro.array;
  program_written(bench, qualify, before, "blank array");
  end_case();

  begin_case("program_append_then_load");
  qualify = 0b101 | (1u << (bench.num_inst() - 2));
  random_sources(bench, random);
  bench.top->i_prog_qualify = qualify;
  before = bench.macro.array;
  program_written(bench, qualify, before, "appended");
  bench.load(bench.macro.array, "load after two PROGRAMs");
  end_case();

  // A stray bit outside the header codeword voids the append position. The
  // capture still comes before the first pulse.
  begin_case("program_voided_append_position");
  qualify = 0b110;
  bench.top->i_prog_qualify = qualify;
  random_sources(bench, random);
  bench.macro.array = fuse::Array{};
  const uint64_t header = fuse::encode(fuse::header_data(fuse::segment_length(2)));
  uint32_t stray = 0;
  while ((header >> stray) & 1) stray++;
  bench.macro.array[0] = uint64_t(1) << stray;
  before = bench.macro.array;
  program_written(bench, qualify, before, "voided position", 1);
  expect(fuse::is_void(bench.macro.array[0]), "append position not voided");
  end_case();

  begin_case("program_every_instance");
  qualify = (bench.num_inst() >= 32) ? 0xFFFFFFFFu : ((1u << bench.num_inst()) - 1);
  random_sources(bench, random);
  bench.top->i_prog_qualify = qualify;
  bench.macro.array = fuse::Array{};
  before = bench.macro.array;
  bench.timing(1, 1, 0x0200);
  program_written(bench, qualify, before, "every instance");
  end_case();

  // A verify failure in a record word still closes the rotation, and no
  // commit word is written.
  begin_case("program_verify_failure_in_record");
  bench.macro.array = fuse::Array{};
  qualify = 0b1011;
  bench.top->i_prog_qualify = qualify;
  for (uint32_t i = 0; i < bench.num_inst(); ++i) bench.chain.source[i] = RepairWord();
  bench.macro.stuck.insert({5, 0});  // instance word of record 1
  expect(bench.command(CMB_FUSE_CMD_PROGRAM), "PROGRAM refused");
  expect(bench.result() == 4, "result %u, verify failure expected", bench.result());
  bench.check_chain("verify failure");
  expect(bench.chain.captures == 1, "%u captures", bench.chain.captures);
  expect(bench.chain.targets.size() == 2, "%zu records collected", bench.chain.targets.size());
  expect(fuse::is_blank(bench.macro.array[14]), "commit word written");
  expect(bench.macro.last_op < bench.chain.step_cycles.back(),
         "macro used after the rotation of the failed record closed");
  bench.macro.stuck.clear();
  const fuse::LoadResult cut = fuse::load(bench.macro.array, bench.spares);
  expect(cut.interrupted && !cut.corrupt(), "image after the failure: %s", cut.reason.c_str());
  end_case();

  begin_case("program_no_capture_before_checks");
  bench.top->i_prog_qualify = 0;
  expect(bench.command(CMB_FUSE_CMD_PROGRAM), "PROGRAM refused");
  expect(bench.result() == 2, "result %u, nothing to do expected", bench.result());
  expect(bench.chain.captures == 0 && bench.chain.opens == 0, "chain used without a record");
  fuse::Image filler;
  while (filler.end + 7 <= 252) filler.append(random_records(random, bench.spares, 1));
  bench.macro.array = filler.raw;
  bench.top->i_prog_qualify = 0b11;
  expect(bench.command(CMB_FUSE_CMD_PROGRAM), "PROGRAM refused");
  expect(bench.result() == 3, "result %u, no room expected", bench.result());
  expect(bench.chain.captures == 0 && bench.chain.opens == 0, "chain used without room");
  end_case();
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  int random_count = 60;
  for (int k = 1; k < argc; ++k) {
    const std::string arg = argv[k];
    if (arg.rfind("--images=", 0) == 0) random_count = std::atoi(arg.c_str() + 9);
  }

  Bench bench(context.get());
  std::mt19937_64 random(2024);
  std::printf("build: %u instances, chain length %u\n", bench.num_inst(), bench.chain.length);

  case_power_on(bench, random);
  case_good_one_segment(bench, random);
  case_every_instance(bench, random);
  case_last_record_wins(bench, random);
  case_out_of_order(bench, random);
  case_failure_mid_segment(bench, random);
  case_blank_and_interrupted(bench, random);
  case_program(bench, random);
  case_random_loads(bench, random, random_count);
  case_attempts_saturate(bench, random);
  case_image_example(bench);
  case_cut_segment_holds_commit(bench, random);

  bench.top->final();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

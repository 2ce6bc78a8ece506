#include <verilated.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "Vcmb_ra_tb.h"
#include "cmb_ra_model.h"
#include "cmb_ra_test_common.h"

using namespace cmb;
using namespace cmb::ra_test;

namespace {

// LANES
// Lane l has l / 3 spare rows and l % 3 spare columns, as in cmb_ra_tb.sv.
constexpr int kLanes = 15;
constexpr int kRepairW = 94;
constexpr int kAddrW = 22;
constexpr int kDataW = 144;

struct Shape {
  const char* name;
  uint32_t banks;
  uint32_t rows;  // per bank
  uint32_t colmux;
  uint32_t width;
  uint32_t bank_w;
  uint32_t row_w;
};

const Shape kShapeA{"1024 rows x 4 x 32", 1, 1024, 4, 32, 0, 10};
const Shape kShapeB{"256 rows x 8 x 64", 1, 256, 8, 64, 0, 8};
const Shape kShapeC{"2 banks x 160 rows x 4 x 40", 2, 160, 4, 40, 1, 8};
const Shape kShapeD{"384 rows x 4 x 144", 1, 384, 4, 144, 0, 9};

const Shape* const kLaneShape[kLanes] = {&kShapeA, &kShapeB, &kShapeC, &kShapeB, &kShapeA,
                                         &kShapeC, &kShapeC, &kShapeA, &kShapeB, &kShapeA,
                                         &kShapeC, &kShapeB, &kShapeB, &kShapeA, &kShapeD};

uint32_t lane_rows(int lane) { return static_cast<uint32_t>(lane / 3); }
uint32_t lane_cols(int lane) { return static_cast<uint32_t>(lane % 3); }
int lane_of(uint32_t rows, uint32_t cols) { return static_cast<int>(rows * 3 + cols); }

RaShape lane_shape(int lane) {
  const Shape& s = *kLaneShape[lane];
  RaShape r;
  r.spare_rows = lane_rows(lane);
  r.spare_cols = lane_cols(lane);
  r.width = s.width;
  r.bank_w = s.bank_w;
  r.row_w = s.row_w;
  return r;
}

std::string config_name(int lane) {
  return "r" + std::to_string(lane_rows(lane)) + "c" + std::to_string(lane_cols(lane));
}

// PORT ACCESS
template <std::size_t N>
void put_bit(VlWide<N>& w, int b, bool v) {
  if (v) w[b >> 5] |= 1u << (b & 31);
  else w[b >> 5] &= ~(1u << (b & 31));
}

template <std::size_t N>
bool get_bit(const VlWide<N>& w, int b) {
  return (w[b >> 5] >> (b & 31)) & 1u;
}

template <std::size_t N>
void put_field(VlWide<N>& w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; i++) put_bit(w, lsb + i, (v >> i) & 1u);
}

template <std::size_t N>
uint64_t get_field(const VlWide<N>& w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) v |= uint64_t(get_bit(w, lsb + i)) << i;
  return v;
}

template <typename T>
uint64_t get_field(T v, int lsb, int width) {
  return (static_cast<uint64_t>(v) >> lsb) & ((uint64_t(1) << width) - 1);
}

template <typename T>
void put_flag(T& v, int b, bool on) {
  if (on) v = static_cast<T>(v | (T(1) << b));
  else v = static_cast<T>(v & ~(T(1) << b));
}

// Packed mem_addr_t {bank[1:0], row[15:0], col[3:0]}
uint32_t pack_addr(uint32_t row_addr, uint32_t col) { return (row_addr << 4) | col; }

uint32_t row_addr_of(uint32_t bank, uint32_t row) { return (bank << 16) | row; }

// STIMULUS
// Port values of one lane in one cycle
struct Cycle {
  bool start = false;
  RepairWord seed;  // with start
  bool seal = false;
  bool valid = false;
  uint32_t row = 0;  // {bank, row}
  uint32_t col = 0;
  Bits bits;
};

struct Outcome {
  bool timeout = false;
  RaVerdict verdict = RaVerdict::kNotRun;
  RepairWord word;
  uint64_t search = 0;  // cycles from the seal cycle to the first cycle with o_valid
  bool busy_at_restart = false;
  std::vector<std::string> protocol;
};

struct Job {
  std::string name;
  std::vector<Cycle> cycles;
  uint64_t limit = 20000;  // watchdog, cycles after the script
  std::function<void(const Job&, const Outcome&)> check;

  // Reads taken by the last pass
  std::vector<RaRead> last_pass_reads() const;
  RepairWord last_seed() const;
};

// A result in the pass start cycle is dropped, one in the seal cycle is
// taken, and later ones wait for the next pass start.
std::vector<RaRead> Job::last_pass_reads() const {
  std::vector<RaRead> reads;
  bool sealed = false;
  for (const auto& c : cycles) {
    if (c.start) {
      reads.clear();
      sealed = false;
      continue;
    }
    if (sealed) continue;
    if (c.valid) reads.push_back(RaRead{c.row, c.col, c.bits});
    sealed = c.seal;
  }
  return reads;
}

RepairWord Job::last_seed() const {
  RepairWord seed;
  for (const auto& c : cycles) {
    if (c.start) seed = c.seed;
  }
  return seed;
}

// Faulty cell and the reads it fails
struct Fault {
  RaCell cell;
  uint32_t fails_on = 3;  // bit 0: reads of 0, bit 1: reads of 1
};

struct Element {
  bool down;
  bool row_fast;
  uint32_t expect;
};

enum class Gaps { kBackToBack, kIdle, kPassing };

// Failing reads of a March pass, with all failing bits of a word in one read.
// Noise puts bits above the width into some reads.
std::vector<Cycle> march_reads(const Shape& shape, const std::vector<Fault>& faults, Rng& rng,
                               Gaps gaps, const std::vector<Element>& elements,
                               bool noise = false) {
  auto above_width = [&]() {
    return static_cast<int>(shape.width + rng.below(kDataW - shape.width));
  };
  noise &= shape.width < static_cast<uint32_t>(kDataW);
  std::set<std::pair<uint32_t, uint32_t>> words;
  for (const auto& f : faults) words.insert({f.cell.row, f.cell.col});
  std::vector<Cycle> out;

  for (const auto& e : elements) {
    std::vector<std::pair<uint32_t, uint32_t>> order(words.begin(), words.end());
    if (e.row_fast) {
      std::sort(order.begin(), order.end(), [](const auto& a, const auto& b) {
        return a.second != b.second ? a.second < b.second : a.first < b.first;
      });
    }
    if (e.down) std::reverse(order.begin(), order.end());

    for (const auto& w : order) {
      Cycle c;
      c.valid = true;
      c.row = w.first;
      c.col = w.second;
      for (const auto& f : faults) {
        if (f.cell.row == w.first && f.cell.col == w.second && ((f.fails_on >> e.expect) & 1u)) {
          c.bits.set(static_cast<int>(f.cell.bit), true);
        }
      }
      if (!c.bits.any()) continue;
      if (noise && rng.chance(30)) c.bits.set(above_width(), true);

      uint32_t repeats = rng.chance(15) ? 2 : 1;
      for (uint32_t r = 0; r < repeats; r++) {
        if (gaps == Gaps::kIdle) {
          for (uint32_t g = rng.below(4); g > 0; g--) out.push_back(Cycle{});
        } else if (gaps == Gaps::kPassing) {
          for (uint32_t g = rng.below(4); g > 0; g--) {
            Cycle p;
            p.valid = rng.chance(70);
            uint32_t bank = rng.below(shape.banks);
            p.row = row_addr_of(bank, rng.below(shape.rows));
            p.col = rng.below(shape.colmux);
            if (p.valid && noise && rng.chance(50)) p.bits.set(above_width(), true);
            out.push_back(p);
          }
        }
        out.push_back(c);
      }
    }
  }
  return out;
}

std::vector<Element> march_c_reads(Rng& rng) {
  bool row_fast = rng.chance(30);
  return {{false, row_fast, 0},
          {false, row_fast, 1},
          {true, row_fast, 0},
          {true, row_fast, 1},
          {rng.chance(50), row_fast, 0}};
}

// Pass start, reads, seal
std::vector<Cycle> pass_script(const RepairWord& seed, std::vector<Cycle> reads, Rng& rng) {
  std::vector<Cycle> out;
  Cycle s;
  s.start = true;
  s.seed = seed;
  out.push_back(s);
  for (uint32_t g = rng.below(3); g > 0; g--) out.push_back(Cycle{});
  for (auto& c : reads) out.push_back(c);

  // The seal may come with the last compare result
  if (out.back().valid && rng.chance(25)) {
    out.back().seal = true;
    return out;
  }
  for (uint32_t g = rng.below(3); g > 0; g--) out.push_back(Cycle{});
  Cycle e;
  e.seal = true;
  out.push_back(e);
  return out;
}

std::string cells_text(const std::vector<RaCell>& cells, size_t max_cells = 24) {
  std::ostringstream s;
  size_t n = 0;
  for (const auto& c : cells) {
    if (n++ == max_cells) {
      s << " ...";
      break;
    }
    s << (n > 1 ? " " : "") << "0x" << std::hex << c.row << std::dec << "." << c.col << ":"
      << c.bit;
  }
  if (cells.empty()) s << "none";
  return s.str();
}

std::string word_text(const RepairWord& w) {
  std::ostringstream s;
  for (int k = 0; k < 4; k++) {
    if (w.rows[k].en) s << "R" << k << "=0x" << std::hex << w.rows[k].addr << std::dec << " ";
  }
  for (int k = 0; k < 2; k++) {
    if (w.cols[k].en) s << "C" << k << "=" << w.cols[k].bit << " ";
  }
  std::string t = s.str();
  return t.empty() ? "empty" : t.substr(0, t.size() - 1);
}

// BENCH
class Bench {
 public:
  explicit Bench(int argc, char** argv) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    // Failed RTL assertions are counted per phase instead of ending the run
    context_->errorLimit(1000);
    top_ = std::make_unique<Vcmb_ra_tb>(context_.get());
    top_->i_clk = 0;
    top_->i_rst_n = 0;
    idle_all();
    top_->eval();
  }

  ~Bench() { top_->final(); }

  Vcmb_ra_tb& top() { return *top_; }
  int errors() const { return context_->errorCount(); }
  uint64_t now() const { return cycle_; }

  void reset(int cycles) {
    top_->i_rst_n = 0;
    idle_all();
    for (int i = 0; i < cycles; i++) edge();
    top_->i_rst_n = 1;
  }

  void idle_all() {
    top_->i_pass_start = 0;
    top_->i_seal = 0;
    top_->i_cmp_valid = 0;
  }

  void drive(int lane, const Cycle& c) {
    put_flag(top_->i_pass_start, lane, c.start);
    put_flag(top_->i_seal, lane, c.seal);
    put_flag(top_->i_cmp_valid, lane, c.valid);
    if (c.start) {
      Bits p = c.seed.packed();
      for (int b = 0; b < kRepairW; b++) put_bit(top_->i_seed, lane * kRepairW + b, p.get(b));
    }
    // Random address and bits while i_cmp_valid is low
    if (c.valid) {
      put_field(top_->i_cmp_addr, lane * kAddrW, kAddrW, pack_addr(c.row, c.col));
      for (int b = 0; b < kDataW; b++) put_bit(top_->i_cmp_bits, lane * kDataW + b, c.bits.get(b));
    } else {
      put_field(top_->i_cmp_addr, lane * kAddrW, kAddrW, noise_.next());
      for (int b = 0; b < kDataW; b += 64) {
        put_field(top_->i_cmp_bits, lane * kDataW + b, std::min(64, kDataW - b), noise_.next());
      }
    }
  }

  // 450 MHz, 2,222 ps per cycle
  void edge() {
    context_->timeInc(1111);
    top_->i_clk = 1;
    top_->eval();
    context_->timeInc(1111);
    top_->i_clk = 0;
    top_->eval();
    cycle_++;
  }

  bool busy(int lane) const { return get_field(top_->o_busy, lane, 1) != 0; }
  bool valid(int lane) const { return get_field(top_->o_valid, lane, 1) != 0; }
  RaVerdict verdict(int lane) const {
    return static_cast<RaVerdict>(get_field(top_->o_verdict, lane * 2, 2));
  }
  RepairWord word(int lane) const {
    Bits p;
    for (int b = 0; b < kRepairW; b++) p.set(b, get_bit(top_->o_word, lane * kRepairW + b));
    return RepairWord::from_packed(p);
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcmb_ra_tb> top_;
  uint64_t cycle_ = 0;
  Rng noise_{0x1D1E5};
};

// One job queue per lane. After its script a job waits for o_valid, watches
// the result held for a few cycles and then runs its check.
class Runner {
 public:
  static constexpr uint64_t kHoldCycles = 3;

  explicit Runner(Bench& bench) : bench_(bench) {}

  void add(int lane, Job job) { lanes_[lane].queue.push_back(std::move(job)); }

  // The next jobs start in the coming cycle
  void start_now() {
    for (auto& s : lanes_) s.pause = 0;
  }

  uint64_t worst_search() const { return worst_search_; }

  // Returns false when the global watchdog fired
  bool run(uint64_t max_cycles) {
    uint64_t start = bench_.now();
    for (;;) {
      bool any = false;
      for (int l = 0; l < kLanes; l++) any |= step_lane(l);
      if (!any) return true;
      bench_.edge();
      for (int l = 0; l < kLanes; l++) observe(l);
      if (bench_.now() - start > max_cycles) {
        std::printf("WATCHDOG runner after %llu cycles\n",
                    static_cast<unsigned long long>(max_cycles));
        for (int l = 0; l < kLanes; l++) {
          if (lanes_[l].active) finish(l, true);
          lanes_[l].queue.clear();
        }
        return false;
      }
    }
  }

 private:
  struct LaneState {
    std::deque<Job> queue;
    Job job;
    bool active = false;
    size_t pos = 0;
    uint64_t waited = 0;
    uint64_t hold = 0;
    bool started = false;
    bool sealed = false;
    uint64_t seal_cycle = 0;
    bool got_valid = false;
    Outcome out;
    Cycle driven;
    uint32_t pause = 0;
  };

  // Drives the lane for the coming edge, false when it has nothing left
  bool step_lane(int l) {
    LaneState& s = lanes_[l];
    if (!s.active) {
      if (s.pause > 0) {
        s.pause--;
        bench_.drive(l, Cycle{});
        s.driven = Cycle{};
        return true;
      }
      if (s.queue.empty()) {
        bench_.drive(l, Cycle{});
        s.driven = Cycle{};
        return false;
      }
      s.job = std::move(s.queue.front());
      s.queue.pop_front();
      s.active = true;
      s.pos = 0;
      s.waited = 0;
      s.hold = 0;
      s.started = false;
      s.sealed = false;
      s.got_valid = false;
      s.out = Outcome{};
    }
    Cycle c;
    if (s.pos < s.job.cycles.size()) c = s.job.cycles[s.pos++];
    if (c.start && s.started && s.sealed && !s.got_valid && bench_.busy(l)) {
      s.out.busy_at_restart = true;
    }
    bench_.drive(l, c);
    s.driven = c;
    return true;
  }

  void protocol(LaneState& s, const std::string& what) {
    for (const auto& p : s.out.protocol) {
      if (p == what) return;
    }
    s.out.protocol.push_back(what);
  }

  // Samples the outputs after the edge that took the driven values
  void observe(int l) {
    LaneState& s = lanes_[l];
    if (!s.active) return;
    const Cycle& c = s.driven;
    bool valid = bench_.valid(l);
    bool busy = bench_.busy(l);
    uint64_t now = bench_.now();

    if (c.start) {
      s.started = true;
      s.sealed = false;
      s.got_valid = false;
    }
    if (c.seal && s.started && !s.sealed) {
      s.sealed = true;
      s.seal_cycle = now - 1;
    }
    if (!valid && (bench_.verdict(l) != RaVerdict::kNotRun || !(bench_.word(l) == RepairWord{}))) {
      protocol(s, "verdict or word not cleared while o_valid low");
    }
    if (valid && busy) protocol(s, "o_valid and o_busy together");

    if (s.started && !s.sealed) {
      if (valid) protocol(s, "o_valid before seal");
      if (busy) protocol(s, "o_busy before seal");
    } else if (s.sealed && !s.got_valid) {
      if (valid) {
        s.got_valid = true;
        s.out.search = now - s.seal_cycle;
        s.out.verdict = bench_.verdict(l);
        s.out.word = bench_.word(l);
        worst_search_ = std::max(worst_search_, s.out.search);
      } else if (!busy) {
        protocol(s, "o_busy low between seal and o_valid");
      }
    } else if (s.got_valid) {
      if (!valid) protocol(s, "o_valid fell before the next pass start");
      if (bench_.verdict(l) != s.out.verdict || !(bench_.word(l) == s.out.word)) {
        protocol(s, "result changed while o_valid held");
      }
    }

    if (s.pos < s.job.cycles.size()) return;
    if (s.got_valid) {
      if (++s.hold >= kHoldCycles) finish(l, false);
    } else if (++s.waited > s.job.limit) {
      finish(l, true);
    }
  }

  void finish(int l, bool timeout) {
    LaneState& s = lanes_[l];
    s.out.timeout = timeout;
    if (timeout) std::printf("WATCHDOG %s lane %d\n", s.job.name.c_str(), l);
    if (s.job.check) s.job.check(s.job, s.out);
    s.active = false;
    s.pause = static_cast<uint32_t>(bench_.now() % 3);
  }

  Bench& bench_;
  LaneState lanes_[kLanes];
  uint64_t worst_search_ = 0;
};

// EXPECTATIONS
// Expected results of a job's last pass from the exhaustive check and the model
struct Expect {
  RaShape shape;
  std::vector<RaCell> cells;  // on the instance's own row bits and width
  RaExhaustive exhaustive;
  RaModel model;
  RepairWord seed;  // as the instance takes it

  Expect(const Job& job, int lane) : shape(lane_shape(lane)), model(lane_shape(lane)) {
    auto reads = job.last_pass_reads();
    RepairWord raw_seed = job.last_seed();
    seed = shape.seeded(raw_seed);
    std::vector<RaRead> own;
    for (const auto& r : reads) {
      RaRead o;
      o.row = shape.own_row(r.row);
      o.col = r.col;
      for (int b = 0; b < static_cast<int>(shape.width); b++) o.bits.set(b, r.bits.get(b));
      own.push_back(o);
    }
    cells = ra_cells_of(own);
    exhaustive = ra_exhaustive(cells, shape.spare_rows, shape.spare_cols, seed);
    model.pass_start(raw_seed);
    for (const auto& r : reads) model.read(r);
    model.seal();
  }

  RaVerdict truth() const {
    if (cells.empty()) return RaVerdict::kClean;
    return exhaustive.repairable ? RaVerdict::kRepairable : RaVerdict::kUnrepairable;
  }

  // Problems that any correct analysis must avoid
  std::string hard_problem(const Outcome& o) const {
    std::ostringstream why;
    if (o.timeout) return "no o_valid (watchdog); ";
    for (const auto& p : o.protocol) why << p << "; ";
    if (o.search > shape.search_bound()) {
      why << "o_valid " << o.search << " cycles after seal, bound " << shape.search_bound() << "; ";
    }
    if (o.verdict == RaVerdict::kNotRun) why << "verdict not run; ";
    if (cells.empty() && o.verdict != RaVerdict::kClean) why << "no fail but not clean; ";
    if (!cells.empty() && o.verdict == RaVerdict::kClean) why << "clean with fails; ";
    if (o.verdict == RaVerdict::kClean && !(o.word == seed)) {
      why << "clean word differs from seed; ";
    }
    if (o.verdict == RaVerdict::kUnrepairable && !(o.word == seed)) {
      why << "unrepairable word differs from seed; ";
    }
    if (o.verdict == RaVerdict::kRepairable) {
      if (!exhaustive.repairable) why << "repairable but no cover exists; ";
      std::string w = ra_word_problem(cells, shape.spare_rows, shape.spare_cols, seed, o.word);
      if (!w.empty()) why << "word: " << w << "; ";
    }
    return why.str();
  }

  // Differences from the specified algorithm
  std::string model_problem(const Outcome& o) const {
    std::ostringstream why;
    if (o.verdict != model.verdict()) {
      why << "model predicts " << ra_verdict_name(model.verdict()) << ", seen "
          << ra_verdict_name(o.verdict) << "; ";
    } else if (!(o.word == model.word())) {
      why << "model word " << word_text(model.word()) << "; ";
    }
    if (model.verdict() != truth()) {
      why << "bench: model " << ra_verdict_name(model.verdict()) << " but exhaustive check "
          << ra_verdict_name(truth()) << "; ";
    }
    return why.str();
  }
};

// DIRECTED CASES

RepairWord repair_word(std::initializer_list<std::pair<int, uint32_t>> rows,
                     std::initializer_list<std::pair<int, uint32_t>> cols = {}) {
  RepairWord w;
  for (const auto& r : rows) {
    w.rows[r.first].en = true;
    w.rows[r.first].addr = r.second;
  }
  for (const auto& c : cols) {
    w.cols[c.first].en = true;
    w.cols[c.first].bit = c.second;
  }
  return w;
}

// A job whose check compares the outcome with the exhaustive check, the model
// and an optional verdict fixed by the case itself.
Job checked_job(const std::string& name, int lane, std::vector<Cycle> cycles, bool has_expected,
                RaVerdict expected, std::function<std::string(const Outcome&)> extra = nullptr) {
  Job job;
  job.name = name;
  job.cycles = std::move(cycles);
  job.check = [name, lane, has_expected, expected, extra](const Job& j, const Outcome& o) {
    Expect e(j, lane);
    std::ostringstream why;
    why << e.hard_problem(o);
    if (has_expected && e.truth() != expected) {
      why << "bench: exhaustive check gives " << ra_verdict_name(e.truth()) << "; ";
    }
    if (has_expected && o.verdict != expected) {
      why << "expected " << ra_verdict_name(expected) << ", seen " << ra_verdict_name(o.verdict)
          << "; ";
    }
    why << e.model_problem(o);
    if (extra) why << extra(o);
    std::string w = why.str();
    check(w.empty(), name,
          w.empty() ? "" : w + "word " + word_text(o.word) + ", cells " + cells_text(e.cells));
  };
  return job;
}

// The same with March reads of a fault list
Job directed(const std::string& name, int lane, const RepairWord& seed,
             const std::vector<Fault>& faults, Rng& rng, Gaps gaps, bool has_expected,
             RaVerdict expected, std::function<std::string(const Outcome&)> extra = nullptr) {
  auto reads = march_reads(*kLaneShape[lane], faults, rng, gaps, march_c_reads(rng));
  return checked_job(name, lane, pass_script(seed, reads, rng), has_expected, expected, extra);
}

Cycle fail_read(uint32_t row, uint32_t col, std::initializer_list<uint32_t> bits) {
  Cycle c;
  c.valid = true;
  c.row = row;
  c.col = col;
  for (uint32_t b : bits) c.bits.set(static_cast<int>(b), true);
  return c;
}

Cycle start_cycle(const RepairWord& seed) {
  Cycle c;
  c.start = true;
  c.seed = seed;
  return c;
}

Cycle seal_cycle() {
  Cycle c;
  c.seal = true;
  return c;
}

// Extra check of a word worked out by hand from the specification
std::function<std::string(const Outcome&)> word_is(const RepairWord& expected) {
  return [expected](const Outcome& o) -> std::string {
    if (o.word == expected) return "";
    return "hand-worked word " + word_text(expected) + "; ";
  };
}

void port_rules(Runner& runner) {
  // A compare result in the pass start cycle is dropped
  for (int lane : {lane_of(1, 1), lane_of(4, 2), lane_of(0, 0)}) {
    Cycle s = fail_read(7, 1, {1, 2});
    s.start = true;
    runner.add(lane, checked_job("start_cycle_read_dropped_" + config_name(lane), lane,
                                 {s, Cycle{}, seal_cycle()}, true, RaVerdict::kClean));
  }

  // Results and seals after the seal wait for the next pass start
  int lane = lane_of(2, 1);
  std::vector<Cycle> cycles = {start_cycle(RepairWord{}), fail_read(10, 0, {3}), seal_cycle(),
                               fail_read(11, 0, {4}), fail_read(12, 1, {5, 6}), Cycle{},
                               fail_read(13, 2, {7}), seal_cycle(), fail_read(14, 3, {8})};
  for (int i = 0; i < 40; i++) cycles.push_back(fail_read(20 + i, 0, {uint32_t(i % 32)}));
  cycles.push_back(seal_cycle());
  runner.add(lane, checked_job("after_seal_ignored", lane, cycles, true, RaVerdict::kRepairable));

  // Seal in the cycle of the last result, which is taken
  cycles = {start_cycle(RepairWord{}), fail_read(10, 0, {3})};
  cycles.push_back(fail_read(11, 0, {4, 5}));
  cycles.back().seal = true;
  runner.add(lane, checked_job("seal_with_last_read", lane, cycles, true, RaVerdict::kRepairable,
                               word_is(repair_word({{0, 11}, {1, 10}}))));

  // Seed fields of spares the instance lacks are cleared
  RepairWord wide;
  for (int k = 0; k < 4; k++) wide.rows[k] = {true, 60u + static_cast<uint32_t>(k)};
  wide.cols[0] = {true, 20};
  wide.cols[1] = {true, 21};
  runner.add(lane, checked_job("seed_absent_spares_cleared", lane,
                               {start_cycle(wide), Cycle{}, seal_cycle()}, true,
                               RaVerdict::kClean));
  RepairWord partly;
  partly.rows[0] = {true, 60};
  partly.rows[3] = {true, 63};
  partly.cols[1] = {true, 21};
  runner.add(lane, checked_job("seed_absent_spares_not_seeded", lane,
                               {start_cycle(partly), fail_read(63, 1, {21}), seal_cycle()}, true,
                               RaVerdict::kRepairable));

  // Own row bits only, no bits above the width
  lane = lane_of(1, 0);
  cycles = {start_cycle(RepairWord{}), fail_read(5, 0, {1}),
            fail_read(5 | (1u << 9), 1, {2}), fail_read((2u << 16) | 5, 2, {3}),
            fail_read(6, 0, {64, 100, 143}), seal_cycle()};
  runner.add(lane, checked_job("row_own_bits", lane, cycles, true, RaVerdict::kRepairable,
                               word_is(repair_word({{0, 5}}))));
  lane = lane_of(0, 1);
  cycles = {start_cycle(RepairWord{}), fail_read(9, 0, {64, 65, 143}), Cycle{},
            fail_read(9, 0, {100}), seal_cycle()};
  runner.add(lane, checked_job("bits_above_width_clean", lane, cycles, true, RaVerdict::kClean));
}

void dr5_store(Runner& runner, Rng& rng) {
  // Rows 10 and 20 fail in two bits each, never in the same read, row 30 in one
  int lane = lane_of(2, 1);
  std::vector<Fault> faults = {
      {{10, 1, 3}, 1}, {{10, 2, 7}, 2}, {{20, 0, 5}, 1}, {{20, 3, 9}, 2}, {{30, 2, 11}, 3}};
  RepairWord expected = repair_word({{0, 10}, {1, 20}}, {{0, 11}});
  for (Gaps g : {Gaps::kBackToBack, Gaps::kIdle, Gaps::kPassing}) {
    const char* gap_name = g == Gaps::kBackToBack ? "back_to_back"
                           : g == Gaps::kIdle     ? "gaps"
                                                  : "passing";
    runner.add(lane, directed(std::string("dr5_store_") + gap_name, lane, RepairWord{}, faults,
                              rng, g, true, RaVerdict::kRepairable, word_is(expected)));
  }
}

void one_spare_kind(Runner& runner, Rng& rng) {
  // One stuck cell on every lane
  for (int lane = 0; lane < kLanes; lane++) {
    RaVerdict expected = (lane_rows(lane) + lane_cols(lane) == 0) ? RaVerdict::kUnrepairable
                                                                  : RaVerdict::kRepairable;
    std::vector<Fault> faults = {{{row_addr_of(0, 17), 1, 6}, 1}};
    runner.add(lane, directed("one_stuck_cell_" + config_name(lane), lane, RepairWord{}, faults,
                              rng, Gaps::kIdle, true, expected));
  }
}

void faulty_spares(Runner& runner, Rng& rng) {
  int lane = lane_of(2, 1);

  // Seeded row fails again
  runner.add(lane, directed("seeded_row_fails", lane, repair_word({{0, 5}}), {{{5, 0, 4}, 3}}, rng,
                            Gaps::kIdle, true, RaVerdict::kUnrepairable));

  // Seeded column fails on another row
  runner.add(lane, directed("seeded_col_fails", lane, repair_word({}, {{0, 9}}), {{{40, 3, 9}, 1}},
                            rng, Gaps::kIdle, true, RaVerdict::kUnrepairable));

  // Seeded row fails in a read that also fails elsewhere, with a spare still free
  lane = lane_of(4, 2);
  runner.add(lane, directed("seeded_row_fails_multi_bit", lane, repair_word({{1, 77}}),
                            {{{77, 2, 100}, 3}, {{77, 2, 3}, 3}, {{90, 0, 8}, 1}}, rng,
                            Gaps::kBackToBack, true, RaVerdict::kUnrepairable));

  // Seeded column fails in a multi-bit read of a row that has room
  runner.add(lane, directed("seeded_col_fails_multi_bit", lane, repair_word({}, {{1, 143}}),
                            {{{200, 1, 143}, 2}, {{200, 1, 0}, 2}}, rng, Gaps::kBackToBack, true,
                            RaVerdict::kUnrepairable));
}

void dr6_seed_kept(Runner& runner, Rng& rng) {
  // Spare row 0 on row 100 from an earlier pass, new defect on row 200
  int lane = lane_of(2, 1);
  std::vector<Fault> faults = {{{200, 0, 1}, 3}, {{200, 1, 2}, 1}, {{200, 3, 30}, 2}};
  RepairWord seed = repair_word({{0, 100}});
  runner.add(lane, directed("dr6_seed_kept", lane, seed, faults, rng, Gaps::kIdle, true,
                            RaVerdict::kRepairable, word_is(repair_word({{0, 100}, {1, 200}}))));

  // Same on a lane with a free column: one new cell may take either kind
  lane = lane_of(3, 2);
  seed = repair_word({{0, 100}, {2, 101}}, {{1, 17}});
  runner.add(lane, directed("dr6_seed_kept_mixed", lane, seed,
                            {{{200, 2, 5}, 3}, {{300, 1, 6}, 3}}, rng, Gaps::kIdle, true,
                            RaVerdict::kRepairable));

  // Seeded and clean: the word must equal the seed
  runner.add(lane, directed("seeded_clean", lane, seed, {}, rng, Gaps::kIdle, true,
                            RaVerdict::kClean));
}

void long_searches(Runner& runner, Rng& rng) {
  for (int lane = 0; lane < kLanes; lane++) {
    uint32_t r = lane_rows(lane);
    uint32_t c = lane_cols(lane);
    if (r == 0 || c == 0) continue;
    const Shape& s = *kLaneShape[lane];
    RaShape shape = lane_shape(lane);

    // Full store, every cell on its own row and bit
    std::vector<Fault> diagonal;
    for (uint32_t i = 0; i < shape.store_cells(); i++) {
      diagonal.push_back({{row_addr_of(0, 40 + 3 * i), i % s.colmux, 2 * i}, 3});
    }
    RaVerdict expected = shape.store_cells() <= r + c ? RaVerdict::kRepairable
                                                      : RaVerdict::kUnrepairable;
    runner.add(lane, directed("search_full_store_" + config_name(lane), lane, RepairWord{},
                              diagonal, rng, Gaps::kBackToBack, true, expected));

    // Cover only by the highest columns, with R single cells on lower bits
    std::vector<Fault> last;
    for (uint32_t k = 0; k < c; k++) {
      for (uint32_t i = 0; i < r; i++) {
        last.push_back({{row_addr_of(0, 200 + 10 * k + i), i % s.colmux, s.width - 1 - k}, 3});
      }
    }
    for (uint32_t i = 0; i < r; i++) last.push_back({{row_addr_of(0, 100 + i), 0, i}, 3});
    runner.add(lane, directed("search_last_set_" + config_name(lane), lane, RepairWord{}, last, rng,
                              Gaps::kIdle, true, RaVerdict::kRepairable));
  }
}

void last_word_down(Runner& runner, Rng& rng) {
  // Fault at the last word of the non-power-of-two shapes, read first by a
  // down count over the whole instance
  for (int lane = 0; lane < kLanes; lane++) {
    const Shape& s = *kLaneShape[lane];
    if (s.rows == (1u << s.row_w)) continue;
    uint32_t last_row = row_addr_of(s.banks - 1, s.rows - 1);
    uint32_t last_col = s.colmux - 1;
    uint32_t bit = s.width - 1;
    Job job;
    job.name = "last_word_down_" + config_name(lane);
    std::vector<Cycle> reads;
    for (int pass = 0; pass < 2; pass++) {
      for (int32_t b = static_cast<int32_t>(s.banks) - 1; b >= 0; b--) {
        for (int32_t r = static_cast<int32_t>(s.rows) - 1; r >= 0; r--) {
          for (int32_t c = static_cast<int32_t>(s.colmux) - 1; c >= 0; c--) {
            Cycle rd;
            rd.valid = true;
            rd.row = row_addr_of(static_cast<uint32_t>(b), static_cast<uint32_t>(r));
            rd.col = static_cast<uint32_t>(c);
            if (rd.row == last_row && rd.col == last_col && pass == 0) {
              rd.bits.set(static_cast<int>(bit), true);
            }
            reads.push_back(rd);
          }
        }
      }
    }
    RaVerdict expected = (lane_rows(lane) + lane_cols(lane) == 0) ? RaVerdict::kUnrepairable
                                                                  : RaVerdict::kRepairable;
    job.cycles = pass_script(RepairWord{}, reads, rng);
    job.check = [lane, expected](const Job& j, const Outcome& o) {
      Expect e(j, lane);
      std::string why = e.hard_problem(o) + e.model_problem(o);
      if (o.verdict != expected) {
        why += std::string("expected ") + ra_verdict_name(expected) + ", seen " +
               ra_verdict_name(o.verdict) + "; ";
      }
      check(why.empty(), j.name, why + (why.empty() ? "" : "word " + word_text(o.word)));
    };
    runner.add(lane, std::move(job));
  }
}

void garbage_memory(Runner& runner) {
  // Every read fails in every bit, one up and one down pass over the instance
  for (int lane = 0; lane < kLanes; lane++) {
    const Shape& s = *kLaneShape[lane];
    Job job;
    job.name = "garbage_memory_" + config_name(lane);
    std::vector<Cycle> reads;
    Bits all = Bits::ones(static_cast<int>(s.width));
    uint32_t words = s.banks * s.rows * s.colmux;
    for (int pass = 0; pass < 2; pass++) {
      for (uint32_t i = 0; i < words; i++) {
        uint32_t w = pass ? words - 1 - i : i;
        Cycle rd;
        rd.valid = true;
        rd.col = w % s.colmux;
        uint32_t row = (w / s.colmux) % s.rows;
        uint32_t bank = w / (s.colmux * s.rows);
        rd.row = row_addr_of(bank, row);
        rd.bits = all;
        reads.push_back(rd);
      }
    }
    Rng rng(0xBAD0 + static_cast<uint64_t>(lane));
    job.cycles = pass_script(RepairWord{}, reads, rng);
    job.check = [lane](const Job& j, const Outcome& o) {
      Expect e(j, lane);
      std::string why = e.hard_problem(o) + e.model_problem(o);
      if (o.verdict != RaVerdict::kUnrepairable) {
        why += std::string("expected unrepairable, seen ") + ra_verdict_name(o.verdict) + "; ";
      }
      check(why.empty(), j.name, why);
    };
    runner.add(lane, std::move(job));
  }
}

// RANDOM FAULT MAPS

struct MapStats {
  uint32_t maps = 0;
  uint32_t seeded = 0;
  uint32_t clean_maps = 0;
  uint32_t exhaustive_repairable = 0;  // including clean maps
  uint32_t repaired = 0;               // of those, clean or repairable verdict
  uint32_t model_repaired = 0;         // the model's verdict on the same maps
  uint32_t false_repairs = 0;
  uint32_t bad_words = 0;
  uint32_t protocol = 0;
  uint32_t model_mismatch = 0;
  uint64_t worst_search = 0;
  std::vector<std::string> misses;
  std::vector<std::string> errors;
};

// One map: row clusters, column clusters and scattered cells, a quarter of
// them on top of a seeded repair, some with a fail on a seeded line.
std::vector<Fault> random_map(int lane, Rng& rng, RepairWord& seed, std::string& kind) {
  const Shape& s = *kLaneShape[lane];
  uint32_t spare_rows = lane_rows(lane);
  uint32_t spare_cols = lane_cols(lane);
  std::vector<Fault> faults;
  seed = RepairWord{};
  kind = "mixed";

  auto random_row = [&]() { return row_addr_of(rng.below(s.banks), rng.below(s.rows)); };
  auto random_fails_on = [&]() -> uint32_t {
    uint32_t p = rng.below(10);
    return p < 6 ? 3 : (p < 8 ? 1 : 2);
  };

  auto cell_on_row = [&](uint32_t row) {
    faults.push_back({{row, rng.below(s.colmux), rng.below(s.width)}, random_fails_on()});
  };
  auto cell_on_bit = [&](uint32_t bit) {
    faults.push_back({{random_row(), rng.below(s.colmux), bit}, random_fails_on()});
  };
  uint32_t lines = spare_rows + spare_cols;
  uint32_t pick = rng.below(100);

  if (pick < 5) {
    kind = "empty";
  } else if (pick < 40) {
    // Lines around the spare count
    kind = "lines";
    uint32_t n = rng.range(lines > 0 ? lines - 1 : 0, lines + 1);
    if (n == 0) n = 1;
    for (uint32_t i = 0; i < n; i++) {
      uint32_t type = rng.below(10);
      if (spare_rows == 0 && type < 4) type = 4 + rng.below(6);
      if (spare_cols == 0 && type >= 4 && type < 8) type = rng.below(4);
      if (type < 4) {
        uint32_t row = random_row();
        for (uint32_t k = rng.range(2, spare_cols + 2); k > 0; k--) cell_on_row(row);
      } else if (type < 8) {
        uint32_t bit = rng.below(s.width);
        for (uint32_t k = rng.range(2, spare_rows + 2); k > 0; k--) cell_on_bit(bit);
      } else {
        cell_on_row(random_row());
      }
    }
  } else if (pick < 75) {
    // Built on a cover with every line under the must-repair threshold. Half
    // of these get one or two stray cells.
    kind = "cover";
    uint32_t rows = rng.below(spare_rows + 1);
    uint32_t cols = rng.below(spare_cols + 1);
    for (uint32_t i = 0; i < rows; i++) {
      uint32_t row = random_row();
      for (uint32_t k = rng.range(1, std::max(spare_cols, 1u)); k > 0; k--) cell_on_row(row);
    }
    for (uint32_t i = 0; i < cols; i++) {
      uint32_t bit = rng.below(s.width);
      for (uint32_t k = rng.range(1, std::max(spare_rows, 1u)); k > 0; k--) cell_on_bit(bit);
    }
    if (rng.chance(50)) {
      kind += "+stray";
      for (uint32_t k = rng.range(1, 2); k > 0; k--) cell_on_row(random_row());
    }
    if (faults.empty()) cell_on_row(random_row());
  } else {
    // Clusters and scattered cells
    kind = "clusters";
    uint32_t row_clusters = rng.below(spare_rows + 2);
    uint32_t col_clusters = rng.below(spare_cols + 2);
    uint32_t scattered = rng.below(4);
    if (row_clusters + col_clusters + scattered == 0) scattered = 1;
    for (uint32_t i = 0; i < row_clusters; i++) {
      uint32_t row = random_row();
      for (uint32_t k = rng.range(1, spare_cols + 2); k > 0; k--) cell_on_row(row);
    }
    for (uint32_t i = 0; i < col_clusters; i++) {
      uint32_t bit = rng.below(s.width);
      for (uint32_t k = rng.range(1, spare_rows + 2); k > 0; k--) cell_on_bit(bit);
    }
    for (uint32_t i = 0; i < scattered; i++) cell_on_row(random_row());
  }

  // Seeded repair from an earlier pass
  if (rng.chance(25) && spare_rows + spare_cols > 0) {
    kind += "+seed";
    for (uint32_t k = 0; k < spare_rows; k++) {
      if (rng.chance(40)) {
        seed.rows[k].en = true;
        seed.rows[k].addr = random_row();
      }
    }
    for (uint32_t k = 0; k < spare_cols; k++) {
      if (rng.chance(40)) {
        seed.cols[k].en = true;
        seed.cols[k].bit = rng.below(s.width);
      }
    }
    // Keep seeded lines distinct, as an applied repair would be
    for (uint32_t k = 1; k < spare_rows; k++) {
      for (uint32_t m = 0; m < k; m++) {
        if (seed.rows[k].en && seed.rows[m].en && seed.rows[k].addr == seed.rows[m].addr) {
          seed.rows[k] = RepairWord::Row{};
        }
      }
    }
    if (spare_cols == 2 && seed.cols[0].en && seed.cols[1].en &&
        seed.cols[0].bit == seed.cols[1].bit) {
      seed.cols[1] = RepairWord::Col{};
    }

    // Usually the earlier repair holds, so faults avoid seeded lines
    bool spare_fails = rng.chance(20);
    std::vector<Fault> kept;
    for (const auto& f : faults) {
      bool on_seed = false;
      for (uint32_t k = 0; k < spare_rows; k++) {
        on_seed |= seed.rows[k].en && seed.rows[k].addr == f.cell.row;
      }
      for (uint32_t k = 0; k < spare_cols; k++) {
        on_seed |= seed.cols[k].en && seed.cols[k].bit == f.cell.bit;
      }
      if (!on_seed) kept.push_back(f);
    }
    faults = kept;
    if (spare_fails) {
      kind += "+spare-fail";
      for (uint32_t k = 0; k < spare_rows; k++) {
        if (seed.rows[k].en) {
          faults.push_back({{seed.rows[k].addr, rng.below(s.colmux), rng.below(s.width)}, 3});
          break;
        }
      }
      for (uint32_t k = 0; k < spare_cols; k++) {
        if (seed.cols[k].en && rng.chance(50)) {
          faults.push_back({{random_row(), rng.below(s.colmux), seed.cols[k].bit}, 1});
          break;
        }
      }
    }
  }
  return faults;
}

void random_maps(Runner& runner, std::vector<MapStats>& stats, uint32_t maps_per_config) {
  for (int lane = 0; lane < kLanes; lane++) {
    Rng rng(0xC0E5FE1Dull * 31 + static_cast<uint64_t>(lane) * 7919);
    for (uint32_t m = 0; m < maps_per_config; m++) {
      RepairWord seed;
      std::string kind;
      std::vector<Fault> faults = random_map(lane, rng, seed, kind);
      Gaps gaps = static_cast<Gaps>(rng.below(3));
      bool noise = rng.chance(20);
      Job job;
      job.name = "map_" + config_name(lane) + "_" + std::to_string(m);
      job.cycles = pass_script(seed, march_reads(*kLaneShape[lane], faults, rng, gaps,
                                                 march_c_reads(rng), noise),
                               rng);
      MapStats* st = &stats[lane];
      job.check = [lane, st, kind](const Job& j, const Outcome& o) {
        Expect e(j, lane);
        st->maps++;
        if (kind.find("seed") != std::string::npos) st->seeded++;
        if (e.cells.empty()) st->clean_maps++;
        st->worst_search = std::max(st->worst_search, o.search);
        bool truth_ok = e.truth() != RaVerdict::kUnrepairable;
        bool seen_ok = o.verdict == RaVerdict::kClean || o.verdict == RaVerdict::kRepairable;
        bool model_ok = e.model.verdict() == RaVerdict::kClean ||
                        e.model.verdict() == RaVerdict::kRepairable;
        std::string detail = j.name + " (" + kind + ", seed " + word_text(e.seed) + "): cells " +
                             cells_text(e.cells);

        // Target: repaired share of the repairable maps, no false repair
        if (truth_ok) {
          st->exhaustive_repairable++;
          if (seen_ok) st->repaired++;
          if (model_ok) st->model_repaired++;
          if (!seen_ok) {
            st->misses.push_back(detail + ", seen " + ra_verdict_name(o.verdict) + ", model " +
                                 ra_verdict_name(e.model.verdict()));
          }
        } else if (seen_ok) {
          st->false_repairs++;
          st->errors.push_back("false repair " + detail + ", word " + word_text(o.word));
        }

        // Legal word for the verdict
        std::string w;
        if (o.verdict == RaVerdict::kRepairable) {
          w = ra_word_problem(e.cells, e.shape.spare_rows, e.shape.spare_cols, e.seed, o.word);
        } else if (o.verdict != RaVerdict::kNotRun && !(o.word == e.seed)) {
          w = "word differs from seed";
        }
        if (!w.empty()) {
          st->bad_words++;
          st->errors.push_back("word " + detail + ": " + w + ", seen " +
                               ra_verdict_name(o.verdict) + " " + word_text(o.word));
        }

        // Ports and timing
        if (o.timeout || !o.protocol.empty() || o.search > e.shape.search_bound()) {
          st->protocol++;
          std::string p = o.timeout ? "watchdog" : "";
          for (const auto& x : o.protocol) p += (p.empty() ? "" : "; ") + x;
          if (o.search > e.shape.search_bound()) {
            p += (p.empty() ? "" : "; ") + std::string("search ") + std::to_string(o.search) +
                 " cycles";
          }
          st->errors.push_back("protocol " + j.name + ": " + p);
        }

        // Verdict and word of the specified algorithm
        std::string m = e.model_problem(o);
        if (!m.empty()) {
          st->model_mismatch++;
          st->errors.push_back("model " + detail + ": " + m + "seen " + ra_verdict_name(o.verdict) +
                               " " + word_text(o.word));
        }
      };
      runner.add(lane, std::move(job));
    }
  }
}

void report_maps(const std::vector<MapStats>& stats, uint32_t maps_per_config) {
  constexpr size_t kMaxLines = 12;
  std::printf("\nconfig  shape                        maps  seeded  clean  exh-repairable  repaired  "
              "rate     model-rate  search  bound\n");
  for (int lane = 0; lane < kLanes; lane++) {
    const MapStats& s = stats[lane];
    double rate = s.exhaustive_repairable ? 100.0 * s.repaired / s.exhaustive_repairable : 0.0;
    double model_rate =
        s.exhaustive_repairable ? 100.0 * s.model_repaired / s.exhaustive_repairable : 0.0;
    std::printf("%-6s  %-27s  %4u  %6u  %5u  %14u  %8u  %6.2f%%  %9.2f%%  %6llu  %5u\n",
                config_name(lane).c_str(), kLaneShape[lane]->name, s.maps, s.seeded,
                s.clean_maps, s.exhaustive_repairable, s.repaired, rate, model_rate,
                static_cast<unsigned long long>(s.worst_search), lane_shape(lane).search_bound());
  }
  for (int lane = 0; lane < kLanes; lane++) {
    const MapStats& s = stats[lane];
    for (size_t i = 0; i < s.misses.size() && i < kMaxLines; i++) {
      std::printf("miss %s\n", s.misses[i].c_str());
    }
    if (s.misses.size() > kMaxLines) {
      std::printf("miss %s: %zu more\n", config_name(lane).c_str(), s.misses.size() - kMaxLines);
    }
    for (size_t i = 0; i < s.errors.size() && i < kMaxLines; i++) {
      std::printf("error %s\n", s.errors[i].c_str());
    }
    if (s.errors.size() > kMaxLines) {
      std::printf("error %s: %zu more\n", config_name(lane).c_str(), s.errors.size() - kMaxLines);
    }
  }
  std::printf("\n");

  for (int lane = 0; lane < kLanes; lane++) {
    const MapStats& s = stats[lane];
    std::string c = config_name(lane);
    char buf[96];
    std::snprintf(buf, sizeof buf, "%u of %u repairable maps repaired", s.repaired,
                  s.exhaustive_repairable);
    // Integer form of repaired >= 98 % of repairable
    check(s.maps == maps_per_config && s.exhaustive_repairable > 0 &&
              s.repaired * 100 >= s.exhaustive_repairable * 98,
          "ra_rate_" + c, buf);
    check(s.false_repairs == 0, "ra_no_false_repair_" + c,
          std::to_string(s.false_repairs) + " unrepairable maps declared repaired");
    check(s.bad_words == 0, "ra_words_" + c, std::to_string(s.bad_words) + " bad words");
    check(s.model_mismatch == 0, "ra_model_" + c,
          std::to_string(s.model_mismatch) + " results differ from the model");
    check(s.protocol == 0, "ra_protocol_" + c,
          std::to_string(s.protocol) + " maps with port, timing or watchdog errors");
  }
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t maps_per_config = 2000;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("--maps=", 0) == 0) {
      maps_per_config = static_cast<uint32_t>(std::atoi(a.c_str() + 7));
    }
  }

  Bench bench(argc, argv);

  int seen_errors = 0;
  auto assertions = [&](const std::string& phase) {
    int n = bench.errors() - seen_errors;
    seen_errors = bench.errors();
    check(n == 0, "rtl_assertions_" + phase, std::to_string(n) + " failed RTL assertions");
  };

  // LANE SHAPES
  {
    bool ok = true;
    for (int l = 0; l < kLanes; l++) {
      const Shape& s = *kLaneShape[l];
      ok &= get_field(bench.top().o_lane_width, l * 8, 8) == s.width;
      ok &= get_field(bench.top().o_lane_spare_rows, l * 3, 3) == lane_rows(l);
      ok &= get_field(bench.top().o_lane_spare_cols, l * 2, 2) == lane_cols(l);
      ok &= get_field(bench.top().o_lane_bank_w, l * 2, 2) == s.bank_w;
      ok &= get_field(bench.top().o_lane_row_w, l * 5, 5) == s.row_w;
    }
    check(ok, "lane_shapes", "SystemVerilog lane table differs from the C++ one");
  }

  // RESET VALUES
  bench.reset(4);
  {
    bool ok = true;
    for (int l = 0; l < kLanes; l++) ok &= !bench.busy(l) && !bench.valid(l);
    bench.edge();
    for (int l = 0; l < kLanes; l++) ok &= !bench.busy(l) && !bench.valid(l);
    check(ok, "reset_values", "o_busy or o_valid high after reset");
    assertions("reset");
  }

  Runner runner(bench);

  // DIRECTED CASES
  {
    Rng rng(0xD1EC7ED);
    dr5_store(runner, rng);
    one_spare_kind(runner, rng);
    faulty_spares(runner, rng);
    port_rules(runner);
    long_searches(runner, rng);
    dr6_seed_kept(runner, rng);
    last_word_down(runner, rng);
    bool ok = runner.run(2000000);
    check(ok, "directed_watchdog", "directed cases did not finish");
    assertions("directed");
  }

  // PASS START IN THE MIDDLE OF A SEARCH
  {
    Rng rng(0x5EA7C4);
    for (int lane = 0; lane < kLanes; lane++) {
      if (lane_rows(lane) == 0 || lane_cols(lane) == 0) continue;
      for (uint32_t delay : {0u, 1u, 3u, 8u}) {
        const Shape& s = *kLaneShape[lane];
        // First pass: scattered cells that leave the search real work
        std::vector<Fault> first;
        uint32_t n = lane_rows(lane) + lane_cols(lane);
        for (uint32_t k = 0; k < n; k++) {
          first.push_back({{row_addr_of(0, 3 + 11 * k), k % s.colmux, (5 * k + 1) % s.width}, 3});
        }
        // Second pass: one cell on a new row with a seeded column
        RepairWord seed2 = repair_word({}, {{0, s.width - 1}});
        std::vector<Fault> second = {{{row_addr_of(0, 2), 0, 0}, 3}};
        Job job;
        job.name = (delay ? "restart_mid_search_" : "restart_mid_pass_") + config_name(lane) +
                   "_d" + std::to_string(delay);
        job.cycles = pass_script(RepairWord{}, march_reads(s, first, rng, Gaps::kBackToBack,
                                                           march_c_reads(rng)),
                                 rng);
        // Without a delay the restart comes before the seal, in mid-pass
        if (delay == 0) job.cycles.pop_back();
        for (uint32_t d = 0; d < delay; d++) job.cycles.push_back(Cycle{});
        auto more = pass_script(seed2, march_reads(s, second, rng, Gaps::kIdle, march_c_reads(rng)),
                                rng);
        job.cycles.insert(job.cycles.end(), more.begin(), more.end());
        job.check = [lane, delay](const Job& j, const Outcome& o) {
          Expect e(j, lane);
          std::string why = e.hard_problem(o) + e.model_problem(o);
          if (o.verdict != RaVerdict::kRepairable) {
            why += std::string("expected repairable, seen ") + ra_verdict_name(o.verdict) + "; ";
          }
          if (delay > 0 && !o.busy_at_restart) {
            std::printf("note %s: search already over at the restart\n", j.name.c_str());
          }
          check(why.empty(), j.name, why + (why.empty() ? "" : "word " + word_text(o.word)));
        };
        runner.add(lane, std::move(job));
      }
    }

    // Restart on every cycle of the search, followed by a pass whose only fail
    // promotes a row. That pass starts no search of its own, so a cover left
    // over from the dropped search would reach its word.
    struct Sweep {
      uint32_t planned = 0;
      uint32_t runs = 0;
      uint32_t busy = 0;  // restarts that found o_busy high
      std::vector<std::string> errors;
    };
    std::vector<Sweep> sweeps(kLanes);
    for (int lane = 0; lane < kLanes; lane++) {
      uint32_t rows = lane_rows(lane);
      uint32_t cols = lane_cols(lane);
      if (rows == 0 || cols == 0) continue;

      // First pass: C cells on each of rows 1 to R, each on its own bit, so
      // every candidate set of the search is a cover
      std::vector<Cycle> first = {start_cycle(RepairWord{})};
      uint32_t bit = 3;
      for (uint32_t i = 1; i <= rows; i++) {
        for (uint32_t k = 0; k < cols; k++, bit += 2) {
          first.push_back(fail_read(row_addr_of(0, i), k, {bit}));
        }
      }
      first.push_back(seal_cycle());

      // Second pass: C + 1 failing bits on row 7
      Cycle promote = fail_read(row_addr_of(0, 7), 0, {});
      for (uint32_t b = 0; b <= cols; b++) promote.bits.set(static_cast<int>(b), true);
      std::vector<Cycle> second = {start_cycle(RepairWord{}), Cycle{}, promote, seal_cycle()};

      // From the cycle after the seal to the first one after o_valid at the bound
      uint32_t last = lane_shape(lane).search_bound() + 1;
      for (uint32_t delay = 1; delay <= last; delay++) {
        Job job;
        job.name = "restart_sweep_" + config_name(lane) + "_d" + std::to_string(delay);
        job.cycles = first;
        job.cycles.insert(job.cycles.end(), delay - 1, Cycle{});
        job.cycles.insert(job.cycles.end(), second.begin(), second.end());
        Sweep* sweep = &sweeps[lane];
        sweep->planned++;
        job.check = [lane, delay, sweep](const Job& j, const Outcome& o) {
          Expect e(j, lane);
          std::string why = e.hard_problem(o) + e.model_problem(o);
          if (e.truth() != RaVerdict::kRepairable) {
            why += std::string("bench: exhaustive check gives ") + ra_verdict_name(e.truth()) +
                   "; ";
          }
          if (o.verdict != RaVerdict::kRepairable) {
            why += std::string("expected repairable, seen ") + ra_verdict_name(o.verdict) + "; ";
          }
          sweep->runs++;
          if (o.busy_at_restart) sweep->busy++;
          if (!why.empty()) {
            sweep->errors.push_back("d" + std::to_string(delay) + " " + why + "word " +
                                    word_text(o.word));
          }
        };
        runner.add(lane, std::move(job));
      }
    }

    bool ok = runner.run(200000);
    check(ok, "restart_watchdog", "restart cases did not finish");
    assertions("restart");

    // One result per lane, with the first failing delays
    for (int lane = 0; lane < kLanes; lane++) {
      const Sweep& w = sweeps[lane];
      if (w.planned == 0) continue;
      std::string detail = std::to_string(w.errors.size()) + " of " + std::to_string(w.runs) +
                           " delays failed, " + std::to_string(w.planned) + " planned, " +
                           std::to_string(w.busy) + " restarts while busy";
      for (size_t i = 0; i < w.errors.size() && i < 3; i++) detail += " | " + w.errors[i];
      check(w.runs == w.planned && w.errors.empty(), "restart_sweep_" + config_name(lane), detail);
    }
  }

  // RESET IN THE MIDDLE OF A SEARCH
  // Every lane gets a pass sealed in the same cycle, and the reset comes two
  // cycles later. The interrupted results are not checked, only the outputs
  // after the reset and a fresh pass on every lane.
  {
    Rng rng(0x4E5E7);
    std::vector<std::vector<Cycle>> reads(kLanes);
    size_t longest = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      const Shape& s = *kLaneShape[lane];
      std::vector<Fault> faults;
      for (uint32_t k = 0; k < 3; k++) faults.push_back({{row_addr_of(0, 9 + k), 0, k}, 3});
      reads[lane] = march_reads(s, faults, rng, Gaps::kBackToBack, march_c_reads(rng));
      longest = std::max(longest, reads[lane].size());
    }
    Cycle start;
    start.start = true;
    for (int lane = 0; lane < kLanes; lane++) bench.drive(lane, start);
    bench.edge();
    for (size_t i = 0; i < longest; i++) {
      for (int lane = 0; lane < kLanes; lane++) {
        bench.drive(lane, i < reads[lane].size() ? reads[lane][i] : Cycle{});
      }
      bench.edge();
    }
    Cycle seal;
    seal.seal = true;
    for (int lane = 0; lane < kLanes; lane++) bench.drive(lane, seal);
    bench.edge();
    bench.idle_all();
    bench.edge();
    bool any_busy = false;
    for (int lane = 0; lane < kLanes; lane++) any_busy |= bench.busy(lane);
    if (!any_busy) std::printf("note reset_mid_search: no lane was busy at the reset\n");
    bench.reset(3);
    bool quiet = true;
    for (int lane = 0; lane < kLanes; lane++) quiet &= !bench.busy(lane) && !bench.valid(lane);
    check(quiet, "reset_mid_search_outputs", "o_busy or o_valid high after reset");

    // The new passes start in the first cycle after the reset

    for (int lane = 0; lane < kLanes; lane++) {
      std::vector<Fault> faults = {{{row_addr_of(0, 50), 1, 2}, 3}};
      RaVerdict expected = (lane_rows(lane) + lane_cols(lane) == 0) ? RaVerdict::kUnrepairable
                                                                    : RaVerdict::kRepairable;
      runner.add(lane, directed("after_reset_" + config_name(lane), lane, RepairWord{}, faults,
                                rng, Gaps::kBackToBack, true, expected));
    }
    runner.start_now();
    bool ok = runner.run(200000);
    check(ok, "after_reset_watchdog", "passes after reset did not finish");
    assertions("reset_mid_search");
  }

  // GARBAGE MEMORY
  {
    garbage_memory(runner);
    bool ok = runner.run(2000000);
    check(ok, "garbage_watchdog", "garbage passes did not finish");
    assertions("garbage");
  }

  // RANDOM FAULT MAPS
  // Mutant runs pass --maps=0 to run the directed cases alone
  std::vector<MapStats> stats(kLanes);
  if (maps_per_config > 0) {
    random_maps(runner, stats, maps_per_config);
    bool ok = runner.run(200ull * maps_per_config * 20 + 100000);
    check(ok, "random_watchdog", "random maps did not finish");
    assertions("random");
    report_maps(stats, maps_per_config);
  }

  // SEARCH TIME
  {
    uint64_t worst = runner.worst_search();
    std::printf("worst search time seen: %llu cycles from seal to o_valid over all lanes, "
                "bound %u for four spare rows and two spare columns\n",
                static_cast<unsigned long long>(worst), lane_shape(lane_of(4, 2)).search_bound());
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

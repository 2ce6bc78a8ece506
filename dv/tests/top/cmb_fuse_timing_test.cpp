#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "cmb_fuse_image.h"
#include "cmb_harness.h"
#include "cmb_repair_common.h"
#include "cmb_test_common.h"

using namespace cmb;
using namespace cmb::test;

namespace {

// FUSE_CMD AND FUSE_STATUS
constexpr uint32_t kLoadCommand = 1u << 0;
constexpr uint32_t kProgramCommand = 1u << 1;
constexpr uint32_t kStatusPending = 1u << 1;
constexpr uint32_t kStatusApplied = 1u << 5;
constexpr uint32_t kLoadFields = 0xFFCu;  // bits 2 to 11, set by loads only

uint32_t sense_width(uint32_t value) { return std::max<uint32_t>(value & 0xFFu, 1); }
uint32_t pulse_width(uint32_t value) { return std::max<uint32_t>(value & 0xFFFFu, 1); }

// PORT OPERATIONS
enum class Kind { kSense, kPulse };

const char* kind_name(Kind kind) { return kind == Kind::kSense ? "strobe" : "pulse"; }

struct Operation {
  Kind kind = Kind::kSense;
  uint64_t start = 0;  // first cycle high
  uint32_t length = 0;
  uint32_t addr = 0;
  uint32_t bit = 0;
  bool open = true;
  uint64_t end() const { return start + length - 1; }
};

// A write of FUSE_SENSE or FUSE_PULSE, seen from one cycle of [first, last].
// An APB write is seen from R - 3 cycles before its o_pready cycle, so first and
// last are equal. The window function returns them once the transfers that
// bound them have ended.
struct TimingWrite {
  Kind kind = Kind::kPulse;
  uint32_t old_length = 0;
  uint32_t new_length = 0;
  std::function<bool(uint64_t&, uint64_t&)> window;
  bool known = false;
  uint64_t first = 0;
  uint64_t last = 0;

  bool settle() {
    if (!known && window) known = window(first, last);
    return known;
  }
};

// Length an operation must have. It takes the register as it stands in the
// cycle before it rises, so one that rises in or before the cycle from which
// the write is seen keeps the old length and every later one has the new
// length. Only a TAP write, known to a window of cycles, leaves either length
// for an operation that rises inside the window.
enum class Expect { kOld, kNew, kEither };

const char* expect_name(Expect expect) {
  return expect == Expect::kOld ? "old" : (expect == Expect::kNew ? "new" : "either");
}

// PORT WATCH
// Records every strobe and pulse seen at the pins and checks the port rules in
// every cycle. The macro model is kept at the length each operation must have,
// so it returns data in the right strobe cycle and blows a bit only on a pulse
// of that length.
class PortWatch {
 public:
  explicit PortWatch(Harness& h) { h.add_monitor([this](Harness& edge) { sample(edge); }); }

  std::vector<Operation> operations;
  std::vector<size_t> of_kind[2];
  std::vector<std::string> breaches;
  std::shared_ptr<TimingWrite> write;

  void reset(uint32_t sense, uint32_t pulse) {
    operations.clear();
    of_kind[0].clear();
    of_kind[1].clear();
    write.reset();
    base_[0] = sense_width(sense);
    base_[1] = pulse_width(pulse);
    open_[0] = open_[1] = -1;
  }

  size_t count(Kind kind) const { return of_kind[index(kind)].size(); }
  const Operation& nth(Kind kind, size_t n) const { return operations[of_kind[index(kind)][n]]; }
  bool open(Kind kind) const { return open_[index(kind)] >= 0; }
  uint32_t base(Kind kind) const { return base_[index(kind)]; }

  // An APB write that has not ended when an operation rises is seen after it
  Expect expect(const Operation& op) {
    if (!write || write->kind != op.kind || !write->settle()) return Expect::kOld;
    if (op.start <= write->first) return Expect::kOld;
    if (op.start > write->last) return Expect::kNew;
    return Expect::kEither;
  }

  uint32_t length_of(Expect expect, Kind kind) const {
    const bool changed = write && write->kind == kind;
    return expect == Expect::kNew && changed ? write->new_length : base(kind);
  }

 private:
  uint32_t base_[2] = {kFuseSenseReset, kFusePulseReset};
  long open_[2] = {-1, -1};
  bool sense_prev_ = false;
  bool pgm_prev_ = false;

  static int index(Kind kind) { return kind == Kind::kSense ? 0 : 1; }

  void breach(uint64_t cycle, const std::string& what) {
    if (breaches.size() < 20) breaches.push_back("cycle " + std::to_string(cycle) + ": " + what);
  }

  void sample(Harness& edge) {
    Vcmb_tb_top& dut = edge.dut();
    const uint64_t cycle = edge.cycle() + 1;
    const bool sense = dut.o_fuse_sense;
    const bool pgm = dut.o_fuse_pgm;
    if (sense && pgm) breach(cycle, "o_fuse_sense and o_fuse_pgm high together");
    if ((sense && !sense_prev_ && pgm_prev_) || (pgm && !pgm_prev_ && sense_prev_)) {
      breach(cycle, "no low cycle between operations");
    }
    track(edge, Kind::kSense, sense, dut.o_fuse_addr, 0, cycle);
    track(edge, Kind::kPulse, pgm, dut.o_fuse_addr, dut.o_fuse_bit, cycle);
    sense_prev_ = sense;
    pgm_prev_ = pgm;
  }

  void track(Harness& edge, Kind kind, bool high, uint32_t addr, uint32_t bit, uint64_t cycle) {
    long& current = open_[index(kind)];
    if (high && current < 0) {
      Operation op;
      op.kind = kind;
      op.start = cycle;
      op.length = 1;
      op.addr = addr;
      op.bit = bit;
      operations.push_back(op);
      current = static_cast<long>(operations.size() - 1);
      of_kind[index(kind)].push_back(operations.size() - 1);
      // The model drives the word in the last strobe cycle, so it needs the length now
      if (kind == Kind::kSense) edge.fuse().sense_cycles = length_of(expect(op), kind);
      return;
    }
    if (high) {
      Operation& op = operations[current];
      if (op.addr != addr) breach(cycle, std::string("o_fuse_addr changed during a ") + kind_name(kind));
      if (kind == Kind::kPulse && op.bit != bit) breach(cycle, "o_fuse_bit changed during a pulse");
      ++op.length;
      // An APB write is placed only by its response, R - 3 cycles after it is
      // seen, so a strobe that rises in between learns its length here. Both
      // lengths of a case must be at least R - 2 for the model to get it in time.
      if (kind == Kind::kSense) edge.fuse().sense_cycles = length_of(expect(op), kind);
      return;
    }
    if (current < 0) return;
    Operation& op = operations[current];
    op.open = false;
    current = -1;
    if (kind == Kind::kPulse) {
      // The model checks the pulse at the next edge. Where a TAP write leaves
      // either length it takes the one seen, so that it blows the bit.
      const Expect expect_now = expect(op);
      uint32_t length = length_of(expect_now, kind);
      if (expect_now == Expect::kEither && write &&
          (op.length == write->old_length || op.length == write->new_length)) {
        length = op.length;
      }
      edge.fuse().pulse_cycles = length;
    }
  }
};

// BENCH
struct Rig {
  explicit Rig(uint64_t seed) : h(make_harness(seed, kTrafficCycles)) {
    watch = std::make_unique<PortWatch>(*h);
    for (int i = 0; i < h->num_inst(); ++i) spares.push_back({h->shape(i).spare_rows, h->shape(i).spare_cols});
    chain_len = chain_length(*h);
    load_fields = read_ok(*h, Master::kApb, kFuseStatus) & kLoadFields;
    watch->reset(kFuseSenseReset, kFusePulseReset);
  }
  ~Rig() { case_cycles = h->cycle(); }

  std::unique_ptr<Harness> h;
  std::unique_ptr<PortWatch> watch;
  std::vector<fuse::InstSpares> spares;
  uint32_t chain_len = 0;
  uint32_t load_fields = 0;  // FUSE_STATUS bits 2 to 11 of the last load

  // Timing registers with FUSE_RETRY at 0, so a pulse of the wrong length fails
  // verify at once instead of being pulsed again
  void timing(uint32_t sense, uint32_t pulse) {
    set_fuse_timing(*h, sense, pulse, 0);
    watch->reset(sense, pulse);
  }

  uint32_t status() { return read_ok(*h, Master::kApb, kFuseStatus); }

  uint32_t wait_idle(uint64_t limit) {
    const uint64_t end = h->cycle() + limit;
    uint32_t seen = status();
    while ((seen & kFsBusy) && h->cycle() < end) {
      h->clock(32);
      seen = status();
    }
    check(!(seen & kFsBusy), "fuse controller still busy %llu cycles after the command",
          static_cast<unsigned long long>(limit));
    return seen;
  }
};

// Cycles allowed for a command. A load or scan reads each word at most once in
// S + 3 cycles, and a rotation adds at most CHAIN_LEN + 16. The specification
// gives no figure for writing, so each word written is allowed two reads and
// each bit its pulse and three cycles more.
uint64_t command_bound(const Rig& rig, uint32_t sense, uint32_t pulse, uint32_t words, uint32_t bits) {
  const uint64_t reads = 256ull * (sense_width(sense) + 3) + 4;
  const uint64_t rotations = 4ull * (rig.chain_len + 16);
  return reads + rotations + 2ull * words * (sense_width(sense) + 3) + bits * (pulse_width(pulse) + 3);
}

// TIMING WRITES
// APB write and, when read_back is set, a read of the same register in the next
// transfer
struct ApbWrite {
  size_t write = 0;
  size_t read = 0;
  bool read_back = false;
};

std::shared_ptr<TimingWrite> timing_write(Kind kind, uint32_t old_length, uint32_t new_length) {
  auto write = std::make_shared<TimingWrite>();
  write->kind = kind;
  write->old_length = old_length;
  write->new_length = new_length;
  return write;
}

ApbWrite post_timing_write(Rig& rig, TimingWrite& write, uint32_t addr, uint32_t value, bool read_back) {
  Harness& h = *rig.h;
  ApbWrite posted;
  posted.write = h.apb().post({true, addr, value});
  posted.read_back = read_back;
  if (read_back) posted.read = h.apb().post({false, addr});
  const size_t index = posted.write;
  write.window = [&h, index](uint64_t& first, uint64_t& last) {
    const ApbBfm::Transfer& transfer = h.apb().results()[index];
    if (!transfer.done) return false;
    first = apb_accepted(h, transfer);
    last = first;
    return true;
  };
  return posted;
}

void check_apb_write(Rig& rig, const ApbWrite& posted, uint32_t value, const std::string& label) {
  Harness& h = *rig.h;
  h.apb().wait_idle();
  const ApbBfm::Transfer& write = h.apb().results()[posted.write];
  check(write.done && !write.slverr && !write.timeout, "%s: write refused (pslverr %d, timeout %d)",
        label.c_str(), write.slverr, write.timeout);
  check(write.waits <= 2 * reg_lat(h), "%s: write waited %u cycles in the access phase", label.c_str(), write.waits);
  if (!posted.read_back) return;
  const ApbBfm::Transfer& read = h.apb().results()[posted.read];
  check(read.done && !read.slverr && read.rdata == value, "%s: read right after the write gave 0x%x, expected 0x%x",
        label.c_str(), read.rdata, value);
}

// Releases a TAP write parked in Pause-DR while APB reads of the same register run
// back to back. The release cannot be aimed at an i_clk cycle, so the write is
// bracketed instead. A read that returns the old value was performed before the
// write was seen, and the first that returns the new one in or after the cycle
// it was seen. Returns the REGACC response.
RegResult release_tap_write(Rig& rig, TimingWrite& write, uint32_t addr, uint32_t value) {
  Harness& h = *rig.h;
  const size_t first_read = h.apb().results().size();
  for (int n = 0; n < 64; ++n) h.apb().post({false, addr});
  const uint64_t released = h.cycle();
  write.window = [&h, first_read, value, released](uint64_t& first, uint64_t& last) {
    const std::vector<ApbBfm::Transfer>& results = h.apb().results();
    uint64_t lower = released + 1;
    for (size_t n = first_read; n < results.size(); ++n) {
      const ApbBfm::Transfer& read = results[n];
      if (!read.done) return false;
      if (read.rdata != value) {
        lower = std::max(lower, apb_performed(h, read) + 1);
        continue;
      }
      first = lower;
      last = apb_performed(h, read);
      return true;
    }
    return false;
  };
  h.tap().unpark();
  h.run_until([&write] { return write.settle(); }, 1000);
  h.tap().idle(h.tap().min_idle);
  RegResult response = TapBfm::decode(h.tap().poll());
  for (int n = 0; n < h.tap().max_polls && response.pending; ++n) {
    h.tap().idle(h.tap().min_idle);
    response = TapBfm::decode(h.tap().poll());
  }
  response.timeout = response.pending;
  h.apb().wait_idle();

  // Once the new value shows, every later read returns it
  bool seen_new = false;
  for (size_t n = first_read; n < h.apb().results().size(); ++n) {
    const ApbBfm::Transfer& read = h.apb().results()[n];
    check(read.done && !read.slverr, "APB read %zu of 0x%03x beside the TAP write failed", n - first_read, addr);
    if (seen_new) {
      check(read.rdata == value, "APB read %zu went back to 0x%x after the TAP write", n - first_read, read.rdata);
    }
    seen_new |= read.rdata == value;
  }
  check(seen_new, "no APB read returned the value of the TAP write");
  return response;
}

// LENGTH AND PORT CHECKS
// The operation in flight ran in every cycle from which the write may be seen
void check_in_flight(Rig& rig, Kind kind, size_t n, const std::string& label) {
  const PortWatch& watch = *rig.watch;
  const std::shared_ptr<TimingWrite>& write = watch.write;
  if (write) write->settle();
  check(write && write->known, "%s: cycle of the write unknown", label.c_str());
  check(watch.count(kind) > n, "%s: %s %zu never started", label.c_str(), kind_name(kind), n);
  if (!write || !write->known || watch.count(kind) <= n) return;
  const Operation& op = watch.nth(kind, n);
  const long long first = static_cast<long long>(write->first) - static_cast<long long>(op.start);
  const long long last = static_cast<long long>(write->last) - static_cast<long long>(op.start);
  if (first == last) {
    note("%s: write seen from cycle %+lld of %s %zu, which is %u cycles", label.c_str(), first, kind_name(kind), n,
         op.length);
  } else {
    note("%s: write seen from a cycle in %+lld to %+lld of %s %zu, which is %u cycles", label.c_str(), first, last,
         kind_name(kind), n, op.length);
  }
  check(op.start <= write->first && write->last <= op.end(),
        "%s: write seen from cycle %llu to %llu, outside %s %zu (cycles %llu to %llu)", label.c_str(),
        static_cast<unsigned long long>(write->first), static_cast<unsigned long long>(write->last),
        kind_name(kind), n,
        static_cast<unsigned long long>(op.start), static_cast<unsigned long long>(op.end()));
}

// Every strobe and pulse against the length in force as it rose. Returns the
// operations that a TAP write leaves with either length.
size_t check_lengths(Rig& rig, const std::string& label) {
  PortWatch& watch = *rig.watch;
  size_t either = 0;
  int printed = 0;
  for (const Kind kind : {Kind::kSense, Kind::kPulse}) {
    for (size_t n = 0; n < watch.count(kind); ++n) {
      const Operation& op = watch.nth(kind, n);
      const Expect expect = watch.expect(op);
      bool good = false;
      if (expect == Expect::kEither) {
        ++either;
        good = op.length == watch.write->old_length || op.length == watch.write->new_length;
      } else {
        good = op.length == watch.length_of(expect, kind);
      }
      check(!op.open, "%s: %s %zu still high at the end", label.c_str(), kind_name(kind), n);
      if (!good && ++printed <= 6) {
        check(false, "%s: %s %zu (cycle %llu, word %u) is %u cycles, expected the %s length %u", label.c_str(),
              kind_name(kind), n, static_cast<unsigned long long>(op.start), op.addr, op.length,
              expect_name(expect), watch.length_of(expect, kind));
      } else if (!good) {
        check(false, "%s: %s %zu of wrong length", label.c_str(), kind_name(kind), n);
      }
    }
  }
  return either;
}

void check_port(Rig& rig, const std::string& label) {
  for (const std::string& breach : rig.watch->breaches) check(false, "%s: %s", label.c_str(), breach.c_str());
  rig.watch->breaches.clear();
  FuseBfm& fuse = rig.h->fuse();
  for (const std::string& line : fuse.violation_log) check(false, "%s: macro model: %s", label.c_str(), line.c_str());
  check(fuse.violations == 0, "%s: %llu port breaches seen by the macro model", label.c_str(),
        static_cast<unsigned long long>(fuse.violations));
  check(fuse.redundant_pulses == 0, "%s: %llu pulses on bits already set", label.c_str(),
        static_cast<unsigned long long>(fuse.redundant_pulses));
}

// REPAIR TO BURN
// A stuck cell on instance 3 takes a spare column and one on instance 6 a spare
// row, so the segment holds two records
struct Burn {
  uint32_t sel = 0;
  std::vector<fuse::Record> records;
  std::vector<uint32_t> data;                        // segment words
  std::vector<std::pair<uint32_t, uint32_t>> bits;   // word and bit of every pulse, in order
};

Burn prepare_burn(Rig& rig) {
  Harness& h = *rig.h;
  Burn burn;
  burn.sel = (1u << 3) | (1u << 6);
  h.mem(3).add_fault("<x/1> " + std::to_string(h.shape(3).pack(0, 20, 1)) + ":5");
  h.mem(6).add_fault("<x/1> " + std::to_string(h.shape(6).pack(1, 9, 2)) + ":30");

  std::vector<MemModel> copies = snapshot(h);
  const PassPrediction pass = predict_pass(h, copies, kMarchCm, burn.sel, applied_words(h));
  for (int i = 0; i < h.num_inst(); ++i) {
    if (pass.verdict[i] == RaVerdict::kRepairable) {
      burn.records.push_back({static_cast<uint32_t>(i), pass.word[i]});
    }
  }
  check(burn.records.size() == 2, "model gives %zu repairable instances, expected 2", burn.records.size());

  RunSpec spec;
  spec.mode = kMarchCm;
  spec.inst_sel = burn.sel;
  spec.timeout_cycles = 2 * march_cm_bound(h, burn.sel);
  const RunResult run = h.run(spec);
  check(!run.start_refused && !run.timeout, "March C- on 0x%x: refused %d, no done %d", burn.sel, run.start_refused,
        run.timeout);
  const uint64_t end = h.cycle() + 50000;
  uint32_t ra_status = read_ok(h, Master::kApb, kRaStatus);
  while (!(ra_status & kRaValid) && h.cycle() < end) {
    h.clock(16);
    ra_status = read_ok(h, Master::kApb, kRaStatus);
  }
  check(ra_status & kRaValid, "RA_STATUS.valid not set after the run");

  burn.data = fuse::segment_data(burn.records);
  for (uint32_t w = 0; w < burn.data.size(); ++w) {
    const uint64_t raw = fuse::encode(burn.data[w]);
    for (uint32_t b = 0; b < static_cast<uint32_t>(fuse::kWordBits); ++b) {
      if ((raw >> b) & 1u) burn.bits.push_back({w, b});
    }
  }
  return burn;
}

// Pulse index three into the word with the most bits, so that two pulses of the
// same word come before it and one after
size_t middle_pulse(const Burn& burn) {
  uint32_t best_word = 0;
  size_t best = 0;
  for (uint32_t w = 0; w < burn.data.size(); ++w) {
    const size_t bits = static_cast<size_t>(__builtin_popcountll(fuse::encode(burn.data[w])));
    if (bits > best) {
      best = bits;
      best_word = w;
    }
  }
  size_t first = 0;
  while (burn.bits[first].first != best_word) ++first;
  return first + 3;
}

uint64_t burn_bound(const Rig& rig, const Burn& burn, uint32_t sense, uint32_t pulse) {
  return command_bound(rig, sense, pulse, static_cast<uint32_t>(burn.data.size()),
                       static_cast<uint32_t>(burn.bits.size()));
}

// PROGRAM on a blank array. The hook runs once the write is accepted and places
// the timing write.
uint32_t run_program(Rig& rig, uint64_t bound, const std::function<void()>& during,
                     const std::string& label) {
  Harness& h = *rig.h;
  h.fuse().clear();
  const uint64_t accepted = apb_write_cycle(h, kFuseCmd, kProgramCommand);
  check(accepted != 0, "%s: PROGRAM refused", label.c_str());
  if (accepted == 0) return 0;
  if (during) during();
  return rig.wait_idle(bound);
}

// Image, pulse order, status and interrupt after a PROGRAM of the burn
void check_burned(Rig& rig, const Burn& burn, uint32_t status, const std::string& label) {
  Harness& h = *rig.h;
  const char* text = label.c_str();
  check(!(status & (kFsBusy | kStatusPending)) && result_of(status) == kResOk &&
            (status & kLoadFields) == rig.load_fields,
        "%s: FUSE_STATUS 0x%04x, expected result ok and load fields 0x%03x", text, status, rig.load_fields);
  const fuse::LoadResult scan = fuse::load(fuse::Array{}, rig.spares);
  const uint32_t image = read_ok(h, Master::kApb, kFuseImage);
  check(image == scan.fuse_image_reg(), "%s: FUSE_IMAGE 0x%08x, model of the scan 0x%08x", text, image,
        scan.fuse_image_reg());

  for (uint32_t w = 0; w < static_cast<uint32_t>(fuse::kWords); ++w) {
    const uint64_t want = w < burn.data.size() ? fuse::encode(burn.data[w]) : 0;
    check(h.fuse().array[w] == want, "%s: word %u is %s, expected %s", text, w,
          fuse::hex_word(h.fuse().array[w]).c_str(), fuse::hex_word(want).c_str());
  }

  // Words in address order, target bits lowest first
  const PortWatch& watch = *rig.watch;
  check(watch.count(Kind::kPulse) == burn.bits.size(), "%s: %zu pulses, expected %zu", text, watch.count(Kind::kPulse),
        burn.bits.size());
  int wrong = 0;
  for (size_t n = 0; n < std::min(watch.count(Kind::kPulse), burn.bits.size()); ++n) {
    const Operation& op = watch.nth(Kind::kPulse, n);
    if ((op.addr != burn.bits[n].first || op.bit != burn.bits[n].second) && ++wrong <= 4) {
      check(false, "%s: pulse %zu on word %u bit %u, expected word %u bit %u", text, n, op.addr, op.bit,
            burn.bits[n].first, burn.bits[n].second);
    }
  }

  const uint32_t irq = read_ok(h, Master::kApb, kIrqStatus);
  check(irq & kIrqFuse, "%s: IRQ_STATUS.fuse not set (0x%x)", text, irq);
  write_ok(h, Master::kApb, kIrqStatus, kIrqFuse);
}

// LOAD of what was burnt: the model applies the two records
void load_burned(Rig& rig, const Burn& burn, const std::string& label) {
  Harness& h = *rig.h;
  const char* text = label.c_str();
  const fuse::LoadResult model = fuse::load(h.fuse().array, rig.spares);
  check(model.image == fuse::LoadResult::Class::kGood && model.applied == fuse::merge({burn.records}, rig.spares),
        "%s: model of the burnt image: %s", text, model.reason.c_str());
  rig.watch->reset(h.fuse().sense_cycles, h.fuse().pulse_cycles);
  h.fuse().violations = 0;
  h.fuse().violation_log.clear();
  const uint32_t sense = h.fuse().sense_cycles;
  check(apb_write_cycle(h, kFuseCmd, kLoadCommand) != 0, "%s: LOAD refused", text);
  const uint32_t status = rig.wait_idle(command_bound(rig, sense, 1, 0, 0));
  check(result_of(status) == kResOk && (status & kStatusApplied) && attempts_of(status) == 1,
        "%s: FUSE_STATUS 0x%04x after LOAD", text, status);
  rig.load_fields = status & kLoadFields;
  const uint32_t image = read_ok(h, Master::kApb, kFuseImage);
  check(image == model.fuse_image_reg(), "%s: FUSE_IMAGE 0x%08x, model 0x%08x", text, image, model.fuse_image_reg());
  for (int i = 0; i < h.num_inst(); ++i) {
    check(h.mem_port(i).repair == model.applied[i], "%s: o_mem_repair of instance %d is %s, model %s", text, i,
          text_of(h.mem_port(i).repair).c_str(), text_of(model.applied[i]).c_str());
  }
  check(rig.watch->count(Kind::kPulse) == 0, "%s: LOAD pulsed", text);
  check_lengths(rig, text);
  check_port(rig, text);
  write_ok(h, Master::kApb, kIrqStatus, kIrqFuse);
}

// FUSE_PULSE WRITTEN IN MID-PULSE

// The write is posted in cycle +2 of pulse k, so it is served in +5 and seen
// from +8, and its read-back ends in +7 + 2R. The pulse must still be high in
// the cycle after, which 24 cycles cover for R up to 7.
void test_pulse_write_apb() {
  Rig rig(901);
  Harness& h = *rig.h;
  const Burn burn = prepare_burn(rig);
  const uint32_t old_pulse = 24;
  const uint32_t new_pulse = 32;
  arm(h, case_bound(burn_bound(rig, burn, 3, new_pulse) + command_bound(rig, 3, 1, 0, 0)));
  rig.timing(3, old_pulse);
  const size_t k = middle_pulse(burn);

  const uint32_t status = run_program(rig, burn_bound(rig, burn, 3, new_pulse), [&] {
    h.run_until([&] { return rig.watch->count(Kind::kPulse) > k; }, burn_bound(rig, burn, 3, old_pulse));
    h.clock(3);
    auto write = timing_write(Kind::kPulse, old_pulse, new_pulse);
    rig.watch->write = write;
    const ApbWrite posted = post_timing_write(rig, *write, kFusePulse, new_pulse, true);
    check_apb_write(rig, posted, new_pulse, "FUSE_PULSE over APB");
    check(rig.watch->open(Kind::kPulse) && rig.watch->count(Kind::kPulse) == k + 1,
          "pulse %zu ended before FUSE_PULSE read back", k);
  }, "FUSE_PULSE over APB");
  check_in_flight(rig, Kind::kPulse, k, "FUSE_PULSE over APB");
  check_lengths(rig, "FUSE_PULSE over APB");
  check_port(rig, "FUSE_PULSE over APB");
  check_burned(rig, burn, status, "FUSE_PULSE over APB");
  check(read_ok(h, Master::kApb, kFusePulse) == new_pulse, "FUSE_PULSE lost its value");
  load_burned(rig, burn, "LOAD after FUSE_PULSE over APB");
}

// The pulse in flight is long enough to hold the whole TAP access. The new value
// is 0, which acts as 1 and reads back as 0.
void test_pulse_write_tap() {
  Rig rig(902);
  Harness& h = *rig.h;
  const Burn burn = prepare_burn(rig);
  const uint32_t old_pulse = 5000;
  const uint32_t new_pulse = 0;
  const size_t k = 2;
  arm(h, case_bound(burn_bound(rig, burn, 3, 1) + (k + 1) * (old_pulse + 3) + command_bound(rig, 3, 1, 0, 0)));
  rig.timing(3, old_pulse);

  const uint32_t status = run_program(rig, burn_bound(rig, burn, 3, 1) + (k + 1) * (old_pulse + 3), [&] {
    h.tap().launch_parked(true, kFusePulse, new_pulse);
    h.run_until([&] { return rig.watch->count(Kind::kPulse) > k; }, burn_bound(rig, burn, 3, old_pulse));
    h.clock(20);
    auto write = timing_write(Kind::kPulse, old_pulse, pulse_width(new_pulse));
    rig.watch->write = write;
    const RegResult response = release_tap_write(rig, *write, kFusePulse, new_pulse);
    check(response.ok(), "FUSE_PULSE over the TAP not accepted (%s)", response_text(response).c_str());
    const RegResult read = h.reg(Master::kTap, false, kFusePulse);
    check(read.ok() && read.rdata == new_pulse, "FUSE_PULSE read over the TAP: %s", response_text(read).c_str());
    check(rig.watch->open(Kind::kPulse) && rig.watch->count(Kind::kPulse) == k + 1,
          "pulse %zu ended before the TAP read back", k);
  }, "FUSE_PULSE over the TAP");
  check_in_flight(rig, Kind::kPulse, k, "FUSE_PULSE over the TAP");
  check(check_lengths(rig, "FUSE_PULSE over the TAP") == 0, "an operation rose inside the window of the TAP write");
  check_port(rig, "FUSE_PULSE over the TAP");
  check_burned(rig, burn, status, "FUSE_PULSE over the TAP");
  load_burned(rig, burn, "LOAD after FUSE_PULSE over the TAP");
}

// FUSE_SENSE WRITTEN IN MID-STROBE

// Two segments of random records, loaded with FUSE_SENSE changed at strobe k
struct LoadImage {
  fuse::Image image;
  fuse::LoadResult model;
};

LoadImage load_image(Rig& rig, uint64_t seed) {
  uint64_t rng = seed;
  LoadImage load;
  load.image.append(random_segment(*rig.h, rng));
  load.image.append(random_segment(*rig.h, rng));
  load.model = fuse::load(load.image.raw, rig.spares);
  check(load.model.image == fuse::LoadResult::Class::kGood, "image model: %s", load.model.reason.c_str());
  return load;
}

void check_loaded(Rig& rig, const LoadImage& load, uint32_t status, const std::string& label) {
  Harness& h = *rig.h;
  const char* text = label.c_str();
  check(!(status & (kFsBusy | kStatusPending)) && result_of(status) == kResOk && (status & kStatusApplied) &&
            attempts_of(status) == 1,
        "%s: FUSE_STATUS 0x%04x after LOAD", text, status);
  const uint32_t image = read_ok(h, Master::kApb, kFuseImage);
  check(image == load.model.fuse_image_reg(), "%s: FUSE_IMAGE 0x%08x, model 0x%08x", text, image,
        load.model.fuse_image_reg());
  for (int i = 0; i < h.num_inst(); ++i) {
    check(h.mem_port(i).repair == load.model.applied[i], "%s: o_mem_repair of instance %d is %s, model %s", text, i,
          text_of(h.mem_port(i).repair).c_str(), text_of(load.model.applied[i]).c_str());
  }
  check(rig.watch->count(Kind::kPulse) == 0, "%s: LOAD pulsed", text);
}

// LOAD at old_sense, stopped 4 cycles into strobe k, with the write of new_sense
// armed on the watch. With parked set, the TAP write waits in Pause-DR.
std::shared_ptr<TimingWrite> start_sense_load(Rig& rig, const LoadImage& load, uint32_t old_sense,
                                              uint32_t new_sense, size_t k, uint64_t bound, bool parked) {
  Harness& h = *rig.h;
  arm(h, case_bound(bound));
  rig.timing(old_sense, kFusePulseReset);
  h.fuse().array = load.image.raw;
  if (parked) h.tap().launch_parked(true, kFuseSense, new_sense);

  check(apb_write_cycle(h, kFuseCmd, kLoadCommand) != 0, "LOAD refused");
  h.run_until([&] { return rig.watch->count(Kind::kSense) > k; }, bound);
  h.clock(4);
  auto write = timing_write(Kind::kSense, old_sense, new_sense);
  rig.watch->write = write;
  return write;
}

void test_sense_write_load_apb() {
  Rig rig(903);
  const LoadImage load = load_image(rig, 0x5E45E);
  const uint32_t old_sense = 20;
  const uint32_t new_sense = 4;
  const size_t k = 4;
  const uint64_t bound = fuse::load_cycles(load.model, old_sense, 0, rig.chain_len);
  const auto write = start_sense_load(rig, load, old_sense, new_sense, k, bound, false);
  const ApbWrite posted = post_timing_write(rig, *write, kFuseSense, new_sense, true);
  check_apb_write(rig, posted, new_sense, "FUSE_SENSE over APB");
  const uint32_t status = rig.wait_idle(bound);

  check_in_flight(rig, Kind::kSense, k, "FUSE_SENSE over APB in a LOAD");
  check_lengths(rig, "FUSE_SENSE over APB in a LOAD");
  check(rig.watch->count(Kind::kSense) > k + 100, "only %zu strobes in the LOAD", rig.watch->count(Kind::kSense));
  check_port(rig, "FUSE_SENSE over APB in a LOAD");
  check_loaded(rig, load, status, "FUSE_SENSE over APB in a LOAD");
}

// The strobe in flight is 255 cycles, long enough to hold the release of the
// parked write and the reads that bracket it
void test_sense_write_load_tap() {
  Rig rig(904);
  Harness& h = *rig.h;
  const LoadImage load = load_image(rig, 0x7A95E);
  const uint32_t old_sense = 255;
  const uint32_t new_sense = 2;
  const size_t k = 3;
  const uint64_t bound = fuse::load_cycles(load.model, old_sense, 0, rig.chain_len);
  const auto write = start_sense_load(rig, load, old_sense, new_sense, k, bound, true);
  const RegResult response = release_tap_write(rig, *write, kFuseSense, new_sense);
  check(response.ok(), "FUSE_SENSE over the TAP not accepted (%s)", response_text(response).c_str());
  const RegResult read = h.reg(Master::kTap, false, kFuseSense);
  check(read.ok() && read.rdata == new_sense, "FUSE_SENSE read over the TAP: %s", response_text(read).c_str());
  const uint32_t status = rig.wait_idle(bound);

  check_in_flight(rig, Kind::kSense, k, "FUSE_SENSE over the TAP in a LOAD");
  check(check_lengths(rig, "FUSE_SENSE over the TAP in a LOAD") == 0, "an operation rose inside the window of the TAP write");
  check_port(rig, "FUSE_SENSE over the TAP in a LOAD");
  check_loaded(rig, load, status, "FUSE_SENSE over the TAP in a LOAD");
}

// Written during the read-back of record word 0 (word 1) in PROGRAM. The read
// before the pulses of word 2 and every later read have the new length.
void test_sense_write_verify() {
  Rig rig(905);
  Harness& h = *rig.h;
  const Burn burn = prepare_burn(rig);
  const uint32_t old_sense = 10;
  const uint32_t new_sense = 3;
  const uint32_t pulse = 4;
  const uint32_t word = 1;
  arm(h, case_bound(burn_bound(rig, burn, old_sense, pulse) + command_bound(rig, new_sense, 1, 0, 0)));
  rig.timing(old_sense, pulse);
  size_t k = 0;

  const uint32_t status = run_program(rig, burn_bound(rig, burn, old_sense, pulse), [&] {
    PortWatch& watch = *rig.watch;
    const bool found = h.run_until([&] {
      const std::vector<Operation>& ops = watch.operations;
      return ops.size() >= 2 && ops.back().kind == Kind::kSense && ops.back().open && ops.back().addr == word &&
             ops[ops.size() - 2].kind == Kind::kPulse && ops[ops.size() - 2].addr == word;
    }, burn_bound(rig, burn, old_sense, pulse));
    check(found, "no read-back of word %u seen", word);
    k = watch.count(Kind::kSense) - 1;
    h.clock(1);
    auto write = timing_write(Kind::kSense, old_sense, new_sense);
    watch.write = write;
    const ApbWrite posted = post_timing_write(rig, *write, kFuseSense, new_sense, true);
    check_apb_write(rig, posted, new_sense, "FUSE_SENSE in the read-back");
  }, "FUSE_SENSE in the read-back");
  check_in_flight(rig, Kind::kSense, k, "FUSE_SENSE in the read-back");
  check_lengths(rig, "FUSE_SENSE in the read-back");

  // The pre-read of word 2 follows the read-back, and both reads of every later word
  size_t later = 0;
  for (size_t n = k + 1; n < rig.watch->count(Kind::kSense); ++n) {
    later += rig.watch->nth(Kind::kSense, n).addr > word;
  }
  check(later >= 2 * (burn.data.size() - word - 1), "%zu reads of later words after the write", later);
  check_port(rig, "FUSE_SENSE in the read-back");
  check_burned(rig, burn, status, "FUSE_SENSE in the read-back");
  load_burned(rig, burn, "LOAD after FUSE_SENSE in the read-back");
}

// EDGE SWEEPS
// Cycles from a posted write to the end of its transfer, measured with a write
// that changes nothing
uint64_t apb_lead(Rig& rig, bool print) {
  Harness& h = *rig.h;
  const uint64_t posted_at = h.cycle();
  const size_t probe = h.apb().post({true, kFuseRetry, 0});
  h.apb().wait_idle();
  const ApbBfm::Transfer& transfer = h.apb().results()[probe];
  if (print) note("APB writes wait %u cycles in the access phase", transfer.waits);
  return transfer.end_cycle - posted_at;
}

// Posts the write so that it is seen from cycle seen if the transfer takes as long
// as the probe, its o_pready then R - 3 cycles later. The trial is judged from the
// cycle it really took.
bool aim_write(Rig& rig, const std::shared_ptr<TimingWrite>& write, uint64_t lead, uint64_t seen, uint32_t addr,
               uint32_t value, const std::string& label) {
  Harness& h = *rig.h;
  const uint64_t pready = seen + reg_lat(h) - kAcceptLat;
  if (pready < lead || pready - lead < h.cycle()) return false;
  h.clock(pready - lead - h.cycle());
  rig.watch->write = write;
  const ApbWrite posted = post_timing_write(rig, *write, addr, value, false);
  check_apb_write(rig, posted, value, label);
  return true;
}

// Every cycle from first to last, counted from an edge of operation k, must
// have held the write in some trial
void check_seen(const std::set<long long>& seen_at, long long first, long long last, const char* edge, Kind kind,
                size_t k) {
  for (long long cycle = first; cycle <= last; ++cycle) {
    check(seen_at.count(cycle) != 0, "no write seen from cycle %+lld of the %s cycle of %s %zu", cycle, edge,
          kind_name(kind), k);
  }
}

void note_trial(PortWatch& watch, Kind kind, size_t k, const std::string& label) {
  const Operation& op = watch.nth(kind, k);
  const Operation& next = watch.nth(kind, k + 1);
  const Expect expect_op = watch.expect(op);
  const Expect expect_next = watch.expect(next);
  note("%s: write seen from cycle %+lld of %s %zu (%llu to %llu), %ss %zu and %zu are %u and %u cycles, "
       "expected the %s length %u and the %s length %u",
       label.c_str(), static_cast<long long>(watch.write->first) - static_cast<long long>(op.start), kind_name(kind),
       k, static_cast<unsigned long long>(op.start), static_cast<unsigned long long>(op.end()), kind_name(kind), k,
       k + 1, op.length, next.length, expect_name(expect_op), watch.length_of(expect_op, kind),
       expect_name(expect_next), watch.length_of(expect_next, kind));
}

std::string aim_label(const char* edge, Kind kind, size_t k, int offset) {
  return std::string("write aimed at the ") + edge + " cycle of " + kind_name(kind) + " " + std::to_string(k) + " " +
         (offset < 0 ? "" : "+") + std::to_string(offset);
}

// FUSE_PULSE WRITTEN AT THE EDGES OF A PULSE
// PROGRAM is repeated with one APB write aimed at the first or the last cycle of
// pulse k plus an offset. The first-cycle sweep must see the write from the
// cycle before pulse k rises and from the cycle it rises. The last-cycle sweep
// must see it from the last cycle of pulse k, from every gap cycle and from the
// cycle pulse k + 1 rises, so its offsets reach one past the gap measured in
// each trial.
void pulse_edge_sweep(bool at_end) {
  Rig rig(at_end ? 907 : 906);
  Harness& h = *rig.h;
  const Burn burn = prepare_burn(rig);
  const uint32_t sense = 1;
  const uint32_t old_pulse = 8;
  const uint32_t new_pulse = 13;
  const size_t k = middle_pulse(burn);
  const uint64_t bound = burn_bound(rig, burn, sense, new_pulse);
  arm(h, case_bound(8 * bound));
  const char* edge_name = at_end ? "last" : "first";
  std::set<long long> seen_at;  // cycle of the write from the edge of pulse k
  long long gap_cycles = -1;
  int last_offset = 3;

  for (int offset = -3; offset <= last_offset; ++offset) {
    const std::string label = aim_label(edge_name, Kind::kPulse, k, offset);
    arm(h, case_bound(bound));
    rig.timing(sense, old_pulse);
    const uint64_t lead = apb_lead(rig, offset == -3);
    auto write = timing_write(Kind::kPulse, old_pulse, new_pulse);
    bool aimed = false;

    const uint32_t status = run_program(rig, bound, [&] {
      PortWatch& watch = *rig.watch;
      // Pulse k follows pulse k - 1 after the gap seen before pulse k - 1. The
      // last-cycle sweep is aimed from there too, because a write seen from
      // cycle +4 of pulse k must be posted before pulse k rises.
      h.run_until([&] { return watch.count(Kind::kPulse) >= k; }, bound);
      if (watch.count(Kind::kPulse) < k) return;
      const uint64_t gap = watch.nth(Kind::kPulse, k - 1).start - watch.nth(Kind::kPulse, k - 2).end();
      uint64_t target = watch.nth(Kind::kPulse, k - 1).start + old_pulse - 1 + gap;
      if (at_end) target += old_pulse - 1;
      aimed = aim_write(rig, write, lead, static_cast<uint64_t>(static_cast<int64_t>(target) + offset), kFusePulse,
                        new_pulse, label);
    }, label);
    check(aimed, "%s: could not be aimed", label.c_str());
    if (!aimed) continue;
    check(write->settle(), "%s: cycle of the write unknown", label.c_str());

    check_lengths(rig, label);
    check_port(rig, label);
    check_burned(rig, burn, status, label);
    PortWatch& watch = *rig.watch;
    if (watch.count(Kind::kPulse) < k + 2) continue;
    const Operation& pulse = watch.nth(Kind::kPulse, k);
    const Operation& next = watch.nth(Kind::kPulse, k + 1);
    const long long edge = static_cast<long long>(at_end ? pulse.end() : pulse.start);
    seen_at.insert(static_cast<long long>(write->first) - edge);
    if (at_end) {
      gap_cycles = std::max(gap_cycles, static_cast<long long>(next.start - pulse.end()) - 1);
      last_offset = std::max<int>(last_offset, static_cast<int>(gap_cycles) + 1);
    }
    note_trial(watch, Kind::kPulse, k, label);
  }

  if (at_end) {
    check_seen(seen_at, 0, std::max(gap_cycles, 0ll) + 1, edge_name, Kind::kPulse, k);
  } else {
    check_seen(seen_at, -1, 0, edge_name, Kind::kPulse, k);
  }
  load_burned(rig, burn, std::string("LOAD after the ") + edge_name + "-cycle sweep");
}

// FUSE_SENSE WRITTEN AT THE EDGES OF A STROBE
// LOAD is repeated with one APB write aimed from two cycles before strobe k
// rises to the rise of strobe k + 1. The sweep must see the write from the
// cycle before strobe k rises, the cycle it rises, its last cycle, every gap
// cycle and the rise of strobe k + 1.
void test_sense_write_edges() {
  Rig rig(908);
  Harness& h = *rig.h;
  const LoadImage load = load_image(rig, 0x5EED6);
  const uint32_t old_sense = 6;
  const uint32_t new_sense = 11;
  const size_t k = 4;
  const uint64_t bound = fuse::load_cycles(load.model, new_sense, 0, rig.chain_len);
  h.fuse().array = load.image.raw;
  std::set<long long> from_rise;  // cycle of the write from the rise of strobe k
  std::set<long long> from_end;   // and from its last cycle
  long long gap_cycles = -1;
  int last_offset = static_cast<int>(old_sense) + 1;

  for (int offset = -2; offset <= last_offset; ++offset) {
    const std::string label = aim_label("first", Kind::kSense, k, offset);
    arm(h, case_bound(bound));
    rig.timing(old_sense, kFusePulseReset);
    h.fuse().violations = 0;
    h.fuse().violation_log.clear();
    const uint64_t lead = apb_lead(rig, offset == -2);
    auto write = timing_write(Kind::kSense, old_sense, new_sense);
    PortWatch& watch = *rig.watch;

    // Strobe k follows strobe k - 1 at the spacing seen before strobe k - 1
    check(apb_write_cycle(h, kFuseCmd, kLoadCommand) != 0, "%s: LOAD refused", label.c_str());
    h.run_until([&] { return watch.count(Kind::kSense) >= k; }, bound);
    bool aimed = false;
    if (watch.count(Kind::kSense) >= k) {
      const uint64_t spacing = watch.nth(Kind::kSense, k - 1).start - watch.nth(Kind::kSense, k - 2).start;
      const uint64_t rise = watch.nth(Kind::kSense, k - 1).start + spacing;
      aimed = aim_write(rig, write, lead, static_cast<uint64_t>(static_cast<int64_t>(rise) + offset), kFuseSense,
                        new_sense, label);
    }
    check(aimed, "%s: could not be aimed", label.c_str());
    const uint32_t status = rig.wait_idle(bound);
    if (!aimed) continue;
    check(write->settle(), "%s: cycle of the write unknown", label.c_str());

    check_lengths(rig, label);
    check_port(rig, label);
    check_loaded(rig, load, status, label);
    if (watch.count(Kind::kSense) < k + 2) continue;
    const Operation& strobe = watch.nth(Kind::kSense, k);
    const Operation& next = watch.nth(Kind::kSense, k + 1);
    const long long seen = static_cast<long long>(write->first);
    from_rise.insert(seen - static_cast<long long>(strobe.start));
    from_end.insert(seen - static_cast<long long>(strobe.end()));
    gap_cycles = std::max(gap_cycles, static_cast<long long>(next.start - strobe.end()) - 1);
    last_offset = std::max<int>(last_offset, static_cast<int>(old_sense + gap_cycles));
    note_trial(watch, Kind::kSense, k, label);
  }

  check_seen(from_rise, -1, 0, "first", Kind::kSense, k);
  check_seen(from_end, 0, std::max(gap_cycles, 0ll) + 1, "last", Kind::kSense, k);
}

}  // namespace

// SUITE

int main(int argc, char** argv) {
  const std::vector<Case> cases = {
      {"pulse_write_apb", test_pulse_write_apb},
      {"pulse_write_tap", test_pulse_write_tap},
      {"sense_write_load_apb", test_sense_write_load_apb},
      {"sense_write_load_tap", test_sense_write_load_tap},
      {"sense_write_verify", test_sense_write_verify},
      {"pulse_write_first_cycle", [] { pulse_edge_sweep(false); }},
      {"pulse_write_last_cycle", [] { pulse_edge_sweep(true); }},
      {"sense_write_edges", test_sense_write_edges},
  };
  CaseHooks hooks;
  hooks.before = [] { harness_assertions = 0; };
  hooks.after = [] {
    check(harness_assertions == 0, "%llu assertion errors", static_cast<unsigned long long>(harness_assertions));
  };
  return run_selected(Arguments(argc, argv).names(), cases, {}, hooks);
}

#include "cmb_ref_model.h"

#include <algorithm>
#include <cstdio>
#include <stdexcept>

namespace cmb {

// ENCODING

static uint64_t field(uint64_t value, int lsb) { return value << lsb; }

uint64_t element(bool down, bool row_fast, uint32_t mode, uint32_t pow_bit, const std::vector<Op>& ops,
                 uint32_t hammer) {
  if (ops.empty() || ops.size() > 8) throw std::invalid_argument("an element has one to eight ops");
  uint64_t word = field(kElement, 44) | field(down, 43) | field(row_fast, 42) | field(mode & 3, 40) |
                  field(pow_bit & 15, 36) | field(ops.size() - 1, 33) | field(hammer & 0xFF, 25);
  for (size_t j = 0; j < ops.size(); j++) word |= field(((ops[j].kind & 3) << 1) | (ops[j].pol & 1), 3 * j);
  return word;
}

uint64_t bg_begin(uint32_t pat_mask, uint32_t walk_last) {
  return field(kBgBegin, 44) | field(pat_mask & 0xFF, 36) | field(walk_last & 0xFF, 28);
}
uint64_t bg_end() { return field(kBgEnd, 44); }
uint64_t rep_begin(uint32_t count) { return field(kRepBegin, 44) | field(count & 0xFFFF, 28); }
uint64_t rep_end() { return field(kRepEnd, 44); }
uint64_t pause(uint32_t cycles) { return field(kPause, 44) | cycles; }
uint64_t end() { return field(kEnd, 44); }

// BUILT-IN ALGORITHMS

const std::vector<std::vector<uint64_t>>& builtin_algorithms() {
  static const std::vector<std::vector<uint64_t>> algorithms = [] {
    const Op w0{kWrite, 0}, w1{kWrite, 1}, r0{kRead, 0}, r1{kRead, 1};
    std::vector<std::vector<uint64_t>> a(4);

    // March C-
    a[0] = {element(false, false, kLinear, 0, {w0}),     element(false, false, kLinear, 0, {r0, w1}),
            element(false, false, kLinear, 0, {r1, w0}), element(true, false, kLinear, 0, {r0, w1}),
            element(true, false, kLinear, 0, {r1, w0}),  element(false, false, kLinear, 0, {r0}),
            end()};

    // March RAW
    a[1] = {element(false, false, kLinear, 0, {w0}),
            element(false, false, kLinear, 0, {r0, w0, r0, r0, w1, r1}),
            element(false, false, kLinear, 0, {r1, w1, r1, r1, w0, r0}),
            element(true, false, kLinear, 0, {r0, w0, r0, r0, w1, r1}),
            element(true, false, kLinear, 0, {r1, w1, r1, r1, w0, r0}),
            element(false, false, kLinear, 0, {r0}),
            end()};

    // Checkerboard
    a[2] = {bg_begin(1u << kChecker),
            element(false, false, kLinear, 0, {w0}),
            element(false, false, kLinear, 0, {r0}),
            element(false, false, kLinear, 0, {w1}),
            element(false, false, kLinear, 0, {r1}),
            bg_end(),
            end()};

    // Address decoder, 2^i over every address bit
    a[3] = {element(false, false, kLinear, 0, {w0})};
    for (uint32_t i = 0; i < 16; i++) {
      a[3].push_back(element(false, false, kPow2, i, {r0, w1}));
      a[3].push_back(element(true, false, kPow2, i, {r1, w0}));
    }
    a[3].push_back(end());

    // Transparent March C-, ROM entries 1 to 6
    a.emplace_back(a[0].begin() + 1, a[0].end());
    return a;
  }();
  return algorithms;
}

uint32_t builtin_entry(uint32_t alg) {
  if (alg == kAlgTransMarchC) return 1;
  uint32_t entry = 0;
  for (uint32_t a = 0; a < alg && a < kBuiltinSetSize; a++)
    entry += static_cast<uint32_t>(builtin_algorithms()[a].size());
  return entry;
}

uint32_t start_refusal(uint32_t mode, bool has_diag, bool has_repair) {
  if (!transparent_mode(mode)) return kStartErrNone;
  if (mode_source(mode) == kModeSrcRom) return kStartErrRom;
  if (has_diag && (mode & kModeStopBit)) return kStartErrStop;
  if (has_repair && (mode & kModeRetestBit)) return kStartErrRetest;
  return kStartErrNone;
}

// TRANSPARENT RUNS

uint32_t tsig_lanes(const InstShape& shape) { return (std::min<uint32_t>(shape.width, 144) + 31) / 32; }

TransSignature tsig_seed(const InstShape& shape) {
  TransSignature sig{};
  for (uint32_t k = 0; k < tsig_lanes(shape); k++) sig[k] = kTsigSeed;
  return sig;
}

uint32_t tsig_step(uint32_t misr, uint32_t data) {
  const bool msb = misr >> 31;
  return ((misr << 1) ^ (msb ? kTsigPoly : 0)) ^ data;
}

uint32_t trans_gap(const std::vector<InstShape>& shapes) {
  uint32_t read_lat = 0;
  for (const auto& s : shapes) read_lat = std::max(read_lat, s.read_lat);
  return read_lat + 1;
}

uint64_t trans_march_cycle_bound(uint64_t depth, uint32_t gap) { return (5 + 9 + 4 * uint64_t(gap)) * depth + 128; }

uint64_t held_abort_bound(uint64_t depth, uint32_t gap) { return 2 * (2 + uint64_t(gap)) * depth + 64; }

uint32_t lfsr_step(uint32_t value) {
  bool msb = value >> 31;
  value <<= 1;
  return msb ? value ^ kLfsrTaps : value;
}

// ADDRESS SEQUENCES

uint64_t own_length(const InstShape& shape, uint32_t mode) {
  return mode == kLinear ? shape.depth : (uint64_t(1) << shape.aw());
}

int64_t element_address(const InstShape& shape, uint32_t mode, bool down, bool row_fast, uint32_t pow_bit,
                        uint64_t k) {
  uint64_t n = own_length(shape, mode);
  if (k >= n) return -1;
  uint64_t s = down ? n - 1 - k : k;

  if (mode == kLinear) {
    uint64_t bank, row, col;
    if (!row_fast) {
      col = s % shape.colmux;
      row = (s / shape.colmux) % shape.rows;
      bank = s / (uint64_t(shape.colmux) * shape.rows);
    } else {
      row = s % shape.rows;
      col = (s / shape.rows) % shape.colmux;
      bank = s / (uint64_t(shape.colmux) * shape.rows);
    }
    return shape.pack(static_cast<uint32_t>(bank), static_cast<uint32_t>(row), static_cast<uint32_t>(col));
  }

  uint32_t aw = shape.aw();
  uint64_t all = (uint64_t(1) << aw) - 1;
  uint64_t p;
  if (mode == kComplement) {
    p = (s & 1) ? (~(s >> 1) & all) : (s >> 1);
  } else {
    uint32_t i = pow_bit < aw ? pow_bit : 0;
    p = aw == 0 ? 0 : (((s << i) | (s >> (aw - i))) & all);
  }

  uint32_t col_w = shape.col_w(), row_w = shape.row_w();
  uint64_t bank, row, col;
  if (!row_fast) {
    col = p & ((uint64_t(1) << col_w) - 1);
    row = (p >> col_w) & ((uint64_t(1) << row_w) - 1);
  } else {
    row = p & ((uint64_t(1) << row_w) - 1);
    col = (p >> row_w) & ((uint64_t(1) << col_w) - 1);
  }
  bank = p >> (col_w + row_w);
  if (row >= shape.rows || col >= shape.colmux || bank >= shape.banks) return -1;
  return shape.pack(static_cast<uint32_t>(bank), static_cast<uint32_t>(row), static_cast<uint32_t>(col));
}

// BACKGROUNDS

Bits background(const InstShape& shape, const Background& bg, uint32_t addr) {
  Bits data;
  uint32_t bank, row, col;
  shape.unpack(addr, bank, row, col);
  uint32_t width = std::min<uint32_t>(shape.width, 144);
  uint32_t aw = shape.aw();
  bool pr = row & 1;
  for (uint32_t b = 0; b < width; b++) {
    bool pc = (shape.colmux % 2 == 0) ? (shape.col_map[col] & 1) : ((shape.bit_map[b] ^ shape.col_map[col]) & 1);
    bool v = false;
    switch (bg.pattern) {
      case kSolid: v = false; break;
      case kChecker: v = pr ^ pc; break;
      case kRowStripe: v = pr; break;
      case kColStripe: v = pc; break;
      case kWalkOnes: v = b == bg.walk; break;
      case kWalkZeros: v = b != bg.walk; break;
      case kAddrUnique: v = aw ? (addr >> (b % aw)) & 1 : false; break;
      default: v = (bg.lfsr >> (b % 32)) & 1; break;
    }
    data.set(static_cast<int>(b), v);
  }
  return data;
}

// FAIL LOG

LogWords FailRecord::words() const {
  LogWords w{};
  w[0] = (col & 0xF) | ((row & 0xFFFF) << 4) | ((bank & 0x3) << 20) | ((inst & 0x1F) << 24) | (1u << 31);
  w[1] = (iter & 0xFF) | ((op & 0x7) << 8) | ((pc & 0x3F) << 11) | ((bg.walk & 0xFF) << 17) |
         ((bg.pattern & 0x7) << 25);
  w[2] = bg.lfsr;
  for (int k = 0; k < 5; k++) {
    uint32_t value = 0;
    for (int b = 0; b < 32 && 32 * k + b < 144; b++)
      if (bits.get(32 * k + b)) value |= uint32_t(1) << b;
    w[3 + k] = value;
  }
  return w;
}

FailRecord FailRecord::from_words(const LogWords& w) {
  FailRecord r;
  r.col = w[0] & 0xF;
  r.row = (w[0] >> 4) & 0xFFFF;
  r.bank = (w[0] >> 20) & 0x3;
  r.inst = (w[0] >> 24) & 0x1F;
  r.iter = w[1] & 0xFF;
  r.op = (w[1] >> 8) & 0x7;
  r.pc = (w[1] >> 11) & 0x3F;
  r.bg.walk = (w[1] >> 17) & 0xFF;
  r.bg.pattern = (w[1] >> 25) & 0x7;
  r.bg.lfsr = w[2];
  for (int k = 0; k < 5; k++)
    for (int b = 0; b < 32 && 32 * k + b < 144; b++) r.bits.set(32 * k + b, (w[3 + k] >> b) & 1);
  return r;
}

bool FailRecord::same_fields(const FailRecord& o) const { return words() == o.words(); }

std::string FailRecord::text() const {
  char buffer[160];
  std::snprintf(buffer, sizeof buffer,
                "inst %u bank %u row %u col %u pc %u op %u iter %u pat %u walk %u lfsr %08x bits ", inst, bank,
                row, col, pc, op, iter, bg.pattern, bg.walk, bg.lfsr);
  return buffer + bits.hex(144);
}

FailRecord make_record(const InstShape& shape, const FailEvent& event) {
  FailRecord r;
  r.inst = event.inst;
  shape.unpack(event.addr, r.bank, r.row, r.col);
  r.bits = event.bits;
  r.pc = event.pc;
  r.op = event.op;
  r.iter = event.iter;
  r.bg = event.bg;
  r.slot = event.slot;
  return r;
}

bool stop_mode(uint32_t mode) { return (mode >> 11) & 1; }
uint32_t stop_records(uint32_t mode) { return ((mode >> 12) & 0xF) + 1; }

LogPrediction predict_log(const std::vector<FailRecord>& fails, uint32_t mode) {
  LogPrediction log;
  const uint64_t total = fails.size();
  if (stop_mode(mode)) {
    const uint64_t n = stop_records(mode);
    log.stops = static_cast<uint32_t>(total / n);
    log.log_count = static_cast<uint32_t>(total % n);
    log.log_total = static_cast<uint32_t>(std::min<uint64_t>(total, 0xFFFFFFFFu));
    log.held.assign(fails.end() - log.log_count, fails.end());
    return log;
  }
  log.log_count = static_cast<uint32_t>(std::min<uint64_t>(total, kLogRecords));
  log.log_total = log.log_count;
  log.log_overflow = static_cast<uint32_t>(std::min<uint64_t>(total - log.log_count, 0xFFFF));
  log.held.assign(fails.begin(), fails.begin() + log.log_count);
  return log;
}

std::vector<FailRecord> records_at_stop(const std::vector<FailRecord>& fails, uint32_t mode, uint32_t stop) {
  const uint64_t n = stop_records(mode);
  const uint64_t first = uint64_t(stop) * n;
  if (!stop_mode(mode) || first + n > fails.size()) return {};
  return std::vector<FailRecord>(fails.begin() + first, fails.begin() + first + n);
}

// SCHEDULER

std::vector<uint32_t> RefModel::form_groups(const std::vector<InstShape>& shapes, uint32_t inst_sel,
                                            uint32_t budget, uint32_t* overweight) {
  std::vector<uint32_t> groups;
  std::vector<uint32_t> remaining;
  uint32_t heavy = 0;
  for (uint32_t i = 0; i < shapes.size() && i < 32; i++) {
    if (!((inst_sel >> i) & 1)) continue;
    remaining.push_back(i);
    if (shapes[i].weight > budget) heavy |= uint32_t(1) << i;
  }
  while (!remaining.empty()) {
    uint32_t mask = 0;
    uint32_t first = remaining.front();
    if ((heavy >> first) & 1) {
      mask = uint32_t(1) << first;
    } else {
      uint32_t sum = 0;
      for (uint32_t i : remaining) {
        if ((heavy >> i) & 1) continue;
        if (shapes[i].weight <= budget - sum) {
          sum += shapes[i].weight;
          mask |= uint32_t(1) << i;
        }
      }
    }
    groups.push_back(mask);
    remaining.erase(std::remove_if(remaining.begin(), remaining.end(),
                                   [mask](uint32_t i) { return (mask >> i) & 1; }),
                    remaining.end());
  }
  if (overweight) *overweight = heavy;
  return groups;
}

// RUN

namespace {

struct Frame {
  bool bg = false;
  uint32_t body = 0;
  uint32_t remaining = 0;  // repeat iterations still to run
  uint32_t pat_mask = 0;
  uint32_t walk_last = 0;
  uint32_t pattern = 0;
  uint32_t walk = 0;
  uint32_t iter = 0;
};

struct AbortState {
  int64_t point = kNoAbort;
  bool seen = false;
  bool taken = false;
};

enum class Flow { kNext, kStop };

struct GroupRun {
  const std::vector<InstShape>& shapes;
  const std::vector<MemModel*>& mems;
  const RunConfig& config;
  RunOutcome& out;
  const std::function<void(const FailEvent&)>& on_fail;
  std::vector<uint32_t> members;
  uint32_t mask = 0;
  uint64_t& clock;
  uint32_t& lfsr;
  AbortState& abort;
  uint32_t tmode = kTmOff;
  uint32_t gap = 0;
  uint32_t err = kErrNone;
  uint32_t steps = 0;  // own count of the pass, checked against the budget
  uint32_t state = 0;  // s, memory state of a transparent pass
  std::vector<Bits> content{};  // K of each wrapper

  bool transparent() const { return tmode != kTmOff; }
  uint64_t issued() const { return out.slots + out.pause_cycles; }

  // True once the ABORT has reached the sequencer
  bool abort_arrived() {
    if (!abort.seen && abort.point >= 0 && issued() >= static_cast<uint64_t>(abort.point)) {
      abort.seen = true;
      out.abort_seen_slot = issued();
      out.abort_held = tmode == kTmTest;
    }
    return abort.seen;
  }

  Flow take_abort(uint32_t pc) {
    abort.taken = true;
    out.aborted = true;
    out.abort_slot = issued();
    out.abort_pc = pc;
    return Flow::kStop;
  }

  // Instruction boundary, where a held ABORT needs s = 0 as well
  bool abort_at_boundary() { return abort_arrived() && (tmode != kTmTest || state == 0); }

  void sync(uint32_t i) {
    MemModel& m = *mems[i];
    if (m.cycle() < clock) m.idle(clock - m.cycle());
  }

  void issue_slot() {
    out.slots++;
    clock++;
  }

  static uint32_t first_pattern(uint32_t mask, uint32_t from) {
    for (uint32_t p = from; p < 8; p++)
      if ((mask >> p) & 1) return p;
    return 8;
  }

  Background current_bg(const std::vector<Frame>& stack, uint32_t& iter) const {
    Background bg;
    bg.lfsr = lfsr;
    iter = 0;
    for (auto it = stack.rbegin(); it != stack.rend(); ++it) {
      if (!it->bg) continue;
      bg.pattern = it->pattern;
      bg.walk = it->walk;
      iter = it->iter & 0xFF;
      break;
    }
    return bg;
  }

  // Program rules 7 and 8 on one element, then s after it
  uint32_t element_rules(uint64_t instr, uint32_t& next_state) const {
    const uint32_t last_op = (instr >> 33) & 7;
    bool seen_access = false;
    uint32_t s = state;
    uint32_t code = kErrNone;
    for (uint32_t j = 0; j <= last_op; j++) {
      const uint32_t kind = (instr >> (3 * j + 1)) & 3;
      const uint32_t pol = (instr >> (3 * j)) & 1;
      if (kind == kIdle) continue;
      if (!seen_access && kind == kWrite) return kErrTransFirstOp;
      seen_access = true;
      if (kind == kWrite) s = pol;
      else if (pol != s && code == kErrNone) code = kErrTransPolarity;
    }
    next_state = s;
    return code;
  }

  void step_signature(TransSignature& sig, const InstShape& shape, const Bits& value) {
    for (uint32_t k = 0; k < tsig_lanes(shape); k++)
      sig[k] = tsig_step(sig[k], static_cast<uint32_t>(value.field(32 * static_cast<int>(k), 32)));
  }

  Flow run_element(uint64_t instr, uint32_t pc, const Background& bg, uint32_t iter) {
    bool down = (instr >> 43) & 1;
    bool row_fast = (instr >> 42) & 1;
    uint32_t mode = (instr >> 40) & 3;
    uint32_t pow_bit = (instr >> 36) & 15;
    uint32_t last_op = (instr >> 33) & 7;
    uint32_t hammer = (instr >> 25) & 0xFF;

    uint64_t length = 0;
    for (uint32_t i : members) length = std::max(length, own_length(shapes[i], mode));

    // Per-member address lists and background tables
    struct Member {
      uint32_t inst;
      std::vector<int32_t> addr;
      std::vector<Bits> table;  // by (col, row parity) or a single word
      bool by_addr = false;
      Bits write_mask;
      Bits compare_mask;
      Bits ones;
    };
    std::vector<Member> list;
    for (uint32_t i : members) {
      const InstShape& s = shapes[i];
      Member m;
      m.inst = i;
      uint64_t n = own_length(s, mode);
      m.addr.resize(n);
      for (uint64_t k = 0; k < n; k++)
        m.addr[k] = static_cast<int32_t>(element_address(s, mode, down, row_fast, pow_bit, k));
      if (bg.pattern == kAddrUnique) {
        m.by_addr = true;
      } else if (bg.pattern == kChecker || bg.pattern == kRowStripe || bg.pattern == kColStripe) {
        for (uint32_t col = 0; col < s.colmux; col++)
          for (uint32_t pr = 0; pr < 2; pr++)
            m.table.push_back(background(s, bg, s.pack(0, s.rows > 1 ? pr : 0, col)));
      } else {
        m.table.push_back(background(s, bg, 0));
      }
      int width = static_cast<int>(std::min<uint32_t>(s.width, 144));
      Bits bytes;
      for (int b = 0; b < width; b++) bytes.set(b, (config.byte_mask >> (b / 8)) & 1);
      m.compare_mask = bytes;
      m.ones = Bits::ones(width);
      m.write_mask = s.byte_write ? bytes : m.ones;
      list.push_back(std::move(m));
    }

    auto data_of = [&](const Member& m, uint32_t addr) -> Bits {
      const InstShape& s = shapes[m.inst];
      if (m.by_addr) return background(s, bg, addr);
      if (m.table.size() == 1) return m.table[0];
      uint32_t bank, row, col;
      s.unpack(addr, bank, row, col);
      return m.table[col * 2 + (s.rows > 1 ? (row & 1) : 0)];
    };

    // A prediction pass issues the compare reads only. A test pass waits G idle
    // slots before a write that follows a read, so K holds the read data.
    std::vector<uint32_t> gaps(last_op + 1, 0);
    bool any_slot = false;
    uint32_t previous = kIdle;
    for (uint32_t j = 0; j <= last_op; j++) {
      const uint32_t kind = (instr >> (3 * j + 1)) & 3;
      if (tmode == kTmTest && kind == kWrite && (previous == kRead || previous == kReadNoCompare)) gaps[j] = gap;
      if (kind != kIdle) previous = kind;
      if (tmode != kTmPredict || kind == kRead) any_slot = true;
    }

    ElementTrace trace;
    trace.group = mask;
    trace.tmode = tmode;
    trace.pc = pc;
    trace.first_slot = issued();
    auto finish = [&](Flow flow) {
      if (config.trace_elements) {
        trace.slots = issued() - trace.first_slot;
        trace.state_after = state;
        out.elements.push_back(trace);
      }
      return flow;
    };

    // Returns false when an ABORT stops issue before this slot
    auto slot_allowed = [&]() { return !abort_arrived() || tmode == kTmTest; };

    for (uint64_t k = 0; any_slot && k < length; k++) {
      for (uint32_t j = 0; j <= last_op; j++) {
        uint32_t code = (instr >> (3 * j)) & 7;
        uint32_t kind = code >> 1;
        uint32_t pol = code & 1;
        if (tmode == kTmPredict && kind != kRead) continue;

        for (uint32_t idle = 0; idle < gaps[j]; idle++) {
          if (!slot_allowed()) return finish(take_abort(pc));
          issue_slot();
        }

        uint32_t issues = kind == kWrite ? hammer + 1 : 1;
        for (uint32_t r = 0; r < issues; r++) {
          if (!slot_allowed()) return finish(take_abort(pc));
          for (auto& m : list) {
            if (kind == kIdle || k >= m.addr.size() || m.addr[k] < 0) continue;
            uint32_t addr = static_cast<uint32_t>(m.addr[k]);
            const InstShape& s = shapes[m.inst];
            Bits data = data_of(m, addr);
            sync(m.inst);
            MemModel& mem = *mems[m.inst];

            if (transparent()) {
              const Bits flip = pol ? (~data & m.ones) : Bits();
              if (kind == kWrite) {
                mem.write(addr, content[m.inst] ^ flip, m.write_mask);
                continue;
              }
              Bits got = mem.read(addr, false);
              content[m.inst] = got ^ flip;
              if (kind != kRead) continue;
              if (tmode == kTmPredict) step_signature(out.sig_pred[m.inst], s, (got ^ flip) & m.compare_mask);
              else step_signature(out.sig_test[m.inst], s, got & m.compare_mask);
              continue;
            }

            if (pol) data = ~data & m.ones;
            if (kind == kWrite) {
              mem.write(addr, data, m.write_mask);
            } else {
              Bits got = mem.read(addr, true);
              if (kind != kRead) continue;
              Bits bad = (got ^ data) & m.compare_mask;
              if (!bad.any()) continue;
              out.inst_fail |= uint32_t(1) << m.inst;
              if (out.fail_count[m.inst] < 0xFFFF) out.fail_count[m.inst]++;
              const FailEvent event{m.inst, addr, bad, pc, j, iter, bg, out.slots};
              out.fails.push_back(make_record(s, event));
              if (on_fail) on_fail(event);
            }
          }
          issue_slot();
        }
      }
    }
    return finish(Flow::kNext);
  }

  void count() {
    steps++;
    if (out.steps != 0xFFFFFFFFu) out.steps++;
  }

  // Rule 9 on a loop boundary or END of a prediction pass
  bool state_broken() {
    if (tmode != kTmPredict || state == 0) return false;
    err = kErrTransState;
    return true;
  }

  // PAUSE of cycles slots. An ABORT stops it at once, except one held in a test
  // pass with s = 1, which ends the pause and lets the elements go on.
  Flow run_pause(uint64_t cycles, uint32_t pc) {
    if (tmode == kTmPredict) return Flow::kNext;
    uint64_t left = cycles;
    if (abort.seen) left = 0;
    if (!abort.seen && abort.point >= 0) {
      const uint64_t until = static_cast<uint64_t>(abort.point) > issued() ? abort.point - issued() : 0;
      left = std::min(left, until);
    }
    clock += left;
    out.pause_cycles += left;
    if (left == cycles) return Flow::kNext;
    abort_arrived();
    if (abort_at_boundary()) return take_abort(pc);
    return Flow::kNext;
  }

  // Returns false when the run must stop (error or ABORT)
  bool run_program(const std::vector<uint64_t>& program, bool is_store, uint32_t tag_base) {
    std::vector<Frame> stack;
    uint32_t pc = 0;
    for (;;) {
      if (abort_at_boundary()) {
        take_abort(tag_base + pc);
        return false;
      }
      if (steps == config.step_budget) {
        err = kErrStepBudget;
        return false;
      }
      if (pc >= program.size() || (is_store && pc >= 64)) {
        err = kErrPcRange;
        return false;
      }
      uint64_t instr = program[pc];
      uint32_t opcode = (instr >> 44) & 15;
      switch (opcode) {
        case kEnd:
          if (state_broken()) return false;
          count();
          return true;

        case kElement: {
          if (((instr >> 40) & 3) == 3) {
            err = kErrIllegal;
            return false;
          }
          uint32_t next_state = state;
          if (transparent()) {
            const uint32_t code = element_rules(instr, next_state);
            if (tmode == kTmPredict && code != kErrNone) {
              err = code;
              return false;
            }
          }
          count();
          uint32_t iter;
          Background bg = current_bg(stack, iter);
          state = next_state;
          if (run_element(instr, tag_base + pc, bg, iter) == Flow::kStop) return false;
          if (tmode == kTmTest && abort.seen && state == 0) {
            take_abort(tag_base + pc);
            return false;
          }
          pc++;
          break;
        }

        case kBgBegin: {
          uint32_t mask = (instr >> 36) & 0xFF;
          if (mask == 0) {
            err = kErrIllegal;
            return false;
          }
          if (stack.size() == 4) {
            err = kErrOverflow;
            return false;
          }
          if (state_broken()) return false;
          count();
          Frame f;
          f.bg = true;
          f.body = pc + 1;
          f.pat_mask = mask;
          f.walk_last = (instr >> 28) & 0xFF;
          f.pattern = first_pattern(mask, 0);
          stack.push_back(f);
          pc++;
          break;
        }

        case kBgEnd: {
          if (stack.empty() || !stack.back().bg) {
            err = kErrUnderflow;
            return false;
          }
          if (state_broken()) return false;
          count();
          lfsr = lfsr_step(lfsr);
          Frame& f = stack.back();
          bool walking = f.pattern == kWalkOnes || f.pattern == kWalkZeros;
          if (walking && f.walk < f.walk_last) {
            f.walk++;
          } else {
            f.walk = 0;
            f.pattern = first_pattern(f.pat_mask, f.pattern + 1);
          }
          if (f.pattern < 8) {
            f.iter++;
            pc = f.body;
          } else {
            stack.pop_back();
            pc++;
          }
          break;
        }

        case kRepBegin:
          if (stack.size() == 4) {
            err = kErrOverflow;
            return false;
          }
          if (state_broken()) return false;
          count();
          {
            Frame f;
            f.body = pc + 1;
            f.remaining = (instr >> 28) & 0xFFFF;
            stack.push_back(f);
          }
          pc++;
          break;

        case kRepEnd:
          if (stack.empty() || stack.back().bg) {
            err = kErrUnderflow;
            return false;
          }
          if (state_broken()) return false;
          count();
          if (stack.back().remaining > 0) {
            stack.back().remaining--;
            pc = stack.back().body;
          } else {
            stack.pop_back();
            pc++;
          }
          break;

        case kPause: {
          count();
          if (run_pause((instr & 0xFFFFFFFFull) + 1, tag_base + pc) == Flow::kStop) return false;
          pc++;
          break;
        }

        default:
          err = kErrIllegal;
          return false;
      }
    }
  }

  // One pass over the whole program source, with its own step count
  bool run_pass(uint32_t pass, const std::vector<std::vector<uint64_t>>& programs, bool is_store,
                const std::vector<uint32_t>& bases, uint32_t seed) {
    tmode = pass;
    steps = 0;
    state = 0;
    lfsr = seed;
    for (size_t p = 0; p < programs.size(); p++)
      if (!run_program(programs[p], is_store, bases[p])) return false;
    return true;
  }
};

}  // namespace

RunOutcome RefModel::run(const RunConfig& config, const std::vector<MemModel*>& mems) {
  RunOutcome out;
  uint32_t n = static_cast<uint32_t>(shapes_.size());
  if (mems.size() != n) throw std::invalid_argument("one memory per instance expected");

  const uint32_t mode = config.has_transparent ? config.mode : config.mode & ~kModeTransparentBit;
  const bool rom_missing = mode_source(mode) == kModeSrcRom && !config.has_rom;
  out.start_err = rom_missing ? kStartErrNone : start_refusal(mode, config.has_diag, config.has_repair);
  if (out.start_err != kStartErrNone || rom_missing) {
    out.refused = true;
    return out;
  }

  out.fail_count.assign(n, 0);
  out.transparent = transparent_mode(mode);
  out.gap = config.gap ? config.gap : trans_gap(shapes_);
  for (const auto& s : shapes_) {
    out.sig_pred.push_back(tsig_seed(s));
    out.sig_test.push_back(tsig_seed(s));
  }

  uint32_t all = n >= 32 ? 0xFFFFFFFFu : ((uint32_t(1) << n) - 1);
  uint32_t sel = config.inst_sel & all;
  out.groups = form_groups(shapes_, sel, config.toggle_budget & 0xFFFF, &out.overweight);
  if (sel == 0) {
    out.err_code = kErrNoInstance;
    out.log = predict_log(out.fails, config.mode);
    return out;
  }

  uint32_t src = mode_source(config.mode);
  uint32_t alg = mode_algorithm(config.mode);
  if (src == kModeSrcRom) throw std::invalid_argument("ROM test runs are outside the reference model");

  // Tag program counter of a built-in run is the ROM entry
  const auto& rom = builtin_algorithms();
  std::vector<std::vector<uint64_t>> programs;
  std::vector<uint32_t> bases;
  if (src == kModeSrcSet) {
    for (uint32_t a = 0; a < kBuiltinSetSize; a++) {
      programs.push_back(rom[a]);
      bases.push_back(builtin_entry(a));
    }
  } else if (src == kModeSrcBuiltin) {
    // Reserved algorithms fetch past the built-in program
    programs = {alg < rom.size() ? rom[alg] : std::vector<uint64_t>()};
    bases = {alg < rom.size() ? builtin_entry(alg) : 0};
  } else {
    programs = {std::vector<uint64_t>(config.ucode.begin(), config.ucode.end())};
    bases = {0};
  }

  uint64_t clock = 0;
  for (auto* m : mems) clock = std::max(clock, m->cycle());
  uint32_t lfsr = kLfsrSeed;
  AbortState abort;
  abort.point = config.abort_after_slot;

  for (uint32_t mask : out.groups) {
    GroupRun g{shapes_, mems, config, out, on_fail, {}, mask, clock, lfsr, abort};
    g.gap = out.gap;
    g.content.assign(n, Bits());
    for (uint32_t i = 0; i < n; i++)
      if ((mask >> i) & 1) g.members.push_back(i);

    if (!out.transparent) {
      g.run_pass(kTmOff, programs, src == kModeSrcStore, bases, kLfsrSeed);
    } else {
      PassSlots pass;
      pass.group = mask;
      uint64_t before = g.issued();
      bool ok = g.run_pass(kTmPredict, programs, src == kModeSrcStore, bases, kLfsrSeed);
      pass.predict = g.issued() - before;
      if (ok) {
        before = g.issued();
        pass.test_started = true;
        g.run_pass(kTmTest, programs, src == kModeSrcStore, bases, kLfsrSeed);
        pass.test = g.issued() - before;
        clock++;  // check or close slot
        if (!abort.taken) {
          pass.checked = true;
          for (uint32_t i : g.members) {
            if (out.sig_pred[i] == out.sig_test[i]) continue;
            out.inst_fail |= uint32_t(1) << i;
            if (out.fail_count[i] < 0xFFFF) out.fail_count[i]++;
          }
        }
      }
      out.passes.push_back(pass);
    }

    if (g.err != kErrNone) {
      out.err_code = g.err;
      break;
    }
    if (abort.taken) break;
  }
  for (auto* m : mems)
    if (m->cycle() < clock) m->idle(clock - m->cycle());
  out.log = predict_log(out.fails, config.mode);
  return out;
}

}  // namespace cmb

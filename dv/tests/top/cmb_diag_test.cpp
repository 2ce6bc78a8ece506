#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "cmb_harness.h"
#include "cmb_ref_model.h"
#include "cmb_test_common.h"

using namespace cmb;
using namespace cmb::test;

namespace {

// ASSERTIONS
// Each harness adds the assertion errors of its cycles after the first reset to the
// running case. Those of the first reset, from random state, are printed only.
uint64_t case_assertions = 0;

std::unique_ptr<Harness> watched_harness(uint64_t seed) {
  auto h = std::make_unique<Harness>(seed);
  auto seen = std::make_shared<uint64_t>(UINT64_MAX);
  h->add_monitor([seen](Harness& harness) {
    if (*seen == UINT64_MAX) return;
    const uint64_t errors = harness.assertion_errors();
    case_assertions += errors - *seen;
    *seen = errors;
  });
  add_watchdog(*h, &watchdog_limit);
  watchdog_limit = std::max<uint64_t>(watchdog_limit, 100000);
  h->reset_all();
  *seen = note_reset_assertions(*h);
  return h;
}

// MODEL
void restore(Harness& h, const std::vector<MemModel>& copies) {
  for (int i = 0; i < h.num_inst(); ++i) h.mem(i) = copies[i];
}

uint64_t run_timeout(const RunOutcome& want) {
  return want.slots + want.pause_cycles + 40 * want.fails.size() + 20000;
}

// RECORDS
uint32_t record_words(Harness& h, uint32_t inst) {
  if (inst >= static_cast<uint32_t>(h.num_inst())) return 8;
  return 3 + (std::min<uint32_t>(h.shape(inst).width, 144) + 31) / 32;
}

// Reads word 0 first and then only the words that the instance's width can use,
// unless every word is wanted
FailRecord read_record(Harness& h, Master via, uint32_t record, bool all_words, bool* error) {
  LogWords words = h.read_log_record(via, record, 1, error);
  const uint32_t count = all_words ? 8 : record_words(h, (words[0] >> 24) & 0x1F);
  for (uint32_t w = 1; w < count; ++w) {
    const RegResult result = h.reg(via, false, kLogRec + 8 * record + w);
    if (!result.ok()) *error = true;
    words[w] = result.rdata;
  }
  if (!((words[0] >> 31) & 1)) *error = true;
  return FailRecord::from_words(words);
}

bool compare_records(const std::vector<FailRecord>& seen, const std::vector<FailRecord>& want, size_t offset,
                     const char* label) {
  bool same = seen.size() == want.size();
  size_t first = std::min(seen.size(), want.size());
  for (size_t k = 0; k < std::min(seen.size(), want.size()); ++k) {
    if (!seen[k].same_fields(want[k])) {
      same = false;
      first = k;
      break;
    }
  }
  if (same) return true;
  check(false, "%s: %zu records, model %zu, first difference at record %zu", label, seen.size(), want.size(),
        offset + first);
  if (first < seen.size()) note("  seen  %s", seen[first].text().c_str());
  if (first < want.size()) note("  model %s", want[first].text().c_str());
  return false;
}

bool saturated(const std::vector<uint32_t>& counts) {
  return std::any_of(counts.begin(), counts.end(), [](uint32_t count) { return count >= 0xFFFF; });
}

// PORT RECORDER
// Every test access at the memory ports, with the cycles of busy, done and o_irq
// rising. Accesses of one cycle are in instance order.
struct Access {
  uint64_t cycle;
  uint32_t inst;
  bool we;
  uint32_t addr;
  Bits data;
};

struct Trace {
  std::vector<Access> accesses;
  uint64_t busy_rise = 0;
  uint64_t done_rise = 0;
  std::vector<uint64_t> irq_rise;
};

struct Recorder {
  Trace* trace = nullptr;
  bool busy = false;
  bool done = false;
  bool irq = false;

  void attach(Harness& h) {
    h.add_monitor([this](Harness& harness) { edge(harness); });
  }

  void edge(Harness& h) {
    const bool now_busy = h.busy();
    const bool now_done = h.done();
    const bool now_irq = h.irq();
    if (trace) {
      if (now_busy && !busy && trace->busy_rise == 0) trace->busy_rise = h.cycle();
      if (now_done && !done && !now_busy) trace->done_rise = h.cycle();
      if (now_irq && !irq) trace->irq_rise.push_back(h.cycle());
      for (int i = 0; i < h.num_inst(); ++i) {
        const MemPort& port = h.mem_port(i);
        if (!port.test_mode || !port.ce) continue;
        const int width = static_cast<int>(std::min<uint32_t>(h.shape(i).width, 144));
        trace->accesses.push_back({h.cycle(), static_cast<uint32_t>(i), port.we, port.addr,
                                   port.we ? port.wdata & Bits::ones(width) : Bits()});
      }
    }
    busy = now_busy;
    done = now_done;
    irq = now_irq;
  }
};

// HOST RUN WITH STOPS
// The host enables the done and stopped interrupts, starts the run and, at every stop,
// reads STATUS, LOG_COUNT and the records, clears IRQ_STATUS.stopped and writes RESUME.
struct HostOptions {
  Master via = Master::kApb;
  bool all_words = true;     // read all eight words of every record
  uint32_t status_every = 1;  // read STATUS at every n-th stop
  bool check_unheld = true;   // the record at LOG_COUNT reads 0
};

struct LogRegs {
  uint32_t count = 0;
  uint32_t overflow = 0;
  uint32_t total = 0;
  std::vector<FailRecord> held;
};

struct HostRun {
  bool timeout = false;
  bool start_refused = false;
  uint32_t stops = 0;
  std::vector<FailRecord> records;    // read at the stops, in order
  std::vector<uint64_t> resume_end;   // cycle in which each RESUME completed
  RunResult result;
  LogRegs log;
};

LogRegs read_log_regs(Harness& h, Master via, bool all_words = true) {
  LogRegs log;
  log.count = read_ok(h, via, kLogCount);
  log.overflow = read_ok(h, via, kLogOverflow);
  log.total = read_ok(h, via, kLogTotal);
  bool error = false;
  for (uint32_t r = 0; r < log.count && r < kLogRecords; ++r) {
    log.held.push_back(read_record(h, via, r, all_words, &error));
  }
  check(!error, "log record read at done refused or not valid");
  if (log.count < kLogRecords) {
    const uint32_t next = read_ok(h, via, kLogRec + 8 * log.count);
    check(next == 0, "record %u past LOG_COUNT reads 0x%08x", log.count, next);
  }
  return log;
}

void prepare_irq(Harness& h, Master via) {
  write_ok(h, via, kIrqEn, kIrqDone | kIrqStopped);
  write_ok(h, via, kIrqStatus, 0xF);
}

HostRun host_run(Harness& h, const RunSpec& spec, const RunOutcome& want, const HostOptions& options,
                 Recorder* recorder = nullptr, Trace* trace = nullptr) {
  HostRun run;
  const Master saved = h.master;
  const Master setup = h.has_apb() ? Master::kApb : Master::kTap;
  h.master = setup;
  prepare_irq(h, setup);
  if (recorder) recorder->trace = trace;
  run.start_refused = h.start(spec);
  const uint64_t start_cycle = h.cycle();
  const bool stopping = stop_mode(spec.mode) && h.has_diag();
  const uint32_t n = stop_records(spec.mode);
  const uint64_t limit = start_cycle + spec.timeout_cycles + uint64_t(want.log.stops + 1) * 400000;
  for (;;) {
    if (!h.run_until([&] { return h.irq(); }, limit > h.cycle() ? limit - h.cycle() : 1)) {
      run.timeout = true;
      break;
    }
    if (h.done() && !h.busy()) break;
    if (!stopping || run.stops > want.log.stops + 2) {
      check(false, "interrupt without done or stop after %u stops (busy %d, done %d)", run.stops, h.busy(),
            h.done());
      run.timeout = true;
      break;
    }
    h.master = options.via;
    if (options.status_every && run.stops % options.status_every == 0) {
      const uint32_t status = read_ok(h, options.via, kStatus);
      check((status & (kStStopped | kStBusy | kStDone)) == (kStStopped | kStBusy),
            "STATUS 0x%08x at stop %u, expected stopped and busy", status, run.stops);
    }
    const uint32_t count = read_ok(h, options.via, kLogCount);
    check(count == n, "LOG_COUNT %u at stop %u, expected %u", count, run.stops, n);
    bool error = false;
    for (uint32_t r = 0; r < count && r < kLogRecords; ++r) {
      run.records.push_back(read_record(h, options.via, r, options.all_words, &error));
    }
    check(!error, "record read at stop %u refused or not valid", run.stops);
    if (options.check_unheld && count < kLogRecords) {
      const uint32_t next = read_ok(h, options.via, kLogRec + 8 * count);
      check(next == 0, "record %u past LOG_COUNT reads 0x%08x at stop %u", count, next, run.stops);
    }
    write_ok(h, options.via, kIrqStatus, kIrqStopped);
    const RegResult resume = h.resume(options.via);
    check(resume.ok(), "RESUME at stop %u refused", run.stops);
    run.resume_end.push_back(options.via == Master::kApb ? h.apb().results().back().end_cycle : h.cycle());
    ++run.stops;
    h.master = setup;
    if (current->failures > 20) {
      run.timeout = true;
      break;
    }
  }
  if (recorder) recorder->trace = nullptr;
  h.master = setup;
  run.result = h.collect();
  run.result.timeout = run.timeout;
  run.result.start_refused = run.start_refused;
  run.log = read_log_regs(h, setup, options.all_words);
  h.master = saved;
  return run;
}

// The power-on load after i_por_n refuses START until it ends
void wait_fuse_idle(Harness& h) {
  for (int k = 0; k < 400; ++k) {
    if (!(read_ok(h, Master::kApb, kStatus) & kStFuseBusy)) return;
    h.clock(100);
  }
  check(false, "STATUS.fuse_busy still set");
}

// Recovers a harness after a failed run so that the next case starts idle
void recover(Harness& h) {
  if (!h.busy()) return;
  h.reg_write(kCtrl, kAbort);
  if (h.run_until([&] { return !h.busy(); }, 20000)) return;
  h.set_rst_n(false);
  h.clock(10);
  h.set_rst_n(true);
  h.clock(10);
}

// Result registers against the model
void compare_counts(Harness& h, const RunResult& seen, const RunOutcome& want, const char* label) {
  compare_fail_counts(h, seen, want, label);
  const uint32_t expected = kStDone | (want.inst_fail ? kStFail : 0) | (want.err_code ? kStError : 0);
  const uint32_t mask = kStBusy | kStDone | kStFail | kStError | kStAborted | kStStopped;
  check((seen.status & mask) == expected, "%s: STATUS 0x%08x expected 0x%08x in the run bits", label,
        seen.status,
        expected);
}

// Log registers at done against the model, and the counting invariant
void compare_log(const LogRegs& log, const RunResult& seen, const LogPrediction& want, const char* label) {
  check(log.count == want.log_count, "%s: LOG_COUNT %u model %u", label, log.count, want.log_count);
  check(log.overflow == want.log_overflow, "%s: LOG_OVERFLOW %u model %u", label, log.overflow,
        want.log_overflow);
  check(log.total == want.log_total, "%s: LOG_TOTAL %u model %u", label, log.total, want.log_total);
  compare_records(log.held, want.held, 0, label);
  if (!saturated(seen.fail_count) && log.overflow < 0xFFFF) {
    check(sum_of(seen.fail_count) == log.total + log.overflow,
          "%s: sum(FAIL_COUNT) %u, LOG_TOTAL %u + LOG_OVERFLOW %u",
          label, sum_of(seen.fail_count), log.total, log.overflow);
  }
}

// STOPPED TIME
// Every memory must see the same operations in the stopped run as in the straight run.
// The stops may only delay them: an access that follows m stops is delayed by the same
// f(m) cycles in every instance, f(0) is 0, and stopped time is f of all stops.
//
// A stop whose Nth record is decided in cycle d issues its last slot in d + 2, and the
// RESUME served in s issues the next one in s + 6, so the stop adds s + 3 - d cycles.
// STATUS.stopped rises DRAIN + 1 cycles after the stop hold of d + 1 at the earliest and
// o_irq follows one cycle later, so each stop adds at least s - irq + DRAIN + 6 cycles,
// DRAIN = FABRIC_LAT + 12.
//
// Done may come later than the accesses by a tail. After the last RESUME the stopped run
// logs its last records one decision each, and each lands record_lat() + 1 cycles after
// its decision. The straight run decides the same fails one by one while its log has
// room, and it then counts a slot's fails with one pop, which has left the wrappers
// FABRIC_LAT + 1 cycles after the decision. With C of those records counted in the
// straight run, the tail is at most 0 when C is 0 and at most C - 1 + FABRIC_LAT + 1
// otherwise. RUN_CYCLES minus the stopped time and the tail must equal the straight run's.
//
// The tail can be negative. The stopped run receives the vectors of the slots in flight
// during its last stop and decides them back to back after the RESUME, while the
// straight run waits for each to arrive. The lower bound is therefore taken from the
// drain alone. Done rises no earlier than FABRIC_LAT + 13 cycles after the last slot
// (drain end e at t + FABRIC_LAT + 11 at the earliest, done at e + 2), so the tail is at
// least FABRIC_LAT + 13 less the straight run's own distance from its last slot to done.
void check_replay_timing(const Harness& h, const Trace& straight, const Trace& stopped, uint32_t straight_cycles,
                         uint32_t stopped_cycles, uint32_t straight_counted, const HostRun& run, bool resume_exact,
                         const char* label) {
  const uint32_t stops = run.stops;
  if (stopped.irq_rise.size() < stops || run.resume_end.size() < stops) {
    check(false, "%s: %zu o_irq rises for %u stops", label, stopped.irq_rise.size(), stops);
    return;
  }
  if (!straight.busy_rise || !stopped.busy_rise || !straight.done_rise || !stopped.done_rise) {
    check(false, "%s: busy or done edge not seen", label);
    return;
  }
  std::vector<std::vector<const Access*>> s(32);
  std::vector<std::vector<const Access*>> p(32);
  for (const Access& x : straight.accesses) s[x.inst].push_back(&x);
  for (const Access& x : stopped.accesses) p[x.inst].push_back(&x);
  const auto rises = stopped.irq_rise.begin();
  auto stops_before = [&](uint64_t cycle) {
    return static_cast<uint32_t>(std::lower_bound(rises, rises + stops, cycle) - rises);
  };

  // Delay of every access after m stops
  std::vector<int64_t> f(stops + 1, INT64_MIN);
  f[0] = 0;
  int reported = 0;
  for (uint32_t i = 0; i < 32; ++i) {
    bool same = s[i].size() == p[i].size();
    for (size_t k = 0; same && k < s[i].size(); ++k)
      same = s[i][k]->we == p[i][k]->we && s[i][k]->addr == p[i][k]->addr && s[i][k]->data == p[i][k]->data;
    if (!same) {
      check(false, "%s: instance %u sees other memory operations than in the straight run", label, i);
      return;
    }
    for (size_t k = 0; k < s[i].size(); ++k) {
      const uint32_t m = stops_before(p[i][k]->cycle);
      const int64_t delay = static_cast<int64_t>(p[i][k]->cycle - stopped.busy_rise) -
                            static_cast<int64_t>(s[i][k]->cycle - straight.busy_rise);
      if (f[m] == INT64_MIN) f[m] = delay;
      if (f[m] != delay && reported++ == 0) {
        check(false, "%s: access %zu of instance %u after %u stops delayed by %lld cycles, others by %lld",
              label, k, i, m, static_cast<long long>(delay), static_cast<long long>(f[m]));
      }
    }
  }
  const int64_t done_delay = static_cast<int64_t>(stopped.done_rise - stopped.busy_rise) -
                             static_cast<int64_t>(straight.done_rise - straight.busy_rise);

  // Delays grow across stops by at least their stop time. A last stop after the last
  // access is measured at done.
  const int64_t drain = h.fabric_lat() + 12;
  const int64_t response = static_cast<int64_t>(reg_lat(h));
  int64_t least = 0;
  uint32_t last = 0;
  for (uint32_t m = 1; m <= stops; ++m) {
    const int64_t served = static_cast<int64_t>(run.resume_end[m - 1]) - response;
    least += served - static_cast<int64_t>(stopped.irq_rise[m - 1]) + drain + 6;
    if (m == stops && f[m] == INT64_MIN) f[m] = done_delay;
    if (f[m] == INT64_MIN) continue;
    const int64_t added = f[m] - f[last];
    check(added > 0 && (!resume_exact || added >= least),
          "%s: stops %u to %u add %lld cycles, at least %lld expected from STATUS.stopped and RESUME", label,
          last + 1, m, static_cast<long long>(added), static_cast<long long>(least));
    least = 0;
    last = m;
  }
  const int64_t stopped_time = f[stops];
  const int64_t tail = done_delay - stopped_time;

  // Bounds of the tail
  // The recorder takes the memory ports at the edge that ends their cycle, so an access
  // is listed one cycle later than the done edge of the same cycle would be.
  const int64_t fabric = h.fabric_lat();
  int64_t last_slot = INT64_MIN;
  for (const Access& x : straight.accesses) {
    const int64_t made = static_cast<int64_t>(x.cycle) - 1;
    const int64_t slot = made - (fabric + 6 - static_cast<int64_t>(h.shape(x.inst).read_lat));
    last_slot = std::max(last_slot, slot);
  }
  if (last_slot == INT64_MIN) {
    check(false, "%s: no access in the straight run", label);
    return;
  }
  const int64_t straight_end = static_cast<int64_t>(straight.done_rise) - last_slot;
  check(straight_end >= fabric + 13, "%s: straight run done %lld cycles after its last slot, at least %lld expected",
        label, static_cast<long long>(straight_end), static_cast<long long>(fabric + 13));
  const int64_t fewest = fabric + 13 - straight_end;
  const uint32_t counted = std::min(run.log.count, straight_counted);
  const int64_t most = counted ? counted + fabric : 0;
  check(tail >= fewest && tail <= most,
        "%s: done %lld cycles later than the accesses, expected %lld to %lld with %u of the %u records after the "
        "last stop counted in the straight run",
        label, static_cast<long long>(tail), static_cast<long long>(fewest), static_cast<long long>(most), counted,
        run.log.count);
  check(static_cast<int64_t>(stopped_cycles) - stopped_time - tail == static_cast<int64_t>(straight_cycles),
        "%s: RUN_CYCLES %u minus stopped time %lld and tail %lld is not the straight run's %u", label,
        stopped_cycles, static_cast<long long>(stopped_time), static_cast<long long>(tail), straight_cycles);
}

// FAULT MAPS
// Kinds whose effect depends only on the access sequence, so retention is left out
struct FaultPicker {
  const InstShape& shape;
  uint64_t& state;

  uint32_t below(uint32_t limit) { return static_cast<uint32_t>(splitmix(state) % limit); }
  uint32_t word() { return shape.pack(below(shape.banks), below(shape.rows), below(shape.colmux)); }
  uint32_t bit() { return below(std::min<uint32_t>(shape.width, 144)); }
  std::string cell() { return std::to_string(word()) + ":" + std::to_string(bit()); }
  std::string two_cells() {
    const std::string a = cell();
    std::string b = cell();
    while (b == a) b = cell();
    return a + " " + b;
  }
  std::string two_words() {
    const uint32_t a = word();
    uint32_t b = word();
    while (b == a) b = word();
    return std::to_string(a) + " " + std::to_string(b);
  }

  std::string make() {
    switch (below(13)) {
      case 0: return std::string(below(2) ? "<x/1> " : "<x/0> ") + cell();
      case 1: return std::string(below(2) ? "<^/0> " : "<v/1> ") + cell();
      case 2: return std::string(below(2) ? "<^/~> " : "<v/~> ") + two_cells();
      case 3: return std::string(below(2) ? "<^/0> " : "<v/1> ") + two_cells();
      case 4: return std::string(below(2) ? "<1/0> " : "<0/1> ") + two_cells();
      case 5: return "<r/~> " + cell();
      case 6: return "<rr/~> " + cell();
      case 7: return std::string(below(2) ? "<00/1> " : "<11/0> ") + cell();
      case 8: return "<x/L> " + cell();
      case 9: return "AF alias " + two_words();
      case 10: return "AF multi " + two_words();
      case 11: return "AF none " + std::to_string(word());
      default: return shape.aw() ? "ADOF " + std::to_string(word()) + " " + std::to_string(below(shape.aw()))
                                 : "<x/1> " + cell();
    }
  }
};


// REPLAY PROGRAMS
struct Program {
  std::string name;
  uint32_t mode = 0;
  std::vector<uint64_t> ucode;
  uint32_t slots_per_address = 0;
};

// Programs by cost: 0 for deep groups, 1 for groups of medium depth, 2 for the rest
Program pick_program(uint64_t& state, int cost) {
  const uint32_t choice = cost == 0 ? 5 : cost == 1 ? 4 + static_cast<uint32_t>(splitmix(state) % 2)
                                                    : static_cast<uint32_t>(splitmix(state) % 5);
  Program p;
  p.mode = kSrcUcode;
  switch (choice) {
    case 0:
      p.name = "March C-";
      p.mode = kMarchCm;
      p.slots_per_address = 10;
      break;
    case 1: {
      const uint32_t pow = static_cast<uint32_t>(splitmix(state) % 13);
      p.name = "complement and 2^" + std::to_string(pow);
      p.ucode = {element(false, false, kLinear, 0, {kW0}), element(false, false, kLinear, 0, {kR0, kW1}),
                 element(true, true, kComplement, 0, {kR1, kW0}), element(false, false, kPow2, pow, {kR0}),
                 end()};
      p.slots_per_address = 6;
      break;
    }
    case 2: {
      // Two patterns, or one walking pattern over walk indices 0 and 1
      const uint32_t patterns[] = {kChecker, kRowStripe, kColStripe, kWalkOnes, kWalkZeros, kAddrUnique,
                                   kLfsr};
      const uint32_t a = patterns[splitmix(state) % 7];
      const bool walking = a == kWalkOnes || a == kWalkZeros;
      uint32_t b = walking ? a : patterns[splitmix(state) % 7];
      if (b == kWalkOnes || b == kWalkZeros || b == a) b = walking ? a : kSolid;
      p.name = "background loop " + std::to_string(a) + "," + std::to_string(b);
      p.ucode = {bg_begin((1u << a) | (1u << b), walking ? 1 : 0), element(false, true, kLinear, 0, {kW1}),
                 element(true, false, kLinear, 0, {kR1, kW0, kR0}), bg_end(), end()};
      p.slots_per_address = 8;
      break;
    }
    case 3:
      p.name = "hammer and idle";
      p.ucode = {element(false, false, kLinear, 0, {kW0, kR0, kSkip0}, 1),
                 element(true, false, kLinear, 0, {kR0, kIdleOp, kW1, kR1}), end()};
      p.slots_per_address = 8;
      break;
    case 4:
      p.name = "short march";
      p.ucode = {element(false, false, kLinear, 0, {kW0}), element(true, false, kLinear, 0, {kR0, kW1}),
                 element(false, false, kLinear, 0, {kR1}), end()};
      p.slots_per_address = 4;
      break;
    default:
      p.name = "write and read-write";
      p.ucode = {element(false, false, kLinear, 0, {kW0}), element(true, false, kLinear, 0, {kR0, kW1}),
                 end()};
      p.slots_per_address = 3;
      break;
  }
  return p;
}

RunConfig config_of(Harness& h, const Program& program, uint32_t sel) {
  return make_config(h, program.mode, sel, program.ucode);
}

// REPLAY EQUIVALENCE

struct ReplayPlan {
  uint32_t sel = 0;
  Program program;
  uint32_t stop_n = 0;
  Master via = Master::kApb;
};

// Instance choice per build. Deep instances join a few maps only, to keep the runs short.
uint32_t pick_instances(Harness& h, uint64_t& state, int map) {
  uint32_t sel = 0;
  auto maybe = [&](uint32_t inst, uint32_t in) {
    if (splitmix(state) % in == 0) sel |= 1u << inst;
  };
  if (h.num_inst() == 8) {
    maybe(2, 3);
    maybe(4, 3);
    maybe(3, 2);
    maybe(6, 2);
    maybe(1, 12);
    maybe(5, 12);
    if (map % 50 == 7) sel |= 1u << 7;
    if (map % 50 == 31) sel |= 1u << 0;
    const uint32_t small[] = {2, 3, 4, 6};
    while (__builtin_popcount(sel) < 2) sel |= 1u << small[splitmix(state) % 4];
    return sel;
  }
  // Max build: instances of at most 256 words, often one of up to 512, and now and then a
  // deeper one
  std::vector<uint32_t> small;
  std::vector<uint32_t> medium;
  for (int i = 0; i < h.num_inst(); ++i) {
    if (h.shape(i).depth <= 256) small.push_back(static_cast<uint32_t>(i));
    else if (h.shape(i).depth <= 512) medium.push_back(static_cast<uint32_t>(i));
  }
  const int count = 2 + static_cast<int>(splitmix(state) % 5);
  for (int k = 0; k < count; ++k) sel |= 1u << small[splitmix(state) % small.size()];
  if (splitmix(state) % 2) sel |= 1u << medium[splitmix(state) % medium.size()];
  if (map % 10 == 4) sel |= 1u << 13;
  if (map % 10 == 9) sel |= 1u << 9;
  return sel;
}

// Element length of a group in linear mode and in the other modes
uint64_t group_length(Harness& h, uint32_t sel) {
  uint64_t length = 0;
  for (int i = 0; i < h.num_inst(); ++i)
    if ((sel >> i) & 1u) length = std::max<uint64_t>(length, uint64_t(1) << h.shape(i).aw());
  return length;
}

void inject_map(Harness& h, uint32_t sel, uint64_t& state) {
  for (int i = 0; i < h.num_inst(); ++i) {
    h.mem(i).clear_faults();
    if (!((sel >> i) & 1u)) continue;
    FaultPicker picker{h.shape(i), state};
    const int faults = 3 + static_cast<int>(splitmix(state) % 6);
    for (int f = 0; f < faults; ++f) {
      const std::string fault = picker.make();
      try {
        h.mem(i).add_fault(fault);
      } catch (const std::exception& error) {
        check(false, "fault '%s' on instance %d: %s", fault.c_str(), i, error.what());
      }
    }
  }
}

struct ReplayBench {
  std::unique_ptr<Harness> h;
  Recorder recorder;
};

ReplayBench& replay_bench() {
  static ReplayBench bench;
  if (!bench.h) {
    bench.h = watched_harness(900);
    bench.recorder = Recorder();
    bench.recorder.attach(*bench.h);
  }
  return bench;
}

// A START within NUM_INST + 2 cycles of a new INST_SEL or TOGGLE_BUDGET adds the rest of
// the group formation to RUN_CYCLES. Both runs of a replay start with the groups formed.
void settle_groups(Harness& h, const RunConfig& config) {
  write_ok(h, h.master, kInstSel, config.inst_sel);
  write_ok(h, h.master, kToggleBudget, config.toggle_budget);
  h.clock(h.num_inst() + 8);
}

// One configuration run straight in count mode and again in stop mode from the same
// memory contents, each compared with the model, then against each other at the ports
struct ReplayResult {
  uint32_t stops = 0;
  uint32_t straight_cycles = 0;
  uint32_t stopped_cycles = 0;
};

ReplayResult replay(Harness& h, Recorder& recorder, const RunConfig& config, const RunOutcome& want,
                    uint32_t stop_n,
                    Master via) {
  load_program(h, config);
  settle_groups(h, config);
  const std::vector<MemModel> before = snapshot(h);
  const uint64_t asserts = h.assertion_errors();
  const bool tap = via == Master::kTap;

  // Straight run in count mode
  Trace straight;
  const HostRun count_run = host_run(h, spec_of(config, run_timeout(want)), want, HostOptions(), &recorder,
                                     &straight);
  compare_counts(h, count_run.result, want, "count mode");
  compare_log(count_run.log, count_run.result, want.log, "count mode");

  // Same memories, stop mode
  restore(h, before);
  RunConfig stopped_config = config;
  stopped_config.mode |= stop_bits(stop_n);
  RunOutcome stopped_want = want;
  stopped_want.log = predict_log(want.fails, stopped_config.mode);
  HostOptions options;
  options.via = via;
  options.all_words = !tap;
  options.check_unheld = !tap;
  Trace stopped;
  const HostRun stop_run =
      host_run(h, spec_of(stopped_config, run_timeout(want)), stopped_want, options, &recorder, &stopped);
  compare_counts(h, stop_run.result, want, "stop mode");
  check(stop_run.stops == stopped_want.log.stops, "stop mode: %u stops, expected %u", stop_run.stops,
        stopped_want.log.stops);
  std::vector<FailRecord> all = stop_run.records;
  all.insert(all.end(), stop_run.log.held.begin(), stop_run.log.held.end());
  compare_records(all, want.fails, 0, "stop mode records in order");
  compare_log(stop_run.log, stop_run.result, stopped_want.log, "stop mode");
  if (!stop_run.timeout && !count_run.timeout) {
    check_replay_timing(h, straight, stopped, count_run.result.run_cycles, stop_run.result.run_cycles,
                        count_run.log.overflow, stop_run, !tap, "replay timing");
  }
  check(h.assertion_errors() == asserts, "%llu assertion errors in this replay",
        static_cast<unsigned long long>(h.assertion_errors() - asserts));
  return {stop_run.stops, count_run.result.run_cycles, stop_run.result.run_cycles};
}

void test_replay_map(int map) {
  ReplayBench& bench = replay_bench();
  Harness& h = *bench.h;
  recover(h);
  uint64_t state = 0x5EED0000ull + static_cast<uint64_t>(map) * 7919;
  const bool tap = map % 32 == 5;
  ReplayPlan plan;
  RunOutcome want;
  RunConfig config;

  // A TAP map keeps its fail count small, because every TAP access takes about 1,000 cycles
  for (int attempt = 0; attempt < 20; ++attempt) {
    plan.sel = pick_instances(h, state, map);
    const uint64_t length = group_length(h, plan.sel);
    const uint64_t short_group = h.num_inst() == 8 ? 1024 : 128;
    plan.program = pick_program(state, length > 2048 ? 0 : (length > short_group || tap) ? 1 : 2);
    plan.stop_n = static_cast<uint32_t>(splitmix(state) % 16);
    plan.via = tap ? Master::kTap : Master::kApb;
    inject_map(h, plan.sel, state);
    config = config_of(h, plan.program, plan.sel);
    want = predict(h, config);
    if (!tap || (want.fails.size() >= 2 && want.fails.size() <= 6)) break;
  }
  const uint64_t stops = want.fails.size() / (plan.stop_n + 1);
  arm(h, 4 * run_timeout(want) + (tap ? 1500 : 150) * 1000ull * (stops + 2) + 400000);
  const ReplayResult result = replay(h, bench.recorder, config, want, plan.stop_n, plan.via);
  note("sel 0x%08x, %s, stop_n %u via %s: %zu fails, %u stops, RUN_CYCLES %u straight, %u stopped", plan.sel,
       plan.program.name.c_str(), plan.stop_n, master_name(plan.via), want.fails.size(), result.stops,
       result.straight_cycles, result.stopped_cycles);
}

// DIRECTED CASES

void clear_all(Harness& h) {
  for (int i = 0; i < h.num_inst(); ++i) h.mem(i).clear_faults();
}

// Straight or stopped run compared record by record
HostRun run_compared(Harness& h, const RunConfig& config, const char* label,
                     const HostOptions& options = HostOptions(),
                     RunOutcome* outcome = nullptr) {
  load_program(h, config);
  const RunOutcome want = predict(h, config);
  const uint64_t asserts = h.assertion_errors();
  const HostRun run = host_run(h, spec_of(config, run_timeout(want)), want, options);
  compare_counts(h, run.result, want, label);
  if (stop_mode(config.mode)) {
    check(run.stops == want.log.stops, "%s: %u stops, expected %u", label, run.stops, want.log.stops);
    std::vector<FailRecord> all = run.records;
    all.insert(all.end(), run.log.held.begin(), run.log.held.end());
    compare_records(all, want.fails, 0, label);
  }
  compare_log(run.log, run.result, want.log, label);
  check(h.assertion_errors() == asserts, "%s: %llu assertion errors", label,
        static_cast<unsigned long long>(h.assertion_errors() - asserts));
  if (outcome) *outcome = want;
  return run;
}

// T1: fault-free March C- in count mode issues a slot every cycle inside elements
void test_t1_no_hold() {
  auto h = watched_harness(1001);
  arm(*h, 400000);
  Recorder recorder;
  recorder.attach(*h);
  Trace trace;
  recorder.trace = &trace;
  const RunConfig config = make_config(*h, kMarchCm, 0x1);
  const HostRun run = run_compared(*h, config, "March C- fault-free");
  recorder.trace = nullptr;
  const uint32_t n = h->shape(0).depth;
  check(run.result.run_cycles <= 10 * n + 64, "RUN_CYCLES %u, limit %u", run.result.run_cycles, 10 * n + 64);
  // Six elements, at most two idle slots between two of them
  const uint64_t span =
      trace.accesses.empty() ? 0 : trace.accesses.back().cycle - trace.accesses.front().cycle + 1;
  check(trace.accesses.size() == 10ull * n, "%zu accesses, expected %u", trace.accesses.size(), 10 * n);
  check(span <= 10ull * n + 2 * 5, "accesses span %llu cycles for %u slots",
        static_cast<unsigned long long>(span),
        10 * n);
  note("RUN_CYCLES %u, accesses over %llu cycles", run.result.run_cycles,
       static_cast<unsigned long long>(span));
}

// T2: stop after every record, two instances fail on the first read and one on every read
void test_t2_garbage_stop_one() {
  auto h = watched_harness(1002);
  arm(*h, 3000000);
  const uint32_t a = 2;
  const uint32_t b = 6;
  h->mem(a).add_fault(saf(0, 5));
  h->mem(b).add_fault("GARBAGE");
  HostOptions options;
  options.all_words = false;
  options.status_every = 16;
  options.check_unheld = false;
  RunOutcome want;
  const HostRun run = run_compared(*h,
                                   make_config(*h, kSrcUcode | stop_bits(0), (1u << a) | (1u << b),
                                               write_read()),
                                   "garbage, stop after one", options, &want);
  check(want.fails.size() > 200 && want.fails[0].inst == a && want.fails[1].inst == b,
        "model does not start with instances %u then %u", a, b);
  note("%zu fails, %u stops, RUN_CYCLES %u", want.fails.size(), run.stops, run.result.run_cycles);
}

// T3 and DR-4: count mode, 15 records held, then one slot fails in several instances
void test_t3_log_one_short(const std::vector<uint32_t>& others) {
  auto h = watched_harness(1003);
  arm(*h, 1000000);
  const uint32_t first = 2;
  uint32_t sel = 1u << first;
  for (uint32_t k = 0; k < 15; ++k) h->mem(first).add_fault(saf(k, k % 8));
  const uint32_t word = 20;
  h->mem(first).add_fault(saf(word, 1));
  for (const uint32_t i : others) {
    h->mem(i).add_fault(saf(word, 0));
    sel |= 1u << i;
  }
  RunOutcome want;
  const HostRun run = run_compared(*h, make_config(*h, kSrcUcode, sel, write_read()), "count mode",
                                   HostOptions(), &want);
  check(want.fails.size() == 16 + others.size(), "model has %zu fails", want.fails.size());
  const bool sixteenth = run.log.held.size() == 16 && run.log.held[15].inst == first &&
                         run.log.held[15].row * h->shape(first).colmux + run.log.held[15].col == word;
  check(sixteenth, "record 16 is not instance %u word %u", first, word);
  check(run.log.overflow == others.size(), "LOG_OVERFLOW %u, expected %zu", run.log.overflow, others.size());
  check(run.result.fail_count[first] == 16, "FAIL_COUNT[%u] %u, expected 16", first,
        run.result.fail_count[first]);
  for (const uint32_t i : others)
    check(run.result.fail_count[i] == 1, "FAIL_COUNT[%u] %u, expected 1", i, run.result.fail_count[i]);
}

// T4: stop at 16 records, the slot that fills the log fails in three instances
void test_t4_stop_sixteen() {
  auto h = watched_harness(1004);
  arm(*h, 1000000);
  const uint32_t first = 2;
  const std::vector<uint32_t> others =
      h->num_inst() == 8 ? std::vector<uint32_t>{5, 7} : std::vector<uint32_t>{9, 13};
  uint32_t sel = 1u << first;
  for (uint32_t k = 0; k < 15; ++k) h->mem(first).add_fault(saf(k, 1));
  const uint32_t word = 20;
  h->mem(first).add_fault(saf(word, 2));
  for (const uint32_t i : others) {
    h->mem(i).add_fault(saf(word, 3));
    sel |= 1u << i;
  }
  RunOutcome want;
  const HostRun run = run_compared(*h, make_config(*h, kSrcUcode | stop_bits(15), sel, write_read()),
                                   "stop at 16",
                                   HostOptions(), &want);
  check(run.stops == 1 && run.records.size() == 16, "%u stops with %zu records, expected one stop of 16",
        run.stops,
        run.records.size());
  check(run.log.held.size() == 2 && run.log.held[0].inst == others[0] && run.log.held[1].inst == others[1],
        "records after RESUME are not instances %u and %u", others[0], others[1]);
  check(run.log.overflow == 0 && run.log.total == 18, "LOG_OVERFLOW %u LOG_TOTAL %u, expected 0 and 18",
        run.log.overflow, run.log.total);
}

// T5: RESUME written while the stop drains is refused, once stopped it is accepted
void test_t5_resume_draining() {
  auto h = watched_harness(1005);
  arm(*h, 2000000);
  const uint32_t inst = 6;
  const uint32_t word = 77;
  h->mem(inst).add_fault(saf(word, 4));
  const RunConfig config = make_config(*h, kSrcUcode | stop_bits(0), 1u << inst, write_read());
  load_program(*h, config);

  uint64_t access_cycle = 0;
  int64_t post_at = -1;
  size_t posted = SIZE_MAX;
  uint64_t irq_cycle = 0;
  bool irq_before = false;
  h->add_monitor([&](Harness& harness) {
    const MemPort& port = harness.mem_port(inst);
    if (port.test_mode && port.ce && !port.we && port.addr == word && access_cycle == 0) {
      access_cycle = harness.cycle();
    }
    const uint64_t due = access_cycle + static_cast<uint64_t>(post_at);
    if (access_cycle && post_at >= 0 && harness.cycle() + 1 == due) {
      ApbBfm::Transfer transfer;
      transfer.write = true;
      transfer.addr = kCtrl;
      transfer.wdata = kResume;
      posted = harness.apb().post(transfer);
      post_at = -1;
    }
    if (harness.irq() && !irq_before && irq_cycle == 0) irq_cycle = harness.cycle();
    irq_before = harness.irq();
  });

  int refused_in_window = 0;
  int accepted = 0;
  int64_t last_refused = INT64_MIN;
  int64_t first_accepted = INT64_MIN;
  int64_t irq_at = 0;
  for (int offset = 4; offset <= 40; ++offset) {
    const RunOutcome want = predict(*h, config);
    prepare_irq(*h, Master::kApb);
    access_cycle = 0;
    irq_cycle = 0;
    posted = SIZE_MAX;
    post_at = offset;
    check(!h->start(spec_of(config, 100000)), "offset %d: START refused", offset);
    if (!h->run_until([&] { return posted != SIZE_MAX && h->apb().results()[posted].done; }, 50000)) {
      check(false, "offset %d: RESUME never posted (failing read at cycle %llu)", offset,
            static_cast<unsigned long long>(access_cycle));
      recover(*h);
      continue;
    }
    const ApbBfm::Transfer resume = h->apb().results()[posted];
    h->run_until([&] { return h->irq(); }, 5000);
    const uint32_t status = read_ok(*h, Master::kApb, kStatus);
    const int64_t setup = static_cast<int64_t>(resume.setup_cycle) - static_cast<int64_t>(access_cycle);
    const int64_t end = static_cast<int64_t>(resume.end_cycle) - static_cast<int64_t>(access_cycle);
    const int64_t irq = static_cast<int64_t>(irq_cycle) - static_cast<int64_t>(access_cycle);
    // A RESUME served in s is judged on STATUS.stopped of s + 1, and o_irq rises one
    // cycle after STATUS.stopped, so it is refused exactly when PREADY comes before
    // o_irq + R - 2
    const uint64_t threshold = irq_cycle + reg_lat(*h) - 2;
    if (resume.slverr) {
      check(irq_cycle == 0 || resume.end_cycle < threshold,
            "offset %d: RESUME refused after stopped (ends at +%lld, o_irq at +%lld)", offset,
            static_cast<long long>(end), static_cast<long long>(irq));
      check((status & (kStStopped | kStBusy)) == (kStStopped | kStBusy),
            "offset %d: not stopped after the refused RESUME, STATUS 0x%08x",
            offset, status);
      const uint32_t count = read_ok(*h, Master::kApb, kLogCount);
      bool error = false;
      const FailRecord record = read_record(*h, Master::kApb, 0, true, &error);
      check(count == 1 && !error && !want.fails.empty() && record.same_fields(want.fails[0]),
            "offset %d: log does not hold the record after a refused RESUME (LOG_COUNT %u)", offset, count);
      if (setup >= 8) ++refused_in_window;
      write_ok(*h, Master::kApb, kIrqStatus, kIrqStopped);
      check(h->resume(Master::kApb).ok(), "offset %d: RESUME once stopped refused", offset);
    } else {
      ++accepted;
      check(irq_cycle != 0 && resume.end_cycle >= threshold,
            "offset %d: RESUME accepted before stopped (ends at +%lld, o_irq at +%lld)", offset,
            static_cast<long long>(end), static_cast<long long>(irq));
    }
    if (!wait_run_end(*h, 20000)) {
      check(false, "offset %d: run did not finish", offset);
      recover(*h);
      continue;
    }
    const LogRegs log = read_log_regs(*h, Master::kApb);
    check(log.count == 0 && log.total == 1 && log.overflow == 0,
          "offset %d: LOG_COUNT %u LOG_TOTAL %u at done", offset, log.count, log.total);
    if (resume.slverr) last_refused = end;
    else if (first_accepted == INT64_MIN) first_accepted = end;
    irq_at = irq;
  }
  note("RESUME refused up to PREADY at +%lld, accepted from +%lld, o_irq at +%lld after the failing read",
       static_cast<long long>(last_refused), static_cast<long long>(first_accepted),
       static_cast<long long>(irq_at));
  check(refused_in_window > 0, "no RESUME was refused in the window between the fail and STATUS.stopped");
  check(accepted > 0, "no RESUME was late enough to be accepted");
}

// T6: the last reads of the program fail, done waits for every record, a START in the
// cycle after done logs only the new run's fails
void test_t6_last_read() {
  auto h = watched_harness(1006);
  arm(*h, 2000000);
  std::vector<uint32_t> tail;
  std::vector<uint64_t> program;
  uint32_t sel = 0;
  if (h->num_inst() == 8) {
    // Instances 2 and 4 have aw 10, so the complement element ends on both of them
    tail = {2, 4};
    for (const uint32_t i : tail)
      for (uint32_t word = 508; word <= 515; ++word) h->mem(i).add_fault(saf(word, 0));
    for (uint32_t word = 0; word < 5; ++word) h->mem(6).add_fault(saf(word, 1));
    sel = 0x54;
    program = {element(false, false, kComplement, 0, {kW0}), element(false, false, kComplement, 0, {kR0}),
               end()};
  } else {
    // Instances 5, 8 and 11 have 128 words, so the last slot reads all three
    tail = {5, 8, 11};
    for (const uint32_t i : tail) h->mem(i).add_fault(saf(127, 0));
    for (uint32_t word = 0; word < 14; ++word) h->mem(1).add_fault(saf(word, 1));
    sel = (1u << 1) | (1u << 5) | (1u << 8) | (1u << 11);
    program = write_read();
  }
  const RunConfig config = make_config(*h, kSrcUcode, sel, program);
  load_program(*h, config);
  const RunOutcome want = predict(*h, config);

  // At done the faults change and START is posted for the next cycle
  std::vector<MemModel> second_memories;
  bool armed = true;
  size_t start_index = SIZE_MAX;
  bool done_before = h->done();
  h->add_monitor([&](Harness& harness) {
    const bool done = harness.done() && !harness.busy();
    if (armed && done && !done_before) {
      armed = false;
      for (const uint32_t i : tail) {
        harness.mem(i).clear_faults();
        harness.mem(i).add_fault(saf(3, 2));
      }
      second_memories = snapshot(harness);
      ApbBfm::Transfer transfer;
      transfer.write = true;
      transfer.addr = kCtrl;
      transfer.wdata = kStart;
      start_index = harness.apb().post(transfer);
    }
    done_before = done;
  });
  prepare_irq(*h, Master::kApb);
  check(!h->start(spec_of(config, 100000)), "START refused");
  if (!h->run_until([&] { return start_index != SIZE_MAX && h->apb().results()[start_index].done; },
                    200000)) {
    check(false, "first run did not end");
    return;
  }
  check(!h->apb().results()[start_index].slverr, "START in the cycle after done refused");
  check(want.fails.size() >= 16 && want.fails.back().slot == want.fails[want.fails.size() - 2].slot,
        "model: the last slot does not fail in several instances");
  RunResult second = h->wait_done(200000, h->cycle());
  // The first run's log is gone, so its done state is checked through the second run's
  // START having been accepted after done, and the second run's log below
  std::vector<MemModel> current_memories = snapshot(*h);
  restore(*h, second_memories);
  const RunOutcome want_second = predict(*h, config);
  restore(*h, current_memories);
  compare_counts(*h, second, want_second, "second run");
  const LogRegs log = read_log_regs(*h, Master::kApb);
  compare_log(log, second, want_second.log, "second run");
  check(want_second.fails.size() == tail.size() + (h->num_inst() == 8 ? 5 : 14),
        "model of the second run has %zu fails", want_second.fails.size());

  // Same first run again, read at done
  for (const uint32_t i : tail) {
    h->mem(i).clear_faults();
    if (h->num_inst() == 8) {
      for (uint32_t word = 508; word <= 515; ++word) h->mem(i).add_fault(saf(word, 0));
    } else {
      h->mem(i).add_fault(saf(127, 0));
    }
  }
  run_compared(*h, config, "count mode, last reads fail");
}

// FIRST RUN AFTER POWER-UP
// The reference for a run that follows an abort or reset, on a harness of its own
struct Reference {
  std::unique_ptr<Harness> harness;
  RunConfig config;
  HostRun run;
};

using Setup = std::function<void(Harness&)>;

Reference power_up_run(uint64_t seed, const Setup& setup, uint32_t mode, uint32_t sel) {
  Reference reference;
  reference.harness = watched_harness(seed);
  arm(*reference.harness, 2000000);
  setup(*reference.harness);
  reference.config = make_config(*reference.harness, mode, sel, write_read());
  reference.run = run_compared(*reference.harness, reference.config, "first run after power-up");
  return reference;
}

// A second harness of the seed with the same faults and program
std::unique_ptr<Harness> second_harness(uint64_t seed, const Setup& setup, const RunConfig& config,
                                        uint64_t cycles) {
  auto h = watched_harness(seed);
  arm(*h, cycles);
  setup(*h);
  load_program(*h, config);
  return h;
}

// The run again after an abort or reset, against the first run after power-up
void compare_with_reference(Harness& h, const Reference& reference, const char* after) {
  const HostRun again = run_compared(h, reference.config, (std::string("run after ") + after).c_str());
  check(again.result.run_cycles == reference.run.result.run_cycles, "RUN_CYCLES %u after %s, first run %u",
        again.result.run_cycles, after, reference.run.result.run_cycles);
  compare_records(again.records, reference.run.records, 0, "records against the first run");
}

// T7: abort while stopped with fails pending, then the same run again
void test_t7_abort_stopped() {
  const uint64_t seed = 1007;
  const std::vector<uint32_t> insts = {2, 3, 6};
  uint32_t sel = 0;
  for (const uint32_t i : insts) sel |= 1u << i;
  auto setup = [&](Harness& h) {
    for (const uint32_t i : insts) {
      h.mem(i).add_fault(saf(10, 1));
      h.mem(i).add_fault(saf(40, 2));
    }
  };
  const Reference reference = power_up_run(seed, setup, kSrcUcode | stop_bits(0), sel);
  const RunConfig& config = reference.config;
  auto h = second_harness(seed, setup, config, 2000000);
  const RunOutcome want = predict(*h, config);
  prepare_irq(*h, Master::kApb);
  check(!h->start(spec_of(config, 100000)), "START refused");
  check(h->run_until([&] { return h->irq(); }, 100000), "no stop");
  const uint32_t status = read_ok(*h, Master::kApb, kStatus);
  check((status & (kStStopped | kStBusy)) == (kStStopped | kStBusy), "STATUS 0x%08x, expected stopped",
        status);
  write_ok(*h, Master::kTap, kCtrl, kAbort);
  check(wait_run_end(*h, 2000), "abort did not end the run");
  const RunResult aborted = h->collect();
  check((aborted.status & (kStDone | kStAborted | kStStopped | kStBusy)) == (kStDone | kStAborted),
        "STATUS 0x%08x after abort, expected done and aborted, not stopped", aborted.status);
  const LogRegs log = read_log_regs(*h, Master::kApb);
  check(log.count == 1 && log.total == 1 && log.overflow == 0,
        "LOG_COUNT %u LOG_TOTAL %u LOG_OVERFLOW %u after abort",
        log.count, log.total, log.overflow);
  compare_records(log.held, {want.fails[0]}, 0, "log kept after abort");
  // Slots already issued complete, so FAIL_COUNT covers the fails of a slot prefix
  bool prefix = false;
  for (size_t cut = 0; cut <= want.fails.size() && !prefix; ++cut) {
    if (cut > 0 && cut < want.fails.size() && want.fails[cut].slot == want.fails[cut - 1].slot) continue;
    std::vector<uint32_t> counts(h->num_inst(), 0);
    for (size_t k = 0; k < cut; ++k) counts[want.fails[k].inst]++;
    prefix = counts == aborted.fail_count;
  }
  check(prefix, "FAIL_COUNT after abort is not the count of a slot prefix of the model's fails");

  // START after the aborted stop run runs like the first run after power-up
  compare_with_reference(*h, reference, "abort");
}

// T8: fails of one slot are logged in instance order
void test_t8_instance_order() {
  auto h = watched_harness(1008);
  arm(*h, 1000000);
  const int n = std::min(h->num_inst(), 8);
  uint32_t sel = 0;
  for (int i = 0; i < n; ++i) {
    if (i < 2) h->mem(i).add_fault(saf(3, 0));
    h->mem(i).add_fault(saf(5, static_cast<uint32_t>(i) % 8));
    sel |= 1u << i;
  }
  // Instances 0 and 7 are deep in the default build, so the element runs over 8,192 words
  RunOutcome want;
  const HostRun run = run_compared(*h, make_config(*h, kSrcUcode, sel, write_read()), "count mode",
                                   HostOptions(), &want);
  std::vector<uint32_t> order;
  for (const auto& record : run.log.held) order.push_back(record.inst);
  std::vector<uint32_t> expected = {0, 1};
  for (int i = 0; i < n; ++i) expected.push_back(static_cast<uint32_t>(i));
  check(order == expected, "log order is not instance 0 before 1, then 0 to %d", n - 1);
}

// T9: core reset while stopped, then the run matches the first run after power-up
void test_t9_reset_stopped() {
  const uint64_t seed = 1009;
  const uint32_t sel = (1u << 3) | (1u << 6);
  auto setup = [&](Harness& h) {
    h.mem(3).add_fault(saf(7, 1));
    h.mem(6).add_fault(saf(7, 2));
    h.mem(6).add_fault(saf(9, 3));
  };
  const Reference reference = power_up_run(seed, setup, kSrcUcode | stop_bits(0), sel);
  const RunConfig& config = reference.config;
  auto h = second_harness(seed, setup, config, 2000000);
  prepare_irq(*h, Master::kApb);
  check(!h->start(spec_of(config, 100000)), "START refused");
  check(h->run_until([&] { return h->irq(); }, 100000), "no stop");
  check((read_ok(*h, Master::kApb, kStatus) & kStStopped) != 0, "not stopped");
  h->set_rst_n(false);
  h->clock(5);
  check(!h->busy() && !h->test_mode(3) && !h->test_mode(6), "run not ended by the core reset");
  // APB read of LOG_COUNT whose setup lies in the first cycle after the reset ends
  ApbBfm::Transfer read_count;
  read_count.addr = kLogCount;
  h->set_rst_n(true);
  const size_t index = h->apb().post(read_count);
  check(h->run_until([&] { return h->apb().results()[index].done; }, 200), "APB read after reset stuck");
  const ApbBfm::Transfer first = h->apb().results()[index];
  check(!first.slverr && first.rdata == 0, "LOG_COUNT in the first cycle after reset: slverr %d value %u",
        first.slverr, first.rdata);
  const uint32_t status = read_ok(*h, Master::kApb, kStatus);
  check(status == (kStReady | (h->repair_valid() ? kStRepairValid : 0)), "STATUS 0x%08x after reset", status);
  const LogRegs log = read_log_regs(*h, Master::kApb);
  check(log.count == 0 && log.total == 0 && log.overflow == 0, "log registers after reset %u %u %u",
        log.count,
        log.total, log.overflow);
  check(read_ok(*h, Master::kApb, kLogRec) == 0, "record 0 after reset");
  check(read_ok(*h, Master::kApb, kMode) == 0, "MODE after reset");

  compare_with_reference(*h, reference, "reset");
}

// Abort with records still on their way to the log, then START
void test_abort_in_flight() {
  const uint64_t seed = 1010;
  const std::vector<uint32_t> insts = {2, 3, 6};
  uint32_t sel = 0;
  for (const uint32_t i : insts) sel |= 1u << i;
  auto setup = [&](Harness& h) {
    for (const uint32_t i : insts) {
      h.mem(i).add_fault(saf(10, 1));
      h.mem(i).add_fault(saf(11, 2));
    }
  };
  const Reference reference = power_up_run(seed, setup, kSrcUcode | stop_bits(2), sel);
  const RunConfig& config = reference.config;

  // Stop mode: ABORT while the fails of word 10 are on their way
  auto h = second_harness(seed, setup, config, 4000000);
  const RunOutcome want = predict(*h, config);
  int64_t abort_at = -1;
  uint64_t seen_access = 0;
  h->add_monitor([&](Harness& harness) {
    const MemPort& port = harness.mem_port(2);
    if (port.test_mode && port.ce && !port.we && port.addr == 10 && seen_access == 0) {
      seen_access = harness.cycle();
    }
    if (seen_access && abort_at >= 0 && harness.cycle() == seen_access + static_cast<uint64_t>(abort_at)) {
      ApbBfm::Transfer transfer;
      transfer.write = true;
      transfer.addr = kCtrl;
      transfer.wdata = kAbort;
      harness.apb().post(transfer);
      abort_at = -1;
    }
  });
  for (const int offset : {2, 6, 9, 12}) {
    prepare_irq(*h, Master::kApb);
    seen_access = 0;
    abort_at = offset;
    check(!h->start(spec_of(config, 100000)), "offset %d: START refused", offset);
    if (!wait_run_end(*h, 100000)) {
      check(false, "offset %d: aborted run did not end", offset);
      recover(*h);
      continue;
    }
    const RunResult aborted = h->collect();
    check((aborted.status & (kStDone | kStAborted | kStStopped)) == (kStDone | kStAborted),
          "offset %d: STATUS 0x%08x after abort", offset, aborted.status);
    const LogRegs log = read_log_regs(*h, Master::kApb);
    std::vector<FailRecord> prefix(want.fails.begin(),
                                   want.fails.begin() + std::min<size_t>(log.count, want.fails.size()));
    compare_records(log.held, prefix, 0, "log after abort in flight");
    check(log.count <= 3 && log.overflow == 0 && log.total == log.count,
          "offset %d: LOG_COUNT %u LOG_TOTAL %u LOG_OVERFLOW %u",
          offset, log.count, log.total, log.overflow);
    note("offset %d: %u records logged before the abort took effect", offset, log.count);
    const HostRun again = run_compared(*h, config, "run after abort in flight");
    check(again.result.run_cycles == reference.run.result.run_cycles,
          "offset %d: RUN_CYCLES %u after abort, first run %u",
          offset, again.result.run_cycles, reference.run.result.run_cycles);
  }

  // Count mode with garbage: ABORT in mid-run with the FIFOs full of fails
  for (const uint32_t i : insts) {
    h->mem(i).clear_faults();
    h->mem(i).add_fault("GARBAGE");
  }
  const RunConfig garbage = make_config(*h, kSrcUcode, sel, write_read());
  const RunOutcome garbage_want = predict(*h, garbage);
  prepare_irq(*h, Master::kApb);
  check(!h->start(spec_of(garbage, 100000)), "garbage START refused");
  h->clock(1024 + 300);
  write_ok(*h, Master::kApb, kCtrl, kAbort);
  const uint64_t abort_cycle = h->cycle();
  check(wait_run_end(*h, 2000), "garbage abort did not end the run");
  note("garbage run ended %llu cycles after ABORT",
       static_cast<unsigned long long>(h->cycle() - abort_cycle));
  const RunResult aborted = h->collect();
  const LogRegs log = read_log_regs(*h, Master::kApb);
  const size_t first16 = std::min<size_t>(16, garbage_want.fails.size());
  compare_records(log.held,
                  std::vector<FailRecord>(garbage_want.fails.begin(),
                                          garbage_want.fails.begin() + first16), 0,
                  "garbage log after abort");
  check(log.total + log.overflow <= sum_of(aborted.fail_count),
        "LOG_TOTAL %u + LOG_OVERFLOW %u above sum(FAIL_COUNT) %u",
        log.total, log.overflow, sum_of(aborted.fail_count));
  // Nothing left behind: the next run logs exactly the model's fails
  run_compared(*h, garbage, "garbage run after abort");
}

// Abort while stopped through the TAP, then START: covered in T7. Here TAP reset while stopped.
void test_tap_reset_stopped() {
  auto h = watched_harness(1011);
  arm(*h, 6000000);
  const uint32_t sel = (1u << 3) | (1u << 4);
  h->mem(3).add_fault(saf(20, 1));
  h->mem(3).add_fault(saf(30, 1));
  h->mem(4).add_fault(saf(20, 60));
  h->mem(4).add_fault(saf(100, 7, false));
  const RunConfig config = make_config(*h, kSrcUcode | stop_bits(1), sel,
                                       {element(false, false, kLinear, 0, {kW0}),
                                        element(true, false, kLinear, 0, {kR0, kW1}),
                                        element(false, false, kLinear, 0, {kR1}), end()});
  load_program(*h, config);
  const RunOutcome want = predict(*h, config);
  prepare_irq(*h, Master::kApb);
  check(!h->start(spec_of(config, 100000)), "START refused");
  std::vector<FailRecord> records;
  uint32_t stops = 0;
  for (int round = 0; round < 8; ++round) {
    check(h->run_until([&] { return h->irq(); }, 200000), "no stop or done");
    if (h->done() && !h->busy()) break;
    // TAP reset by TRST at the first stop, by Test-Logic-Reset at the second
    if (stops == 0) {
      h->set_trst_n(false);
      h->clock(40);
      h->set_trst_n(true);
      h->tap().reset_tms();
      const RegResult first = TapBfm::decode(h->tap().poll());
      check(!first.done && first.met_reset, "first capture after TRST: done %d met_reset %d", first.done,
            first.met_reset);
    } else if (stops == 1) {
      h->tap().tlr();
      h->clock(300);
      h->tap().reset_tms();
    }
    const uint32_t status = read_ok(*h, Master::kTap, kStatus);
    check((status & (kStStopped | kStBusy)) == (kStStopped | kStBusy),
          "STATUS 0x%08x after TAP reset at stop %u",
          status, stops);
    const uint32_t count = read_ok(*h, Master::kTap, kLogCount);
    check(count == 2, "LOG_COUNT %u at stop %u", count, stops);
    bool error = false;
    for (uint32_t r = 0; r < count && r < 2; ++r) {
      records.push_back(read_record(*h, Master::kTap, r, false, &error));
    }
    check(!error, "TAP record read refused");
    write_ok(*h, Master::kTap, kIrqStatus, kIrqStopped);
    check(h->resume(Master::kTap).ok(), "RESUME through the TAP refused");
    ++stops;
  }
  const RunResult result = h->collect();
  compare_counts(*h, result, want, "run with TAP resets");
  const LogRegs log = read_log_regs(*h, Master::kApb);
  records.insert(records.end(), log.held.begin(), log.held.end());
  check(stops == want.log.stops, "%u stops, expected %u", stops, want.log.stops);
  compare_records(records, want.fails, 0, "records across TAP resets");
}

// RESUME refused whenever the run is not stopped
void test_resume_not_stopped() {
  auto h = watched_harness(1012);
  arm(*h, 2000000);
  check(write_refused(*h, Master::kApb, kCtrl, kResume), "RESUME while idle after reset not refused");
  check(write_refused(*h, Master::kTap, kCtrl, kResume), "RESUME through the TAP while idle not refused");
  const uint32_t sel = (1u << 2) | (1u << 6);
  h->mem(2).add_fault(saf(600, 3));
  h->mem(6).add_fault(saf(200, 3));

  // Running in count mode
  RunConfig config = make_config(*h, kSrcUcode, sel, write_read());
  load_program(*h, config);
  RunOutcome want = predict(*h, config);
  check(!h->start(spec_of(config, 100000)), "START refused");
  h->clock(300);
  check(h->busy() && write_refused(*h, Master::kApb, kCtrl, kResume),
        "RESUME while running in count mode not refused");
  RunResult result = h->wait_done(100000, h->cycle());
  compare_counts(*h, result, want, "count mode with RESUME");
  compare_log(read_log_regs(*h, Master::kApb), result, want.log, "count mode with RESUME");
  check(write_refused(*h, Master::kApb, kCtrl, kResume), "RESUME after done not refused");

  // Running in stop mode before the first fail, and after the run
  config = make_config(*h, kSrcUcode | stop_bits(0), sel, write_read());
  want = predict(*h, config);
  prepare_irq(*h, Master::kApb);
  check(!h->start(spec_of(config, 100000)), "START refused");
  h->clock(300);
  check(h->busy() && !h->irq() && write_refused(*h, Master::kApb, kCtrl, kResume),
        "RESUME in stop mode before any fail not refused");
  std::vector<FailRecord> records;
  for (int round = 0; round < 4; ++round) {
    check(h->run_until([&] { return h->irq(); }, 100000), "no stop or done");
    if (h->done() && !h->busy()) break;
    bool error = false;
    records.push_back(read_record(*h, Master::kApb, 0, true, &error));
    check(!error, "record read refused");
    write_ok(*h, Master::kApb, kIrqStatus, kIrqStopped);
    check(h->resume(Master::kApb).ok(), "RESUME while stopped refused");
    // A second RESUME right away meets a running run
    check(write_refused(*h, Master::kApb, kCtrl, kResume), "second RESUME after a stop not refused");
  }
  compare_records(records, want.fails, 0, "stop mode with extra RESUMEs");
  check(write_refused(*h, Master::kApb, kCtrl, kResume), "RESUME after a stop-mode run not refused");
}

// Accesses in the first cycle after each reset ends, with a stopped run each time
void test_access_after_resets() {
  auto h = watched_harness(1013);
  arm(*h, 6000000);
  const uint32_t sel = 1u << 3;
  h->mem(3).add_fault(saf(11, 1));
  h->mem(3).add_fault(saf(12, 1));
  const RunConfig config = make_config(*h, kSrcUcode | stop_bits(0), sel, write_read());
  auto stop_once = [&] {
    load_program(*h, config);
    prepare_irq(*h, Master::kApb);
    check(!h->start(spec_of(config, 100000)), "START refused");
    check(h->run_until([&] { return h->irq(); }, 100000), "no stop");
    check(read_ok(*h, Master::kApb, kLogCount) == 1, "LOG_COUNT at the stop");
  };
  auto apb_first_cycle = [&](const char* reset, const std::function<void(bool)>& pin) {
    stop_once();
    pin(false);
    h->clock(5);
    ApbBfm::Transfer read_count;
    read_count.addr = kLogCount;
    ApbBfm::Transfer read_total;
    read_total.addr = kLogTotal;
    ApbBfm::Transfer read_word;
    read_word.addr = kLogRec;
    pin(true);
    const size_t first = h->apb().post(read_count);
    h->apb().post(read_total);
    const size_t last = h->apb().post(read_word);
    check(h->run_until([&] { return h->apb().results()[last].done; }, 400),
          "%s: APB reads after reset stuck", reset);
    for (size_t k = first; k <= last; ++k) {
      const ApbBfm::Transfer& t = h->apb().results()[k];
      check(!t.slverr && t.rdata == 0, "%s: read of 0x%03x after reset: slverr %d value 0x%x", reset, t.addr,
            t.slverr,
            t.rdata);
    }
    check(!h->busy(), "%s: busy after reset", reset);
    wait_fuse_idle(*h);
    // A stopped run can be started again
    const HostRun run = run_compared(*h, config, reset);
    check(run.stops == 2, "%s: %u stops after reset", reset, run.stops);
  };
  apb_first_cycle("i_rst_n", [&](bool level) { h->set_rst_n(level); });
  apb_first_cycle("i_por_n", [&](bool level) { h->set_por_n(level); });

  // TRST while stopped, REGACC in the first TCK cycle after it ends
  stop_once();
  h->set_trst_n(false);
  h->clock(30);
  h->set_trst_n(true);
  h->tap().reset_tms();
  const RegResult count = h->tap().reg_access(false, kLogCount, 0);
  check(count.ok() && count.rdata == 1, "LOG_COUNT through the TAP right after TRST: ok %d value %u",
        count.ok(),
        count.rdata);
  check(h->busy() && (read_ok(*h, Master::kApb, kStatus) & kStStopped), "run no longer stopped after TRST");
  write_ok(*h, Master::kApb, kIrqStatus, kIrqStopped);
  check(h->resume(Master::kTap).ok(), "RESUME through the TAP after TRST");
  check(h->run_until([&] { return h->irq(); }, 100000), "no second stop");
  write_ok(*h, Master::kApb, kIrqStatus, kIrqStopped);
  check(h->resume(Master::kApb).ok(), "second RESUME");
  check(wait_run_end(*h, 100000), "run did not end");
  check(read_ok(*h, Master::kApb, kLogTotal) == 2, "LOG_TOTAL after the run with TRST");
}

// DR-3: many instances fail on alternate slots, stop after one record
void test_dr3_alternate_slots() {
  auto h = watched_harness(1014);
  arm(*h, 4000000);
  std::vector<uint32_t> even;
  std::vector<uint32_t> odd;
  if (h->num_inst() == 8) {
    even = {2, 4};
    odd = {3, 6};
  } else {
    even = {1, 10, 16};
    odd = {25, 20, 30};
  }
  uint32_t sel = 0;
  for (const uint32_t i : even) {
    for (uint32_t word = 0; word < 24; word += 2) h->mem(i).add_fault(saf(word, word % 8));
    sel |= 1u << i;
  }
  for (const uint32_t i : odd) {
    for (uint32_t word = 1; word < 24; word += 2) h->mem(i).add_fault(saf(word, word % 8));
    sel |= 1u << i;
  }
  HostOptions options;
  options.all_words = false;
  options.status_every = 4;
  const HostRun run = run_compared(*h, make_config(*h, kSrcUcode | stop_bits(0), sel, write_read()),
                                   "alternate slots, stop after one", options);
  note("%u stops", run.stops);
}

// Garbage on every read of the instances, returned as an INST_SEL value
uint32_t add_garbage(Harness& h, const std::vector<uint32_t>& insts) {
  uint32_t sel = 0;
  for (const uint32_t i : insts) {
    h.mem(i).add_fault("GARBAGE");
    sel |= 1u << i;
  }
  return sel;
}

// Garbage on three instances, stop after every record
void test_garbage_stop() {
  auto h = watched_harness(1015);
  arm(*h, 8000000);
  const uint32_t sel = add_garbage(*h, {2, 3, 6});
  const std::vector<uint64_t> program = {element(false, false, kLinear, 0, {kW0}),
                                         element(false, false, kLinear, 0, {kR0}),
                                         element(true, false, kLinear, 0, {kR1}), end()};
  HostOptions options;
  options.all_words = false;
  options.status_every = 64;
  options.check_unheld = false;
  RunOutcome want;
  const auto begin = std::chrono::steady_clock::now();
  const HostRun run = run_compared(*h, make_config(*h, kSrcUcode | stop_bits(0), sel, program),
                                   "garbage stop", options,
                                   &want);
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  check(run.stops >= 1000, "only %u stops", run.stops);
  note("%zu fails logged in order over %u stops, RUN_CYCLES %u (%.1f s)", want.fails.size(), run.stops,
       run.result.run_cycles, seconds);
}

// Garbage in count mode until FAIL_COUNT and LOG_OVERFLOW saturate
void test_garbage_saturation() {
  auto h = watched_harness(1016);
  arm(*h, 4000000);
  const uint32_t sel = add_garbage(*h, {2, 3, 6});
  // Nine passes of eight reads over 1,024 words: 73,728 reads on instance 2
  const std::vector<uint64_t> program = {rep_begin(8),
                                         element(false, false, kLinear, 0,
                                                 {kR0, kR1, kR0, kR1, kR0, kR1, kR0, kR1}),
                                         rep_end(), end()};
  RunOutcome want;
  const HostRun run = run_compared(*h, make_config(*h, kSrcUcode, sel, program), "garbage count mode",
                                   HostOptions(), &want);
  check(want.fail_count[2] == 0xFFFF && run.result.fail_count[2] == 0xFFFF, "FAIL_COUNT[2] %u not saturated",
        run.result.fail_count[2]);
  check(run.log.overflow == 0xFFFF, "LOG_OVERFLOW %u not saturated", run.log.overflow);
  check(run.result.fail_count[3] < 0xFFFF && run.result.fail_count[6] < 0xFFFF,
        "smaller instances saturated");
  note("FAIL_COUNT %u %u %u, LOG_OVERFLOW 0x%x, RUN_CYCLES %u", run.result.fail_count[2],
       run.result.fail_count[3],
       run.result.fail_count[6], run.log.overflow, run.result.run_cycles);
}

// Count mode never waits: a memory failing on every read costs no cycle
void test_count_mode_no_wait() {
  const std::vector<uint64_t> program = {element(false, false, kLinear, 0, {kW0}),
                                         element(false, false, kLinear, 0, {kR0, kR0}),
                                         element(true, false, kLinear, 0, {kR0}), end()};
  auto clean = watched_harness(1018);
  arm(*clean, 400000);
  const HostRun reference =
      run_compared(*clean, make_config(*clean, kSrcUcode, 0x1, program), "clean count mode");
  auto h = watched_harness(1019);
  arm(*h, 400000);
  h->mem(0).add_fault("GARBAGE");
  const HostRun run = run_compared(*h, make_config(*h, kSrcUcode, 0x1, program), "garbage count mode");
  check(run.result.run_cycles <= reference.result.run_cycles + 16,
        "garbage run took %u cycles, clean run %u", run.result.run_cycles,
        reference.result.run_cycles);
  note("RUN_CYCLES clean %u, every read failing %u", reference.result.run_cycles,
       run.result.run_cycles);
}

// March C- targets with a few fails logged in count mode
void test_targets_with_fails() {
  auto h = watched_harness(1017);
  arm(*h, 2000000);
  for (const uint32_t word : {5u, 1000u, 4095u}) h->mem(0).add_fault(saf(word, word % 32));
  h->mem(1).add_fault(saf(77, 9));
  h->mem(2).add_fault(saf(500, 3, false));
  h->mem(3).add_fault(saf(511, 7));
  const HostRun alone = run_compared(*h, make_config(*h, kMarchCm, 0x1), "March C- instance 0");
  const uint32_t limit = 10 * h->shape(0).depth + 64;
  check(alone.result.run_cycles <= limit, "March C- on instance 0 with fails took %u, limit %u",
        alone.result.run_cycles,
        limit);
  const HostRun group = run_compared(*h, make_config(*h, kMarchCm, 0xF), "March C- instances 0 to 3");
  check(read_ok(*h, Master::kApb, kGroup) == 0xF, "instances 0 to 3 not in one group");
  check(group.result.run_cycles <= alone.result.run_cycles + 64,
        "group with fails took %u, deepest alone %u + 64",
        group.result.run_cycles, alone.result.run_cycles);
  note("RUN_CYCLES alone %u (limit %u), group %u (limit %u)", alone.result.run_cycles, limit,
       group.result.run_cycles,
       alone.result.run_cycles + 64);
}

// OpenOCD reads a record over remote_bitbang from a stopped run
void test_openocd(const std::string& config_file, const std::string& log_file) {
  auto h = watched_harness(1018);
  arm(*h, 200000000ull);
  h->mem(4).add_fault(saf(33, 50));
  h->mem(4).add_fault(saf(34, 3));
  const RunConfig config = make_config(*h, kSrcUcode | stop_bits(0), 1u << 4, write_read());
  load_program(*h, config);
  const RunOutcome want = predict(*h, config);
  prepare_irq(*h, Master::kApb);
  check(!h->start(spec_of(config, 100000)), "START refused");
  check(h->run_until([&] { return h->irq(); }, 100000), "no stop");

  const OpenOcdRun run = run_openocd(*h, config_file, log_file, 100000000ull);
  if (!run.started) return;
  const std::string& text = run.log;
  const std::vector<uint64_t> count = hex_after(text, "CMB LOG_COUNT ");
  check(count.size() == 2 && count[0] == 1 && (count[1] & 0x1F) == 0x1,
        "LOG_COUNT over OpenOCD missing or not 1");
  LogWords words{};
  bool complete = true;
  for (int w = 0; w < 8; ++w) {
    const std::vector<uint64_t> fields = hex_after(text, "CMB LOG_REC0 " + std::to_string(w) + " ");
    const bool found = fields.size() == 2;
    complete &= found && (fields[1] & 0x1F) == 0x1;
    if (found) words[w] = static_cast<uint32_t>(fields[0]);
  }
  check(complete, "record words over OpenOCD missing or not done");
  check(!want.fails.empty() && FailRecord::from_words(words).same_fields(want.fails[0]),
        "record over OpenOCD differs from the model");
  if (!want.fails.empty()) {
    note("OpenOCD read record 0: %s", FailRecord::from_words(words).text().c_str());
    note("model                  %s", want.fails[0].text().c_str());
  }

  // The run goes on after the client has gone
  write_ok(*h, Master::kApb, kIrqStatus, kIrqStopped);
  check(h->resume(Master::kApb).ok(), "RESUME after OpenOCD refused");
  check(h->run_until([&] { return h->irq(); }, 100000), "no second stop");
  bool error = false;
  const FailRecord second = read_record(*h, Master::kApb, 0, true, &error);
  check(!error && want.fails.size() == 2 && second.same_fields(want.fails[1]), "second record differs");
  write_ok(*h, Master::kApb, kIrqStatus, kIrqStopped);
  check(h->resume(Master::kApb).ok(), "last RESUME refused");
  check(wait_run_end(*h, 100000), "run did not end");
}

// One stop with a second instance in the group, for every instance of the build. The
// slots around the stop must reach every member in the same cycle, as in a straight run.
void test_stop_alignment() {
  auto h = watched_harness(1020);
  Recorder recorder;
  recorder.attach(*h);
  const uint32_t failing = h->num_inst() == 8 ? 6 : 1;
  for (int other = 0; other < h->num_inst(); ++other) {
    const uint32_t deepest = h->num_inst() == 8 ? 8192 : 2048;
    if (static_cast<uint32_t>(other) == failing || h->shape(other).depth > deepest) continue;
    clear_all(*h);
    h->mem(failing).add_fault(saf(40, 1));
    const InstShape& shape = h->shape(other);
    const int64_t word = element_address(shape, kLinear, false, false, 0, 200 % shape.depth);
    h->mem(other).add_fault(saf(static_cast<uint32_t>(word), 0));
    const uint32_t sel = (1u << failing) | (1u << other);
    const RunConfig config = make_config(*h, kSrcUcode, sel, write_read());
    const RunOutcome want = predict(*h, config);
    arm(*h, 10 * run_timeout(want) + 400000);
    const int before = current->failures;
    const ReplayResult result = replay(*h, recorder, config, want, 0, Master::kApb);
    note("instances %u and %d: %u stops, RUN_CYCLES %u straight, %u stopped%s", failing, other, result.stops,
         result.straight_cycles, result.stopped_cycles, current->failures > before ? ", failed" : "");
  }
}

// Every member performs a slot's memory access at t + FABRIC_LAT + 6 - read latency, so
// the read data of all members returns in the same cycle. Linear up over a group of read
// latencies 1, 2 and 3 puts address index k of every member in the same slot.
void test_port_alignment() {
  auto h = watched_harness(1021);
  arm(*h, 400000);
  Recorder recorder;
  recorder.attach(*h);
  std::vector<uint32_t> members;
  for (uint32_t latency = 1; latency <= 3; ++latency) {
    for (int i = 0; i < h->num_inst(); ++i) {
      if (h->shape(i).read_lat == latency && h->shape(i).depth <= 2048) {
        members.push_back(static_cast<uint32_t>(i));
        break;
      }
    }
  }
  uint32_t sel = 0;
  for (const uint32_t i : members) sel |= 1u << i;
  Trace trace;
  recorder.trace = &trace;
  run_compared(*h, make_config(*h, kSrcUcode, sel, write_read()), "write and read");
  recorder.trace = nullptr;
  // Cycle of the read of address index k, per member
  std::vector<std::vector<uint64_t>> reads(h->num_inst());
  for (const Access& access : trace.accesses)
    if (!access.we) reads[access.inst].push_back(access.cycle);
  int misaligned = 0;
  for (size_t a = 1; a < members.size(); ++a) {
    const auto& first = reads[members[0]];
    const auto& other = reads[members[a]];
    const size_t n = std::min(first.size(), other.size());
    const int64_t skew = n ? static_cast<int64_t>(other[0]) - static_cast<int64_t>(first[0]) : 0;
    const int64_t expected = static_cast<int64_t>(h->shape(members[0]).read_lat) -
                             static_cast<int64_t>(h->shape(members[a]).read_lat);
    if ((n == 0 || skew != expected) && misaligned++ < 4) {
      check(false,
            "instance %u (read latency %u) reads address 0 %lld cycles after instance %u (latency %u), "
            "expected %lld",
            members[a], h->shape(members[a]).read_lat, static_cast<long long>(skew), members[0],
            h->shape(members[0]).read_lat, static_cast<long long>(expected));
    }
  }
  check(members.size() == 3, "build has no instances of read latency 1, 2 and 3 within 2,048 words");
}

// BUILD WITHOUT DIAGNOSTICS

void test_lean_absent() {
  auto h = watched_harness(1019);
  arm(*h, 20000000);
  check(!h->has_diag(), "build has diagnostics");
  const Master via = h->master;
  for (const uint32_t addr : {0x040u, 0x041u, 0x042u, 0x05Fu, 0x100u, 0x107u, 0x17Fu, 0x1FFu}) {
    const RegResult read = h->reg(via, false, addr);
    check(read.done && read.error && read.rdata == 0, "read of 0x%03x not refused", addr);
    check(write_refused(*h, via, addr, 0x1), "write of 0x%03x not refused", addr);
  }
  write_ok(*h, via, kMode, kSrcUcode | stop_bits(5));
  const uint32_t mode = read_ok(*h, via, kMode);
  check((mode & 0xF800) == 0 && (mode & 3) == kSrcUcode, "MODE 0x%08x, stop_en and stop_n should read 0",
        mode);
  check(write_refused(*h, via, kCtrl, kResume), "RESUME while idle not refused");

  // A run asked for stop mode runs in count mode, FAIL_COUNT and INST_FAIL remain
  h->mem(1).add_fault(saf(10, 3));
  h->mem(1).add_fault(saf(11, 3));
  h->mem(2).add_fault(saf(5, 70));
  const uint32_t sel = 0x6;
  RunConfig config = make_config(*h, kSrcUcode | stop_bits(0), sel, write_read());
  load_program(*h, config);
  config.mode = kSrcUcode;
  const RunOutcome want = predict(*h, config);
  RunSpec spec = spec_of(config, 200000);
  spec.mode = kSrcUcode | stop_bits(0);
  check(!h->start(spec), "START refused");
  h->clock(200);
  check(h->busy() && write_refused(*h, via, kCtrl, kResume), "RESUME while busy not refused");
  const RunResult result = h->wait_done(200000, h->cycle());
  compare_counts(*h, result, want, "lean run with stop_en");
  check(want.fails.size() == 3, "model has %zu fails", want.fails.size());
}

}  // namespace

// SUITE

int main(int argc, char** argv) {
  Arguments arguments(argc, argv);
  const std::string config = arguments.option("--openocd-cfg", CMB_TOP_TEST_DIR "/cmb_openocd_log.cfg");
  const std::string log = arguments.option("--openocd-log", "openocd_diag.log");

  const std::vector<Case> cases = {
      {"t1_no_hold", test_t1_no_hold},
      {"t2_garbage_stop_one", test_t2_garbage_stop_one},
      {"t3_log_one_short", [] { test_t3_log_one_short({7}); }},
      {"dr4_three_instances", [] { test_t3_log_one_short({5, 7}); }},
      {"t3_max_instances_2_9", [] { test_t3_log_one_short({9}); }},
      {"t4_stop_sixteen", test_t4_stop_sixteen},
      {"t5_resume_draining", test_t5_resume_draining},
      {"t6_last_read", test_t6_last_read},
      {"t7_abort_stopped", test_t7_abort_stopped},
      {"t8_instance_order", test_t8_instance_order},
      {"t9_reset_stopped", test_t9_reset_stopped},
      {"abort_in_flight", test_abort_in_flight},
      {"tap_reset_stopped", test_tap_reset_stopped},
      {"resume_not_stopped", test_resume_not_stopped},
      {"access_after_resets", test_access_after_resets},
      {"dr3_alternate_slots", test_dr3_alternate_slots},
      {"garbage_stop", test_garbage_stop},
      {"garbage_saturation", test_garbage_saturation},
      {"targets_with_fails", test_targets_with_fails},
      {"stop_alignment", test_stop_alignment},
      {"port_alignment", test_port_alignment},
      {"count_mode_no_wait", test_count_mode_no_wait},
      {"openocd_log_record", [&] { test_openocd(config, log); }},
      {"lean_absent", test_lean_absent},
  };
  // Replay maps: replay_a is 0 to 99, replay_b 100 to 199, replay_max 0 to 49
  auto maps = [](const char* prefix, int first, int count) {
    std::vector<Case> group;
    for (int map = first; map < first + count; ++map) {
      char name[40];
      std::snprintf(name, sizeof name, "%s_%03d", prefix, map);
      group.push_back({name, [map] { test_replay_map(map); }});
    }
    return group;
  };
  const std::vector<CaseGroup> groups = {{"replay_a", maps("replay", 0, 100)},
                                         {"replay_b", maps("replay", 100, 100)},
                                         {"replay_max", maps("replay_max", 0, 50)}};

  // A watchdog leaves the shared replay harness in mid-run, so the next map starts a new one
  CaseHooks hooks;
  hooks.before = [] { case_assertions = 0; };
  hooks.after = [] {
    check(case_assertions == 0, "%llu assertion errors", static_cast<unsigned long long>(case_assertions));
  };
  hooks.watchdog = [](const std::string& name) {
    if (name.rfind("replay_", 0) == 0) replay_bench().h.reset();
  };
  return run_selected(arguments.names(), cases, groups, hooks);
}

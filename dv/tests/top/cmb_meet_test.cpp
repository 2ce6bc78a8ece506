#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "cmb_harness.h"
#include "cmb_ra_model.h"
#include "cmb_ref_model.h"
#include "cmb_test_common.h"

using namespace cmb;
using namespace cmb::test;

namespace {

// REGISTERS AND FIELDS
constexpr uint32_t kModeRetest = 1u << 16;
constexpr uint32_t kStErrCode = 0xF00u;
constexpr uint32_t kNotRun = 3;

uint32_t verdict_of(uint32_t reg, int inst) { return (reg >> (2 * (inst % 16))) & 3u; }

void abort_run(Harness& h) {
  if (!h.busy()) return;
  write_ok(h, Master::kApb, kCtrl, kAbort);
  check(wait_run_end(h, 200000), "ABORT did not end the run");
}

void wait_fuse_idle(Harness& h) {
  for (int poll = 0; poll < 2000; ++poll) {
    if (!(read_ok(h, Master::kApb, kFuseStatus) & kFsBusy)) return;
    h.clock(16);
  }
  check(false, "FUSE_STATUS.busy does not fall");
}

void wait_chain_idle(Harness& h) {
  for (int poll = 0; poll < 2000; ++poll) {
    if (!(read_ok(h, Master::kApb, kChainStatus) & kChainBusy)) return;
  }
  check(false, "CHAIN_STATUS.busy does not fall");
}

// Signed cycle difference for messages
long long diff(uint64_t a, uint64_t b) { return static_cast<long long>(a) - static_cast<long long>(b); }

// PIN TRACE
// A value seen after edge c belongs to cycle c. Memory ports are sampled before the
// edge, so an access seen at edge c was presented in cycle c - 1.
struct PinTrace {
  std::vector<uint64_t> busy_rises;
  std::vector<uint64_t> done_rises;
  std::vector<uint64_t> repair_changes;
  std::vector<RepairWord> repair;
  bool busy = false;
  bool done = false;
  int watch_inst = 0;
  uint64_t watch_from = UINT64_MAX;
  uint64_t first_access = 0;

  static uint64_t after(const std::vector<uint64_t>& list, uint64_t cycle) {
    for (const uint64_t item : list) {
      if (item > cycle) return item;
    }
    return 0;
  }

  void watch(int inst, uint64_t from) {
    watch_inst = inst;
    watch_from = from;
    first_access = 0;
  }
};

std::shared_ptr<PinTrace> add_trace(Harness& h) {
  auto trace = std::make_shared<PinTrace>();
  trace->repair.resize(h.num_inst());
  h.add_monitor([trace](Harness& edge) {
    const uint64_t cycle = edge.cycle();
    if (edge.busy() && !trace->busy) trace->busy_rises.push_back(cycle);
    if (edge.done() && !trace->done) trace->done_rises.push_back(cycle);
    trace->busy = edge.busy();
    trace->done = edge.done();
    bool changed = false;
    for (int i = 0; i < edge.num_inst(); ++i) {
      if (!(edge.mem_port(i).repair == trace->repair[i])) {
        trace->repair[i] = edge.mem_port(i).repair;
        changed = true;
      }
    }
    if (changed) trace->repair_changes.push_back(cycle);
    if (trace->first_access == 0 && cycle >= trace->watch_from && edge.mem_port(trace->watch_inst).ce) {
      trace->first_access = cycle;
    }
  });
  return trace;
}

// Pin changes at the first i_clk edge at or after a time, for events that must
// fall while a blocking TAP scan runs
struct Schedule {
  std::vector<std::pair<uint64_t, std::function<void()>>> events;
};

std::shared_ptr<Schedule> add_schedule(Harness& h) {
  auto schedule = std::make_shared<Schedule>();
  h.add_monitor([schedule](Harness& edge) {
    auto& events = schedule->events;
    for (size_t k = 0; k < events.size();) {
      if (edge.time_ps() >= events[k].first) {
        const std::function<void()> action = events[k].second;
        events.erase(events.begin() + static_cast<long>(k));
        action();
      } else {
        ++k;
      }
    }
  });
  return schedule;
}

// APB TIMING
// A transfer posted right after edge p ends with PREADY sampled at edge p + lead
// when it waits the usual number of cycles. Sweeps aim each transfer at an end edge,
// so transfers of different kinds at one offset are served in the same cycle. Every
// access is performed and seen a fixed number of cycles before its PREADY edge, so
// the distance of two PREADY edges is also the distance of the cycles in which the
// two accesses are performed. Two transfers back to back end lead - 1 edges apart,
// and no sweep can bring two APB requests closer.
struct ApbTimer {
  uint64_t lead = 0;
  uint32_t waits = 0;
  uint64_t back_to_back = 0;
  uint64_t turnaround = 0;  // R

  explicit ApbTimer(Harness& h) {
    h.apb().wait_idle();
    const uint64_t posted = h.cycle();
    const size_t index = h.apb().post(apb_transfer(false, kId));
    h.apb().wait_idle();
    lead = h.apb().results()[index].end_cycle - posted;
    waits = h.apb().results()[index].waits;
    back_to_back = apb_back_to_back(h);
    turnaround = reg_lat(h);
    check(lead == apb_lead(h) && waits == turnaround, "uncontended APB read ended %llu edges after the post with %u "
          "wait states, expected %llu and R = %llu", static_cast<unsigned long long>(lead), waits,
          static_cast<unsigned long long>(apb_lead(h)), static_cast<unsigned long long>(turnaround));
  }

  size_t post_at(Harness& h, uint64_t end, const ApbBfm::Transfer& item) const {
    h.apb().wait_idle();
    check(h.cycle() + lead <= end, "APB transfer aimed at edge %llu, already at edge %llu",
          static_cast<unsigned long long>(end), static_cast<unsigned long long>(h.cycle()));
    if (h.cycle() + lead < end) h.clock(end - lead - h.cycle());
    return h.apb().post(item);
  }

  ApbBfm::Transfer at(Harness& h, uint64_t end, const ApbBfm::Transfer& item) const {
    const size_t index = post_at(h, end, item);
    h.apb().wait_idle();
    return h.apb().results()[index];
  }

  ApbBfm::Transfer now(Harness& h, const ApbBfm::Transfer& item) const {
    h.apb().wait_idle();
    return at(h, h.cycle() + lead, item);
  }

  // Two transfers back to back, the second ends back_to_back edges after the first
  std::pair<ApbBfm::Transfer, ApbBfm::Transfer> pair_at(Harness& h, uint64_t end, const ApbBfm::Transfer& first,
                                                        const ApbBfm::Transfer& second) const {
    const size_t one = post_at(h, end, first);
    const size_t two = h.apb().post(second);
    h.apb().wait_idle();
    return {h.apb().results()[one], h.apb().results()[two]};
  }

  std::pair<ApbBfm::Transfer, ApbBfm::Transfer> pair(Harness& h, const ApbBfm::Transfer& first,
                                                     const ApbBfm::Transfer& second) const {
    h.apb().wait_idle();
    return pair_at(h, h.cycle() + lead, first, second);
  }

  // The second transfer aimed at offset edges after the end of the first
  std::pair<ApbBfm::Transfer, ApbBfm::Transfer> after(Harness& h, const ApbBfm::Transfer& first, uint64_t offset,
                                                      const ApbBfm::Transfer& second) const {
    if (offset == back_to_back) return pair(h, first, second);
    const ApbBfm::Transfer one = now(h, first);
    return {one, at(h, one.end_cycle + offset, second)};
  }
};

// TAP LAUNCH TIMING
// TCK rises at 3,000 ps and every period after it. unpark() drives TMS 1, 1, 0 on
// the next three falling edges, so the rising edge that leaves Update-DR comes
// 2.5 periods after the next falling edge.
uint64_t launch_time(const Harness& h) {
  const uint64_t period = h.tck_period_ps;
  const uint64_t first_fall = 3000 + period / 2;
  const uint64_t now = h.time_ps();
  const uint64_t fall = now <= first_fall ? first_fall : first_fall + (now - first_fall + period - 1) / period * period;
  return fall + period / 2 + 2 * period;
}

// Response classes of a request that met a core reset, in the order in which they
// follow as the reset moves later
enum Answer { kRefusedInReset, kMetReset, kPerformed, kOther };
const char* const kAnswerNames[] = {"refused in reset", "met reset", "performed", "other"};

Answer answer_of(const RegResult& r) {
  if (r.done && !r.error && !r.met_reset && !r.core_reset && !r.pending) return kPerformed;
  if (!r.done || r.pending || !r.error || r.rdata != 0) return kOther;
  if (r.met_reset) return kMetReset;
  return r.core_reset ? kRefusedInReset : kOther;
}

std::string answer_trail(const std::vector<Answer>& answers) {
  std::string trail;
  for (const Answer a : answers) trail += a == kOther ? 'x' : static_cast<char>('0' + a);
  return trail;
}

// Every answer ranks at or above the one before it (rising), or at or below it
bool ordered(const std::vector<Answer>& answers, bool rising) {
  for (size_t k = 1; k < answers.size(); ++k) {
    if (answers[k] == kOther || answers[k - 1] == kOther) return false;
    if (rising ? answers[k] < answers[k - 1] : answers[k] > answers[k - 1]) return false;
  }
  return true;
}

// ANALYSIS PREDICTION
struct Analysis {
  RunOutcome outcome;
  RaVerdict verdict = RaVerdict::kNotRun;
  RepairWord word;
};

Analysis analyze(Harness& h, const RunConfig& config, int inst, const RepairWord& seed) {
  Analysis a;
  a.outcome = predict(h, config);
  RaModel model(ra_shape_of(h.shape(inst)));
  model.pass_start(seed);
  const Bits width = Bits::ones(static_cast<int>(h.shape(inst).width));
  for (const FailRecord& fail : a.outcome.fails) {
    if (static_cast<int>(fail.inst) != inst) continue;
    RaRead read;
    read.row = (fail.bank << 16) | fail.row;
    read.col = fail.col;
    read.bits = fail.bits & width;
    model.read(read);
  }
  model.seal();
  a.verdict = model.verdict();
  a.word = model.word();
  return a;
}

// Six stuck cells of instance 4 on three rows, which fill most of its fault store
// without a promotion, so the search has to try several column sets
void add_store_map(Harness& h) {
  const InstShape& shape = h.shape(4);
  for (const uint32_t row : {10u, 20u}) {
    for (const uint32_t bit : {3u, 7u}) h.mem(4).add_fault(saf(shape.pack(0, row, 0), bit));
  }
  for (const uint32_t bit : {11u, 15u}) h.mem(4).add_fault(saf(shape.pack(0, 30, 0), bit));
}

// BOTH MASTERS IN ONE CYCLE

enum class Last { kApb, kTap, kReset };
const char* const kLastNames[] = {"APB served last", "TAP served last", "first after i_rst_n"};

// A TAP START and an APB MODE write aimed at the cycles around it. The START's
// cycle shows on o_busy. The two are served at least R cycles apart, and the APB
// write is refused exactly when it is served after the START. A write that comes
// while the START is in flight waits until R cycles after the START, and when both
// request in one cycle the master not served last goes first, the TAP after reset.
void test_arbiter_same_cycle() {
  auto h = make_harness(3101, case_bound(0));
  auto trace = add_trace(*h);
  const ApbTimer apb(*h);
  const uint32_t base_mode = kSrcUcode;
  const uint32_t new_mode = kSrcUcode | (5u << 12);
  check(!h->load_ucode({pause(0x00FFFFFF), end()}), "microcode load");
  write_ok(*h, Master::kApb, kInstSel, 1u << 3);
  write_ok(*h, Master::kApb, kMode, base_mode);

  // o_busy rises at a fixed distance from the PREADY edge of a START
  const uint64_t before = h->cycle();
  const ApbBfm::Transfer start = apb.now(*h, apb_transfer(true, kCtrl, kStart));
  h->clock(8);
  const uint64_t rise = PinTrace::after(trace->busy_rises, before);
  check(!start.slverr && rise != 0, "APB START refused or no busy rise");
  const int64_t busy_lag = diff(rise, start.end_cycle);
  abort_run(*h);

  struct Meet {
    bool tap_ok = false;
    int64_t apb_end = 0;  // PREADY edge of the MODE write, from the Update-DR edge
    int64_t tap_end = 0;  // PREADY edge an APB START would have had in the TAP START's cycle
    uint32_t extra = 0;   // wait states beyond the usual
    bool refused = false;
    uint32_t mode = 0;
  };
  auto meet = [&](Last last, int64_t aim) {
    arm(*h, case_bound(200000));
    Meet m;
    h->apb().wait_idle();
    h->apb().clear_results();
    if (last == Last::kReset) {
      h->set_rst_n(false);
      h->clock(4);
      h->set_rst_n(true);
      h->clock(8);
    } else {
      write_ok(*h, Master::kApb, kMode, base_mode);
      read_ok(*h, last == Last::kApb ? Master::kApb : Master::kTap, kId);
    }
    h->tap().launch_parked(true, kCtrl, kStart);
    const uint64_t from = h->cycle();
    h->tap().unpark();
    const uint64_t launched = h->cycle();
    size_t index = SIZE_MAX;
    if (aim >= 0) index = apb.post_at(*h, launched + static_cast<uint64_t>(aim), apb_transfer(true, kMode, new_mode));
    h->apb().wait_idle();
    const RegResult tap = TapBfm::decode(poll_response(*h));
    m.tap_ok = tap.ok();
    const uint64_t tap_rise = PinTrace::after(trace->busy_rises, from);
    m.tap_end = diff(tap_rise, launched) - busy_lag;
    if (index != SIZE_MAX) {
      const ApbBfm::Transfer t = h->apb().results()[index];
      m.apb_end = diff(t.end_cycle, launched);
      m.extra = t.waits - apb.waits;
      m.refused = t.slverr;
    }
    m.mode = read_ok(*h, Master::kApb, kMode);
    check(tap_rise != 0, "%s: no busy rise after the TAP START", kLastNames[static_cast<int>(last)]);
    abort_run(*h);
    if (last == Last::kReset) write_ok(*h, Master::kApb, kInstSel, 1u << 3);
    return m;
  };

  const Meet alone = meet(Last::kApb, -1);
  check(alone.tap_ok, "TAP START refused");
  const int64_t centre = alone.tap_end;
  note("TAP START served %lld edges after Update-DR, in APB PREADY terms", static_cast<long long>(centre));

  const int64_t turnaround = static_cast<int64_t>(apb.turnaround);
  const int64_t reach = turnaround + 3;
  for (const Last last : {Last::kApb, Last::kTap, Last::kReset}) {
    const char* name = kLastNames[static_cast<int>(last)];
    const uint32_t old_mode = last == Last::kReset ? 0u : base_mode;
    int meetings = 0;
    int neighbours = 0;
    std::string trail;
    for (int64_t aim = std::max<int64_t>(centre - reach, static_cast<int64_t>(apb.lead)); aim <= centre + reach;
         ++aim) {
      const Meet m = meet(last, aim);
      const long long at = static_cast<long long>(m.apb_end);
      check(m.tap_ok, "%s, MODE write at %lld: TAP START not accepted", name, at);
      check(m.extra <= apb.turnaround && apb.waits + m.extra <= 2 * apb.turnaround,
            "%s, MODE write at %lld: %u wait states", name, at, apb.waits + m.extra);
      check(std::llabs(m.apb_end - m.tap_end) >= turnaround,
            "%s: the MODE write and the START served %lld cycles apart, fewer than R (%lld)", name,
            static_cast<long long>(m.apb_end - m.tap_end), static_cast<long long>(turnaround));
      const bool apb_first = m.apb_end < m.tap_end;
      check(m.refused == !apb_first, "%s, MODE write at %lld, START at %lld: MODE write %s", name, at,
            static_cast<long long>(m.tap_end), m.refused ? "refused before the START" : "accepted after the START");
      check(m.mode == (apb_first ? new_mode : old_mode), "%s, MODE write at %lld: MODE reads 0x%x", name, at, m.mode);
      const int64_t natural = m.apb_end - static_cast<int64_t>(m.extra);

      // Served as requested when first, else as requested or R cycles after the START
      if (apb_first) {
        check(m.extra == 0, "%s, MODE write at %lld: served before the START, but held %u cycles", name, at, m.extra);
        if (m.tap_end == m.apb_end + turnaround) ++neighbours;
      } else {
        const int64_t expected = std::max(natural, m.tap_end + turnaround);
        check(m.apb_end == expected, "%s, MODE write requested for %lld: served at %lld after the START at %lld, "
              "expected %lld", name, static_cast<long long>(natural), at, static_cast<long long>(m.tap_end),
              static_cast<long long>(expected));
      }

      // Both in one cycle
      if (last == Last::kTap) {
        check(apb_first || natural > m.tap_end, "%s, MODE write requested for %lld, START at %lld: the APB did not "
              "go first", name, static_cast<long long>(natural), static_cast<long long>(m.tap_end));
      } else if (natural == m.tap_end) {
        ++meetings;
        check(!apb_first && m.extra == apb.turnaround, "%s, MODE write at %lld (%u extra wait states), START at "
              "%lld: the TAP did not go first", name, at, m.extra, static_cast<long long>(m.tap_end));
      }
      trail += m.extra ? 'w' : (apb_first ? 'a' : 't');
    }
    note("%s: order by MODE write offset %s (a APB first, t TAP first, w APB held)", name, trail.c_str());
    if (last == Last::kTap) {
      check(neighbours > 0, "%s: no START held right behind the MODE write", name);
    } else {
      check(meetings > 0, "%s: no MODE write met the START in one cycle", name);
    }
  }

  // Interleaved microcode loads corrupt the entries, but each UCODE_HI write counts once
  write_ok(*h, Master::kApb, kUcodeAddr, 0);
  h->apb().clear_results();
  for (uint32_t k = 0; k < 600; ++k) h->apb().post(apb_transfer(true, k % 2 ? kUcodeHi : kUcodeLo, k));
  int tap_writes = 0;
  while (!h->apb().idle() && tap_writes < 3) {
    write_ok(*h, Master::kTap, kUcodeHi, 0x7000u + static_cast<uint32_t>(tap_writes));
    ++tap_writes;
  }
  h->apb().wait_idle();
  for (const ApbBfm::Transfer& t : h->apb().results()) check(!t.slverr, "APB microcode write refused");
  const uint32_t ucode_addr = read_ok(*h, Master::kApb, kUcodeAddr);
  check(tap_writes >= 2, "only %d TAP UCODE_HI writes overlapped the APB load", tap_writes);
  check(ucode_addr == static_cast<uint32_t>(300 + tap_writes) % 64,
        "UCODE_ADDR %u after 300 APB and %d TAP UCODE_HI writes", ucode_addr, tap_writes);
}

// APB TRANSFER MEETS A CORE RESET

using ResetPin = void (Harness::*)(bool);

struct PinCase {
  const char* name;
  ResetPin set;
  bool power;
};
const PinCase kCorePins[] = {{"i_rst_n", &Harness::set_rst_n, false}, {"i_por_n", &Harness::set_por_n, true}};

// The reset falls on a read of ID or a write of IRQ_EN in every cycle from before its
// setup phase to after its end, and its release is swept over the setup phase of
// reads, writes and STARTs. A reset pin that is low in a cycle holds o_pready low in
// that cycle, so a reset in the cycle whose PREADY would have ended the transfer
// meets an open access phase. Only i_por_n starts the power-on load.
void test_apb_meets_reset() {
  auto h = make_harness(3102, case_bound(0));
  const ApbTimer apb(*h);
  const uint64_t normal = apb.lead - 2;  // setup edge to PREADY edge

  // The PREADY edge is lead edges after the post, so the last fall is one or two past it
  for (const PinCase& pin : kCorePins) {
    for (const bool write : {false, true}) {
      for (uint64_t fall = pin.power ? 1 : 0; fall <= apb.lead + (pin.power ? 1u : 2u); ++fall) {
        arm(*h, case_bound(40000));
        const std::string when = std::string(pin.name) + (write ? " on a write" : " on a read") + ", first low edge " +
                                 std::to_string(fall) + " after the post";
        write_ok(*h, Master::kApb, kIrqEn, 0);
        h->apb().clear_results();
        if (fall == 0) ((*h).*pin.set)(false);
        const uint64_t posted = h->cycle();
        const size_t index = h->apb().post(write ? apb_transfer(true, kIrqEn, 0x5) : apb_transfer(false, kId));
        if (fall > 0) {
          h->clock(fall - 1);
          ((*h).*pin.set)(false);
        }
        const uint64_t arrive = posted + std::max<uint64_t>(fall, 1);
        h->clock(12);
        ((*h).*pin.set)(true);
        const uint64_t release = h->cycle() + 1;
        check(h->run_until([&] { return h->apb().results()[index].done; }, 400), "%s: transfer stuck", when.c_str());
        const ApbBfm::Transfer t = h->apb().results()[index];
        if (pin.power) h->wait_repair_load();
        const uint32_t irq_en = read_ok(*h, Master::kApb, kIrqEn);
        const uint64_t setup = t.setup_cycle;
        const char* text = when.c_str();
        if (arrive <= setup) {
          check(!t.slverr && (write ? irq_en == 0x5 : t.rdata == kIdValue),
                "%s: access phase opened in reset, slverr %d rdata 0x%x IRQ_EN 0x%x, expected performed", text,
                t.slverr, t.rdata, irq_en);
          check(t.end_cycle >= release + 2, "%s: PREADY %lld edges after the pin rose", text, diff(t.end_cycle, release));
        } else if (arrive <= setup + normal) {
          // i_por_n clears the slave's record of the reset, so the transfer is performed
          const bool performed = !t.slverr && (write ? irq_en == 0x5 : t.rdata == kIdValue);
          const bool refused = t.slverr && t.rdata == 0 && irq_en == 0;
          check(pin.power ? performed : refused,
                "%s: access phase open when the reset came, slverr %d rdata 0x%x IRQ_EN 0x%x, expected %s", text,
                t.slverr, t.rdata, irq_en, pin.power ? "performed" : "refused");
          check(t.end_cycle >= release + 2, "%s: PREADY %lld edges after the pin rose", text, diff(t.end_cycle, release));
        } else {
          check(!t.slverr && t.end_cycle == setup + normal && (write || t.rdata == kIdValue) && irq_en == 0,
                "%s: transfer ended before the reset, slverr %d rdata 0x%x IRQ_EN 0x%x", text, t.slverr, t.rdata, irq_en);
        }
      }
    }

    // Release swept over the setup phase: every transfer waits and is served
    // against reset values
    enum Kind { kReadIrqEn, kWriteIrqEn, kReadStatus, kStartRun };
    const char* const kind_names[] = {"IRQ_EN read", "IRQ_EN write", "STATUS read", "START"};
    for (const Kind kind : {kReadIrqEn, kWriteIrqEn, kReadStatus, kStartRun}) {
      if (pin.power && kind == kReadIrqEn) continue;
      for (int64_t setup_at = pin.power ? -2 : -3; setup_at <= (pin.power ? 3 : 4); ++setup_at) {
        arm(*h, case_bound(40000));
        const std::string when = std::string(pin.name) + " released, " + kind_names[kind] + " with its setup edge " +
                                 std::to_string(setup_at) + " from the first high edge";
        const char* text = when.c_str();
        write_ok(*h, Master::kApb, kIrqEn, 0x5);
        h->apb().clear_results();
        ((*h).*pin.set)(false);
        h->clock(12);
        const uint64_t high = h->cycle() + 7;  // first edge with the pin high
        const uint64_t post_edge = static_cast<uint64_t>(static_cast<int64_t>(high) + setup_at - 2);
        ApbBfm::Transfer item;
        switch (kind) {
          case kReadIrqEn: item = apb_transfer(false, kIrqEn); break;
          case kWriteIrqEn: item = apb_transfer(true, kIrqEn, 0x9); break;
          case kReadStatus: item = apb_transfer(false, kStatus); break;
          case kStartRun: item = apb_transfer(true, kCtrl, kStart); break;
        }
        size_t index = 0;
        if (post_edge < high - 1) {
          h->clock(post_edge - h->cycle());
          index = h->apb().post(item);
          h->clock(high - 1 - h->cycle());
          ((*h).*pin.set)(true);
        } else {
          h->clock(high - 1 - h->cycle());
          ((*h).*pin.set)(true);
          h->clock(post_edge - h->cycle());
          index = h->apb().post(item);
        }
        check(h->run_until([&] { return h->apb().results()[index].done; }, 400), "%s: transfer stuck", text);
        const ApbBfm::Transfer t = h->apb().results()[index];
        check(t.end_cycle >= high + 2, "%s: PREADY at edge %lld from the first high edge, the core was still in reset",
              text, diff(t.end_cycle, high));
        switch (kind) {
          case kReadIrqEn:
            check(!t.slverr && t.rdata == 0, "%s: slverr %d, IRQ_EN read 0x%x, expected its reset value", text,
                  t.slverr, t.rdata);
            break;
          case kWriteIrqEn: {
            const uint32_t irq_en = read_ok(*h, Master::kApb, kIrqEn);
            check(!t.slverr && irq_en == 0x9, "%s: slverr %d, IRQ_EN 0x%x afterwards", text, t.slverr, irq_en);
            break;
          }
          case kReadStatus:
            check(!t.slverr && ((t.rdata & kStFuseBusy) != 0) == pin.power && !(t.rdata & kStBusy),
                  "%s: slverr %d, STATUS 0x%08x", text, t.slverr, t.rdata);
            break;
          case kStartRun:
            check(t.slverr == pin.power, "%s: START %s", text, t.slverr ? "refused" : "accepted");
            h->clock(4);
            check(h->busy() == !pin.power, "%s: o_busy %d after the START", text, h->busy());
            abort_run(*h);
            break;
        }
        if (pin.power) h->wait_repair_load();
      }
    }
  }
}

// TAP REQUEST MEETS A CORE RESET

// A TAP write of IRQ_EN with i_rst_n falling at every i_clk cycle from before its
// Update-DR to after its response, with a long and a two-cycle pulse, and with the
// release swept over the Update-DR. Every response is refused in reset, met reset or
// performed, a request that met the reset says so, and one refused in reset is never
// performed.
void test_tap_meets_core_reset() {
  auto h = make_harness(3103, case_bound(0));
  auto schedule = add_schedule(*h);
  const uint64_t clk = h->clk_period_ps;
  h->tap().ir_scan(0x8);

  auto launch = [&](int64_t offset, uint64_t pulse, bool release_only) {
    arm(*h, case_bound(100000));
    write_ok(*h, Master::kApb, kIrqEn, 0);
    if (release_only) {
      h->set_rst_n(false);
      h->clock(4);
    }
    h->tap().launch_parked(true, kIrqEn, 0x5);
    const uint64_t update = launch_time(*h);
    const uint64_t at = static_cast<uint64_t>(static_cast<int64_t>(update) + offset * static_cast<int64_t>(clk));
    Harness* harness = h.get();
    if (release_only) {
      schedule->events.push_back({at, [harness] { harness->set_rst_n(true); }});
    } else {
      schedule->events.push_back({at, [harness] { harness->set_rst_n(false); }});
      schedule->events.push_back({at + pulse * clk, [harness] { harness->set_rst_n(true); }});
    }
    h->tap().unpark();
    check(h->time_ps() == update, "Update-DR left at %llu ps, expected %llu ps",
          static_cast<unsigned long long>(h->time_ps()), static_cast<unsigned long long>(update));
    h->clock(80);
    check(schedule->events.empty() && h->rst_n(), "reset events not applied");
    const RegResult response = TapBfm::decode(poll_response(*h));
    h->clock(8);
    const uint32_t irq_en = read_ok(*h, Master::kApb, kIrqEn);
    return std::make_pair(response, irq_en);
  };

  // A long pulse covers the whole handshake, so nothing is performed after it. A
  // pulse of two cycles can end before the request reaches the core, and then the
  // request is performed after it; a response that says "refused" never is. The
  // core holds the request for R cycles from the cycle it is served, so the
  // sweeps reach R - 1 cycles past where a one-cycle access would have ended.
  const int64_t access_tail = static_cast<int64_t>(reg_lat(*h)) - 1;
  for (const uint64_t pulse : {40ull, 2ull}) {
    const unsigned long long cycles = pulse;
    std::vector<Answer> answers;
    std::string written;
    const int64_t last = (pulse == 2 ? 32 : 20) + access_tail;
    for (int64_t offset = -14; offset <= last; ++offset) {
      const auto [response, irq_en] = launch(offset, pulse, false);
      const Answer a = answer_of(response);
      const long long at = static_cast<long long>(offset);
      answers.push_back(a);
      written += irq_en == 0x5 ? 'w' : '-';
      check(a != kOther, "reset of %llu cycles at %lld from Update-DR: response %s", cycles, at,
            response_text(response).c_str());
      check(irq_en == 0 || irq_en == 0x5, "reset of %llu cycles at %lld from Update-DR: IRQ_EN 0x%x", cycles, at, irq_en);
      check(irq_en == 0 || a != kRefusedInReset, "reset of %llu cycles at %lld from Update-DR: refused, but IRQ_EN 0x%x",
            cycles, at, irq_en);
      check(pulse == 2 || irq_en == 0, "reset of %llu cycles at %lld from Update-DR: IRQ_EN 0x%x, performed after the reset",
            cycles, at, irq_en);
    }
    const std::string trail = answer_trail(answers);
    if (pulse != 2) {
      check(ordered(answers, true), "reset of %llu cycles: answers out of order by offset from -14: %s", cycles,
            trail.c_str());
    }
    for (const char c : {'0', '1', '2'}) {
      check(trail.find(c) != std::string::npos, "reset of %llu cycles: answer %c never seen: %s", cycles, c, trail.c_str());
    }
    note("reset of %llu cycles by offset from -14 (0 refused, 1 met reset, 2 performed): %s", cycles, trail.c_str());
    note("reset of %llu cycles by offset from -14, IRQ_EN written after the reset: %s", cycles, written.c_str());
  }

  std::vector<Answer> answers;
  for (int64_t offset = -24; offset <= 8; ++offset) {
    const auto [response, irq_en] = launch(offset, 0, true);
    const Answer a = answer_of(response);
    answers.push_back(a);
    check(a != kOther, "release at %lld from Update-DR: response %s", static_cast<long long>(offset),
          response_text(response).c_str());
    check((irq_en == 0x5) == (a == kPerformed), "release at %lld from Update-DR: IRQ_EN 0x%x but the response is %s",
          static_cast<long long>(offset), irq_en, kAnswerNames[a]);
  }
  const std::string trail = answer_trail(answers);
  check(ordered(answers, false), "release: answers out of order by offset from -24: %s", trail.c_str());
  check(trail.find('0') != std::string::npos && trail.find('2') != std::string::npos,
        "release: sweep did not reach both ends: %s", trail.c_str());
  note("release by offset from -24: %s", trail.c_str());
}

// TAP RESET MEETS A REQUEST

// TRST at every i_clk cycle around the handshake of a UCODE_HI write, which moves
// UCODE_ADDR on by one each time it is performed; then TRST together with i_rst_n;
// then a TRST pulse between two TCK edges and the TMS sequence 0, 1, 0, 0 from the
// first edge after it.
void test_tap_reset_meets_request() {
  auto h = make_harness(3104, case_bound(0));
  auto schedule = add_schedule(*h);
  const uint64_t clk = h->clk_period_ps;

  auto launch = [&](int64_t offset, bool core_too, uint32_t addr, uint32_t data) {
    arm(*h, case_bound(100000));
    if (h->tap().current_ir() != 0x8) h->tap().ir_scan(0x8);
    h->tap().launch_parked(true, addr, data);
    const uint64_t update = launch_time(*h);
    const uint64_t at = static_cast<uint64_t>(static_cast<int64_t>(update) + offset * static_cast<int64_t>(clk));
    Harness* harness = h.get();
    schedule->events.push_back({at, [harness, core_too] {
                                  harness->set_trst_n(false);
                                  if (core_too) harness->set_rst_n(false);
                                }});
    schedule->events.push_back({at + 30 * clk, [harness, core_too] {
                                  harness->set_trst_n(true);
                                  if (core_too) harness->set_rst_n(true);
                                }});
    h->tap().unpark();
    h->clock(100);
    check(schedule->events.empty(), "TRST events not applied");
    h->tap().forget_ir();
    h->tap().reset_tms();
    return TapBfm::decode(h->tap().poll());
  };

  // The core holds the request R cycles from the cycle it is served, so the sweep
  // reaches R - 1 cycles past where a one-cycle access would have ended
  const int64_t access_tail = static_cast<int64_t>(reg_lat(*h)) - 1;
  std::string trail;
  bool performed_before = false;
  for (int64_t offset = -4; offset <= 24 + access_tail; ++offset) {
    write_ok(*h, Master::kApb, kUcodeAddr, 10);
    const RegResult first = launch(offset, false, kUcodeHi, 0x1234);
    const uint32_t ucode_addr = read_ok(*h, Master::kApb, kUcodeAddr);
    const long long at = static_cast<long long>(offset);
    check(!first.done && first.met_reset && !first.error && first.rdata == 0,
          "TRST at %lld from Update-DR: first capture %s, expected done 0 and met_reset 1", at, response_text(first).c_str());
    check(ucode_addr == 10 || ucode_addr == 11, "TRST at %lld from Update-DR: UCODE_ADDR %u, expected 10 or 11", at,
          ucode_addr);
    const bool performed = ucode_addr == 11;
    check(performed || !performed_before, "TRST at %lld from Update-DR: not performed, but an earlier TRST let it through",
          at);
    performed_before |= performed;
    trail += performed ? '1' : '0';
    const RegResult next = h->reg(Master::kTap, true, kUcodeHi, 0x4321);
    check(next.ok() && read_ok(*h, Master::kApb, kUcodeAddr) == ucode_addr + 1,
          "TRST at %lld from Update-DR: next request %s, not performed once", at, response_text(next).c_str());
  }
  check(trail.find('0') != std::string::npos && trail.find('1') != std::string::npos,
        "TRST sweep did not reach both ends: %s", trail.c_str());
  note("UCODE_HI performed by TRST offset from -4: %s", trail.c_str());

  // Both resets together: no request is seen afterwards, nothing is performed after them
  for (int64_t offset = -4; offset <= 24 + access_tail; offset += 4) {
    write_ok(*h, Master::kApb, kIrqEn, 0);
    const RegResult first = launch(offset, true, kIrqEn, 0x5);
    h->clock(8);
    const uint32_t irq_en = read_ok(*h, Master::kApb, kIrqEn);
    check(!first.done && first.met_reset, "both resets at %lld from Update-DR: first capture %s",
          static_cast<long long>(offset), response_text(first).c_str());
    check(irq_en == 0, "both resets at %lld from Update-DR: IRQ_EN 0x%x, performed after the resets",
          static_cast<long long>(offset), irq_en);
  }

  // TRST between two TCK edges in Pause-DR of a REGACC scan
  arm(*h, case_bound(100000));
  h->tap().ir_scan(0x8);
  h->tap().launch_parked(false, kId, 0);
  Vcmb_tb_top& dut = h->dut();
  h->run_until([&dut] { return dut.i_tck != 0; }, 100);
  h->run_until([&dut] { return dut.i_tck == 0; }, 100);
  const uint64_t fell = h->tck_cycle();
  h->set_trst_n(false);
  h->clock(2);
  h->set_trst_n(true);
  check(h->tck_cycle() == fell && dut.i_tck == 0, "a TCK edge passed during the TRST pulse");
  const uint32_t idcode = static_cast<uint32_t>(h->tap().dr_scan(0, 32));
  check(idcode == kIdcode, "TMS 0, 1, 0, 0 after a TRST pulse between TCK edges: DR scan 0x%08x, expected IDCODE",
        idcode);
  h->tap().forget_ir();
  h->tap().reset_tms();
  const RegResult after = TapBfm::decode(h->tap().poll());
  check(!after.done && after.met_reset, "first REGACC capture after the TRST pulse: %s", response_text(after).c_str());
  check(read_ok(*h, Master::kTap, kId) == kIdValue, "REGACC read after the TRST pulse");
}

// HOST TIMING RULES

// Captures after 0 to 10 TCK in Run-Test/Idle. From 6 on, with the Select-DR cycle
// 8 TCK lie between Update-DR and Capture-DR and the response is complete.
// Earlier captures show pending with done, error and rdata at 0, and polls end
// with the response. Every UCODE_HI write moves UCODE_ADDR once.
void test_capture_timing() {
  auto h = make_harness(3105, case_bound(0));
  TapBfm& tap = h->tap();
  write_ok(*h, Master::kApb, kUcodeAddr, 0);
  uint32_t writes = 0;
  std::string trail;
  for (int idle = 0; idle <= 10; ++idle) {
    for (const bool write : {false, true}) {
      const std::string when = std::string(write ? "UCODE_HI write" : "ID read") + " with " + std::to_string(idle) +
                               " TCK in Run-Test/Idle";
      tap.launch(write, write ? kUcodeHi : kId, writes);
      if (write) ++writes;
      if (idle > 0) tap.idle(idle);
      const RegResult first = TapBfm::decode(tap.poll());
      if (idle >= 6) {
        check(first.done && !first.pending, "%s: first capture %s, expected the response", when.c_str(),
              response_text(first).c_str());
      }
      if (!first.done) {
        check(first.pending && !first.error && first.rdata == 0 && !first.met_reset && !first.core_reset,
              "%s: early capture %s, expected pending with the other fields 0", when.c_str(), response_text(first).c_str());
      }
      trail += first.done ? 'd' : 'p';
      uint64_t response = first.raw;
      for (int k = 0; k < 16 && !TapBfm::done(response); ++k) {
        tap.idle(8);
        response = tap.poll();
      }
      const RegResult last = TapBfm::decode(response);
      check(last.ok() && (write || last.rdata == kIdValue), "%s: response %s after polls", when.c_str(),
            response_text(last).c_str());
    }
  }
  const uint32_t ucode_addr = read_ok(*h, Master::kApb, kUcodeAddr);
  check(ucode_addr == writes % 64, "UCODE_ADDR %u after %u UCODE_HI writes", ucode_addr, writes);
  check(trail.find('p') != std::string::npos, "no capture came early enough to see pending: %s", trail.c_str());
  note("first capture by idle count 0 to 10, read then write (d done, p pending): %s", trail.c_str());
}

// RUN START AND END

// A write-then-read program on instance 3 with one stuck cell. The sweep aims each
// request at one PREADY edge relative to the START's. A STATUS read at the same edge
// tells whether busy read 0 in that cycle.
struct RunSweep {
  Harness& h;
  std::shared_ptr<PinTrace> trace;
  ApbTimer apb;
  RunConfig config;
  RunOutcome want;
  RunResult clean;
  uint64_t done_at = 0;  // o_done rise from the START's PREADY edge

  RunSweep(Harness& harness, uint32_t mode_bits)
      : h(harness), trace(add_trace(harness)), apb(harness) {
    h.mem(3).add_fault(saf(100, 2));
    config = make_config(h, kSrcUcode | mode_bits, 1u << 3, write_read());
    load_program(h, config);
    write_ok(h, Master::kApb, kInstSel, config.inst_sel);
    write_ok(h, Master::kApb, kMode, config.mode);
    want = predict(h, config);
    const uint64_t s = start();
    check(wait_run_end(h, 4 * bound()), "clean run did not end");
    done_at = PinTrace::after(trace->done_rises, s - apb.lead) - s;
    clean = h.collect();
    compare_fail_counts(h, clean, want, "clean run");
  }

  uint64_t bound() const { return run_bound(want); }

  // PREADY edge of an accepted START
  uint64_t start() {
    write_ok(h, Master::kApb, kIrqStatus, 0xF);
    const ApbBfm::Transfer t = apb.now(h, apb_transfer(true, kCtrl, kStart));
    check(!t.slverr, "START refused");
    return t.end_cycle;
  }

  // The run with one request aimed at PREADY edge start + offset; the run and any
  // run that the request started are over on return
  ApbBfm::Transfer probe(uint64_t offset, const ApbBfm::Transfer& item) {
    arm(h, case_bound(4 * bound()));
    write_ok(h, Master::kApb, kIrqStatus, 0xF);
    const auto [go, t] = apb.after(h, apb_transfer(true, kCtrl, kStart), offset, item);
    check(!go.slverr, "START refused");
    const uint64_t s = go.end_cycle;
    check(t.end_cycle == s + offset, "request aimed at %llu ended at %lld", static_cast<unsigned long long>(offset),
          diff(t.end_cycle, s));
    check(t.waits == apb.waits, "request at %llu waited %u cycles", static_cast<unsigned long long>(offset), t.waits);
    check(wait_run_end(h, 4 * bound()), "run with a request at %llu did not end", static_cast<unsigned long long>(offset));
    return t;
  }
};

// Requests in the cycles around the end of a run: START, ABORT and a run-changing
// write follow STATUS.busy as read in the same cycle. An IRQ_STATUS clear served
// before the done bit reads 1 leaves it set, because the set event wins, and one
// served after the first cycle that reads it clears it. ABORT in the first cycles of
// a run stops it, and the next run equals the first.
void test_run_end_meets_requests() {
  auto h = make_harness(3106, case_bound(0));
  RunSweep run(*h, 0);
  const RunResult& clean = run.clean;
  const uint32_t mode = run.config.mode;
  const uint32_t other_mode = mode | (3u << 12);

  // STATUS read at each edge around the done rise
  std::vector<uint64_t> offsets;
  for (uint64_t k = run.done_at - 8; k <= run.done_at + 6; ++k) offsets.push_back(k);
  std::vector<uint32_t> status(offsets.size());
  for (size_t n = 0; n < offsets.size(); ++n) status[n] = run.probe(offsets[n], apb_transfer(false, kStatus)).rdata;
  size_t first_idle = offsets.size();
  for (size_t n = 0; n < offsets.size(); ++n) {
    if (!(status[n] & kStBusy)) {
      first_idle = std::min(first_idle, n);
      check((status[n] & (kStDone | kStAborted | kStError)) == kStDone, "STATUS 0x%08x read at %llu after the end",
            status[n], static_cast<unsigned long long>(offsets[n]));
    } else {
      check(n < first_idle, "STATUS read busy at %llu after reading idle", static_cast<unsigned long long>(offsets[n]));
      check(!(status[n] & kStDone), "STATUS 0x%08x at %llu: busy and done", status[n],
            static_cast<unsigned long long>(offsets[n]));
    }
  }
  check(first_idle > 0 && first_idle < offsets.size(), "the STATUS reads did not cross the end of the run");
  const uint64_t end_k = offsets[std::min(first_idle, offsets.size() - 1)];
  note("o_done rises %llu edges after the START, STATUS reads busy 0 from PREADY edge %llu",
       static_cast<unsigned long long>(run.done_at), static_cast<unsigned long long>(end_k));
  auto busy_at = [&](uint64_t k) { return k < end_k; };

  for (uint64_t k = end_k - 5; k <= end_k + 2; ++k) {
    const unsigned long long at = k;

    // START
    const uint64_t rises = h->cycle();
    const ApbBfm::Transfer start = run.probe(k, apb_transfer(true, kCtrl, kStart));
    check(start.slverr == busy_at(k), "START at %llu %s while STATUS reads busy %d", at,
          start.slverr ? "refused" : "accepted", busy_at(k));
    if (!start.slverr) {
      check(PinTrace::after(run.trace->done_rises, rises) != 0, "START at %llu: the first run had no done", at);
      abort_run(*h);
    } else {
      const RunResult result = h->collect();
      check(result.run_cycles == clean.run_cycles && (result.status & kStRunBits) == (clean.status & kStRunBits),
            "START at %llu refused, but the run ended with RUN_CYCLES %u STATUS 0x%08x", at, result.run_cycles,
            result.status);
    }

    // ABORT
    run.probe(k, apb_transfer(true, kCtrl, kAbort));
    const RunResult aborted = h->collect();
    if (busy_at(k)) {
      check((aborted.status & (kStDone | kStAborted | kStError | kStBusy)) == (kStDone | kStAborted),
            "ABORT at %llu while busy: STATUS 0x%08x", at, aborted.status);
      check(aborted.run_cycles <= clean.run_cycles, "ABORT at %llu: RUN_CYCLES %u, the run without it %u", at,
            aborted.run_cycles, clean.run_cycles);
    } else {
      check((aborted.status & kStRunBits) == (clean.status & kStRunBits) && aborted.run_cycles == clean.run_cycles &&
                aborted.fail_count == clean.fail_count,
            "ABORT at %llu after the end: STATUS 0x%08x RUN_CYCLES %u, expected no effect", at, aborted.status,
            aborted.run_cycles);
    }

    // Run-changing write
    const ApbBfm::Transfer write = run.probe(k, apb_transfer(true, kMode, other_mode));
    const uint32_t mode_now = read_ok(*h, Master::kApb, kMode);
    check(write.slverr == busy_at(k) && mode_now == (busy_at(k) ? mode : other_mode),
          "MODE write at %llu: slverr %d, MODE 0x%x, STATUS read busy %d", at, write.slverr, mode_now, busy_at(k));
    const RunResult after_write = h->collect();
    check(after_write.run_cycles == clean.run_cycles && after_write.fail_count == clean.fail_count,
          "MODE write at %llu changed the running test", at);
    write_ok(*h, Master::kApb, kMode, mode);
  }

  // IRQ_STATUS.done: read at each edge, and cleared at each edge
  std::vector<uint32_t> seen;
  std::vector<uint32_t> kept;
  for (uint64_t k = end_k - 5; k <= end_k + 3; ++k) {
    seen.push_back(run.probe(k, apb_transfer(false, kIrqStatus)).rdata & kIrqDone);
    run.probe(k, apb_transfer(true, kIrqStatus, kIrqDone));
    kept.push_back(read_ok(*h, Master::kApb, kIrqStatus) & kIrqDone);
  }
  size_t first_set = seen.size();
  for (size_t n = 0; n < seen.size(); ++n) {
    if (seen[n]) first_set = std::min(first_set, n);
    if (!seen[n]) check(n < first_set, "IRQ_STATUS.done read 0 after reading 1");
  }
  check(first_set > 0 && first_set < seen.size(), "the IRQ_STATUS reads did not cross the done event");
  std::string trail;
  for (size_t n = 0; n < kept.size(); ++n) {
    const unsigned long long at = end_k - 5 + n;
    if (n + 1 <= first_set) check(kept[n] != 0, "IRQ_STATUS clear at %llu, before or with the done event, lost it", at);
    if (n >= first_set + 1) check(kept[n] == 0, "IRQ_STATUS clear at %llu, after the done event, did not clear it", at);
    trail += kept[n] ? '1' : '0';
  }
  note("IRQ_STATUS.done first read set at %llu; left set by a clear at each edge from %llu: %s",
       static_cast<unsigned long long>(end_k - 5 + first_set), static_cast<unsigned long long>(end_k - 5),
       trail.c_str());

  // ABORT in the first cycles of a run, then a run like the first. An APB ABORT
  // cannot be performed earlier than back_to_back cycles after the START.
  for (uint64_t k = run.apb.back_to_back; k <= 16; ++k) {
    const unsigned long long at = k;
    run.probe(k, apb_transfer(true, kCtrl, kAbort));
    const RunResult aborted = h->collect();
    check((aborted.status & (kStDone | kStAborted | kStError | kStBusy)) == (kStDone | kStAborted),
          "ABORT at %llu: STATUS 0x%08x", at, aborted.status);
    for (int i = 0; i < h->num_inst(); ++i) {
      check(aborted.fail_count[i] <= clean.fail_count[i], "ABORT at %llu: FAIL_COUNT[%d] %u, the whole run %u", at, i,
            aborted.fail_count[i], clean.fail_count[i]);
    }
    arm(*h, case_bound(4 * run.bound()));
    run.start();
    check(wait_run_end(*h, 4 * run.bound()), "run after ABORT at %llu did not end", at);
    const RunResult again = h->collect();
    check((again.status & kStRunBits) == (clean.status & kStRunBits) && again.run_cycles == clean.run_cycles &&
              again.fail_count == clean.fail_count &&
              again.inst_fail == clean.inst_fail,
          "run after ABORT at %llu: STATUS 0x%08x RUN_CYCLES %u, the first run 0x%08x %u", at, again.status,
          again.run_cycles, clean.status, clean.run_cycles);
  }
}

// START RIGHT AFTER A SELECTION CHANGE

// INST_SEL or TOGGLE_BUDGET written, then START with its PREADY from back to back
// to NUM_INST + 6 edges later. The START is seen exactly that many cycles after the
// write. The run uses the new values, and the formation time still left is added
// to RUN_CYCLES, so RUN_CYCLES plus the gap is constant until the gap covers it.
void test_start_meets_group_formation() {
  auto h = make_harness(3107, case_bound(0));
  const ApbTimer apb(*h);
  const uint32_t old_sel = 1u << 3;
  const uint32_t new_sel = (1u << 3) | (1u << 6);
  h->mem(6).add_fault(saf(40, 1));
  h->mem(3).add_fault(saf(9, 4));
  const RunConfig program = make_config(*h, kSrcUcode, new_sel, write_read());
  load_program(*h, program);
  write_ok(*h, Master::kApb, kMode, kSrcUcode);
  const uint32_t limit = static_cast<uint32_t>(h->num_inst()) + 2;

  struct Change {
    const char* name;
    uint32_t addr;
    uint32_t old_value;
    uint32_t new_value;
    uint32_t sel;       // selection during the run
    uint32_t budget;    // budget during the run
  };
  const Change changes[] = {{"INST_SEL", kInstSel, old_sel, new_sel, new_sel, 0xFFFF},
                            {"TOGGLE_BUDGET", kToggleBudget, 0xFFFF, 3, new_sel, 3}};
  for (const Change& change : changes) {
    RunConfig config = program;
    config.inst_sel = change.sel;
    config.toggle_budget = change.budget;
    const RunOutcome want = predict(*h, config);
    const uint32_t last_group = want.groups.empty() ? 0 : want.groups.back();
    write_ok(*h, Master::kApb, kInstSel, change.addr == kInstSel ? old_sel : new_sel);
    write_ok(*h, Master::kApb, kToggleBudget, 0xFFFF);

    // Reference with the new value written long before the START
    arm(*h, case_bound(4 * run_bound(want)));
    write_ok(*h, Master::kApb, change.addr, change.new_value);
    h->clock(100);
    const RunResult reference = h->run(spec_of(config));
    compare_fail_counts(*h, reference, want, change.name);

    std::vector<uint32_t> cycles;
    std::string overweight_trail;
    for (uint64_t gap = apb.back_to_back; gap <= limit + 4; ++gap) {
      const std::string when = std::string(change.name) + " with START " + std::to_string(gap) + " edges later";
      arm(*h, case_bound(4 * run_bound(want)));
      write_ok(*h, Master::kApb, change.addr, change.old_value);
      h->clock(100);
      const auto [write, start] =
          apb.after(*h, apb_transfer(true, change.addr, change.new_value), gap, apb_transfer(true, kCtrl, kStart));
      check(!write.slverr && !start.slverr, "%s: write or START refused", when.c_str());
      check(start.end_cycle - write.end_cycle == gap, "%s: START ended %lld edges after the write", when.c_str(),
            diff(start.end_cycle, write.end_cycle));
      check(wait_run_end(*h, 4 * run_bound(want)), "%s: no done", when.c_str());
      RunResult result = h->collect();
      result.start_refused = start.slverr;
      compare_fail_counts(*h, result, want, when.c_str());
      const uint32_t group = read_ok(*h, Master::kApb, kGroup);
      check(group == last_group, "%s: GROUP 0x%x, the new values give 0x%x", when.c_str(), group, last_group);
      cycles.push_back(result.run_cycles);

      // OVERWEIGHT read at the same distance from the write
      write_ok(*h, Master::kApb, change.addr, change.old_value);
      h->clock(100);
      const uint32_t before = read_ok(*h, Master::kApb, kOverweight);
      const ApbBfm::Transfer read =
          apb.after(*h, apb_transfer(true, change.addr, change.new_value), gap, apb_transfer(false, kOverweight))
              .second;
      const bool settled = read.rdata == want.overweight;
      check(settled || (gap < limit && read.rdata == before), "%s: OVERWEIGHT 0x%x, old 0x%x, new 0x%x", when.c_str(),
            read.rdata, before, want.overweight);
      overweight_trail += settled ? 'n' : 'o';
    }
    check(overweight_trail.find("no") == std::string::npos, "%s: OVERWEIGHT went back to its old value: %s",
          change.name, overweight_trail.c_str());

    // RUN_CYCLES: the reference value once the gap covers the formation, and
    // RUN_CYCLES plus the gap constant before that
    std::string text;
    uint64_t sum = 0;
    for (size_t n = 0; n < cycles.size(); ++n) {
      const uint64_t gap = apb.back_to_back + n;
      text += " " + std::to_string(cycles[n]);
      check(cycles[n] >= reference.run_cycles, "%s, gap %llu: RUN_CYCLES %u below the reference %u", change.name,
            static_cast<unsigned long long>(gap), cycles[n], reference.run_cycles);
      if (gap >= limit) {
        check(cycles[n] == reference.run_cycles, "%s, gap %llu: RUN_CYCLES %u, reference %u", change.name,
              static_cast<unsigned long long>(gap), cycles[n], reference.run_cycles);
      } else if (cycles[n] > reference.run_cycles) {
        if (sum == 0) sum = cycles[n] + gap;
        check(cycles[n] + gap == sum && (n == 0 || cycles[n - 1] > reference.run_cycles),
              "%s, gap %llu: RUN_CYCLES %u does not shrink by one per cycle of gap", change.name,
              static_cast<unsigned long long>(gap), cycles[n]);
      }
    }
    check(sum == 0 || sum - reference.run_cycles <= limit, "%s: formation took %llu cycles, limit %u", change.name,
          static_cast<unsigned long long>(sum - reference.run_cycles), limit);
    note("%s: RUN_CYCLES for gaps %llu to %u:%s, reference %u", change.name,
         static_cast<unsigned long long>(apb.back_to_back), limit + 4, text.c_str(), reference.run_cycles);
    write_ok(*h, Master::kApb, kInstSel, old_sel);
    write_ok(*h, Master::kApb, kToggleBudget, 0xFFFF);
  }
}

// ABORT MEETS AN ERROR

// A write element on instance 3 and then an illegal opcode. ABORT swept from before
// the error through the drain to after done: first the abort is taken without the
// error, then the error is kept with aborted set, then ABORT has no effect. done is
// never delayed. Then ABORT in the cycles of a ROM run with ROM_SEL = 0.
void test_abort_meets_error() {
  auto h = make_harness(3108, case_bound(0));
  auto trace = add_trace(*h);
  const ApbTimer apb(*h);
  const std::vector<uint64_t> program = {element(false, false, kLinear, 0, {kW0}), uint64_t(0x7) << 44, end()};
  check(!h->load_ucode(program), "microcode load");
  const RunConfig config = make_config(*h, kSrcUcode, 1u << 3, program);
  const RunOutcome want = predict(*h, config);
  check(want.err_code == kErrIllegal, "model error %u", want.err_code);
  const uint64_t bound = 4 * run_bound(want);
  write_ok(*h, Master::kApb, kInstSel, config.inst_sel);
  write_ok(*h, Master::kApb, kMode, config.mode);

  auto start = [&] {
    arm(*h, case_bound(bound));
    const ApbBfm::Transfer t = apb.now(*h, apb_transfer(true, kCtrl, kStart));
    check(!t.slverr, "START refused");
    return t.end_cycle;
  };
  const uint64_t s = start();
  check(wait_run_end(*h, bound), "error run did not end");
  const uint64_t done_at = PinTrace::after(trace->done_rises, s - apb.lead) - s;
  const RunResult error_run = h->collect();
  check((error_run.status & (kStDone | kStError | kStAborted)) == (kStDone | kStError) &&
            error_run.err_code == kErrIllegal,
        "error run: STATUS 0x%08x", error_run.status);

  enum Outcome { kTaken, kKept, kNoEffect, kWrong };
  std::string trail;
  std::vector<Outcome> outcomes;
  for (uint64_t k = done_at - 30; k <= done_at + 4; ++k) {
    const unsigned long long at = k;
    const uint64_t s_read = start();
    const uint32_t busy = apb.at(*h, s_read + k, apb_transfer(false, kStatus)).rdata & kStBusy;
    check(wait_run_end(*h, bound), "run did not end");
    const uint64_t s_abort = start();
    const ApbBfm::Transfer abort = apb.at(*h, s_abort + k, apb_transfer(true, kCtrl, kAbort));
    check(!abort.slverr && abort.end_cycle == s_abort + k, "ABORT at %llu refused or off its edge", at);
    check(wait_run_end(*h, bound), "run with ABORT at %llu did not end", at);
    const RunResult r = h->collect();
    const bool aborted = r.status & kStAborted;
    const bool error = r.status & kStError;
    Outcome o = kWrong;
    if (aborted && !error && r.err_code == 0) o = kTaken;
    if (aborted && error && r.err_code == kErrIllegal) o = kKept;
    if (!aborted && (r.status & kStRunBits) == (error_run.status & kStRunBits) && r.run_cycles == error_run.run_cycles) {
      o = kNoEffect;
    }
    outcomes.push_back(o);
    trail += o == kWrong ? 'x' : static_cast<char>('0' + o);
    check(o != kWrong, "ABORT at %llu: STATUS 0x%08x", at, r.status);
    check((o == kNoEffect) == (busy == 0), "ABORT at %llu: %s, but STATUS read busy %d in that cycle", at,
          o == kNoEffect ? "no effect" : "taken", busy != 0);
    check(r.run_cycles <= error_run.run_cycles, "ABORT at %llu: RUN_CYCLES %u, the error run %u", at, r.run_cycles,
          error_run.run_cycles);
  }
  bool in_order = true;
  for (size_t n = 1; n < outcomes.size(); ++n) in_order &= outcomes[n] >= outcomes[n - 1];
  check(in_order, "outcomes out of order: %s", trail.c_str());
  for (const char c : {'0', '1', '2'}) {
    check(trail.find(c) != std::string::npos, "outcome %c never seen: %s", c, trail.c_str());
  }
  note("ABORT from %llu to %llu after START (0 abort taken, 1 error kept, 2 no effect): %s",
       static_cast<unsigned long long>(done_at - 30), static_cast<unsigned long long>(done_at + 4), trail.c_str());

  // ROM run with ROM_SEL = 0: error 6 and aborted 0 wherever ABORT falls, from the
  // first cycle an APB ABORT can follow the START
  write_ok(*h, Master::kApb, kRomSel, 0);
  write_ok(*h, Master::kApb, kMode, kSrcRom);
  for (uint64_t k = apb.back_to_back; k <= std::max<uint64_t>(9, apb.back_to_back + 6); ++k) {
    arm(*h, case_bound(20000));
    const auto [go, abort] = apb.after(*h, apb_transfer(true, kCtrl, kStart), k, apb_transfer(true, kCtrl, kAbort));
    check(!go.slverr, "ROM START refused");
    check(!abort.slverr, "ABORT at %llu of the ROM run refused", static_cast<unsigned long long>(k));
    check(wait_run_end(*h, 1000), "ROM run with ROM_SEL = 0 did not end");
    const uint32_t status = read_ok(*h, Master::kApb, kStatus);
    check((status & (kStDone | kStError | kStAborted | kStBusy | kStErrCode)) == (kStDone | kStError | (6u << 8)),
          "ROM_SEL = 0, ABORT at %llu: STATUS 0x%08x, expected error 6 without aborted",
          static_cast<unsigned long long>(k), status);
  }
  write_ok(*h, Master::kApb, kRomSel, 0xF);
}

// LOG READ MEETS A PUSH

// LOG_COUNT, LOG_TOTAL and words 0 and 3 of the record being pushed, each read at
// every edge around the push in runs of their own: in every cycle the record reads
// 0 exactly while LOG_COUNT does not yet cover it.
void test_log_read_meets_push() {
  auto h = make_harness(3109, case_bound(0));
  RunSweep run(*h, 0);
  h->mem(3).add_fault(saf(300, 5));
  run.want = predict(*h, run.config);
  check(run.want.fails.size() == 2, "model has %zu fails", run.want.fails.size());

  // Coarse: LOG_COUNT read back to back through the run
  uint64_t coarse[2] = {0, 0};
  {
    arm(*h, case_bound(4 * run.bound()));
    const uint64_t s = run.start();
    h->apb().clear_results();
    for (int k = 0; k < 1000; ++k) h->apb().post(apb_transfer(false, kLogCount));
    h->apb().wait_idle();
    for (const ApbBfm::Transfer& t : h->apb().results()) {
      for (uint32_t r = 0; r < 2; ++r) {
        if (coarse[r] == 0 && t.rdata > r) coarse[r] = t.end_cycle - s;
      }
    }
    check(wait_run_end(*h, 4 * run.bound()), "coarse run did not end");
    check(coarse[0] != 0 && coarse[1] != 0, "coarse reads saw LOG_COUNT at %llu and %llu",
          static_cast<unsigned long long>(coarse[0]), static_cast<unsigned long long>(coarse[1]));
  }

  for (uint32_t r = 0; r < 2; ++r) {
    const LogWords words = run.want.fails[r].words();
    std::string trail;
    bool crossed = false;
    for (uint64_t k = coarse[r] - run.apb.back_to_back; k <= coarse[r] + 1; ++k) {
      const unsigned long long at = k;
      const uint32_t count = run.probe(k, apb_transfer(false, kLogCount)).rdata;
      const uint32_t total = run.probe(k, apb_transfer(false, kLogTotal)).rdata;
      const uint32_t word0 = run.probe(k, apb_transfer(false, kLogRec + 8 * r)).rdata;
      const uint32_t word3 = run.probe(k, apb_transfer(false, kLogRec + 8 * r + 3)).rdata;
      const bool covered = count > r;
      check(count == r || count == r + 1, "record %u, read at %llu: LOG_COUNT %u", r, at, count);
      check(total == count, "record %u, read at %llu: LOG_TOTAL %u, LOG_COUNT %u", r, at, total, count);
      check(covered ? word0 == words[0] && word3 == words[3] : word0 == 0 && word3 == 0,
            "record %u, read at %llu: LOG_COUNT %u, words 0x%08x 0x%08x, model 0x%08x 0x%08x", r, at, count, word0,
            word3, words[0], words[3]);
      crossed |= covered && trail.find('0') != std::string::npos;
      trail += covered ? '1' : '0';
    }
    check(crossed, "record %u: reads did not cross the push: %s", r, trail.c_str());
    note("record %u held by read edge from %llu: %s", r,
         static_cast<unsigned long long>(coarse[r] - run.apb.back_to_back), trail.c_str());
  }
}

// RESUME MEETS A LOG READ

// A TAP RESUME at a stop and an APB read of the held record aimed around it. The
// RESUME's cycle shows in the first memory access after it. The two are served at
// least R cycles apart. A read served before the RESUME returns the record, one
// served after it returns 0, a read that comes while the RESUME is in flight waits
// until R cycles after it, and in one cycle the master not served last goes first.
// START while stopped is refused.
void test_resume_meets_log_read() {
  auto h = make_harness(3110, case_bound(0));
  auto trace = add_trace(*h);
  const ApbTimer apb(*h);
  h->mem(3).add_fault(saf(20, 1));
  h->mem(3).add_fault(saf(400, 1));
  const RunConfig config = make_config(*h, kSrcUcode | stop_bits(0), 1u << 3, write_read());
  load_program(*h, config);
  const RunOutcome want = predict(*h, config);
  const uint32_t word0 = want.fails.at(0).words()[0];
  write_ok(*h, Master::kApb, kInstSel, config.inst_sel);
  write_ok(*h, Master::kApb, kMode, config.mode);
  write_ok(*h, Master::kApb, kIrqEn, kIrqStopped);

  auto stop = [&] {
    arm(*h, case_bound(4 * run_bound(want)));
    write_ok(*h, Master::kApb, kIrqStatus, 0xF);
    write_ok(*h, Master::kApb, kCtrl, kStart);
    check(h->run_until([&] { return h->irq(); }, 4 * run_bound(want)), "no stop");
    write_ok(*h, Master::kApb, kIrqStatus, kIrqStopped);
  };

  // APB RESUME: first access a fixed distance after its PREADY edge
  int64_t resume_lag = 0;
  for (int n = 0; n < 2; ++n) {
    stop();
    if (n == 0) expect_write_refused(*h, Master::kApb, kCtrl, kStart, "(START while stopped)");
    trace->watch(3, h->cycle());
    const ApbBfm::Transfer resume = apb.now(*h, apb_transfer(true, kCtrl, kResume));
    h->clock(40);
    check(!resume.slverr && trace->first_access != 0, "APB RESUME refused or no access after it");
    const int64_t lag = diff(trace->first_access, resume.end_cycle);
    check(n == 0 || lag == resume_lag, "first access %lld edges after RESUME, before %lld", static_cast<long long>(lag),
          static_cast<long long>(resume_lag));
    resume_lag = lag;
    abort_run(*h);
  }

  struct Meet {
    bool tap_ok = false;
    int64_t apb_end = 0;
    int64_t tap_end = 0;
    uint32_t extra = 0;
    uint32_t rdata = 0;
  };
  auto meet = [&](Last last, int64_t aim) {
    Meet m;
    stop();
    h->apb().clear_results();
    read_ok(*h, last == Last::kApb ? Master::kApb : Master::kTap, kLogCount);
    h->tap().launch_parked(true, kCtrl, kResume);
    trace->watch(3, h->cycle());
    h->tap().unpark();
    const uint64_t launched = h->cycle();
    size_t index = SIZE_MAX;
    if (aim >= 0) index = apb.post_at(*h, launched + static_cast<uint64_t>(aim), apb_transfer(false, kLogRec));
    h->apb().wait_idle();
    m.tap_ok = TapBfm::decode(poll_response(*h)).ok();
    m.tap_end = diff(trace->first_access, launched) - resume_lag;
    if (index != SIZE_MAX) {
      const ApbBfm::Transfer t = h->apb().results()[index];
      m.apb_end = diff(t.end_cycle, launched);
      m.extra = t.waits - apb.waits;
      m.rdata = t.rdata;
    }
    check(trace->first_access != 0, "no access after the TAP RESUME");
    abort_run(*h);
    return m;
  };

  const Meet alone = meet(Last::kApb, -1);
  check(alone.tap_ok, "TAP RESUME refused");
  const int64_t turnaround = static_cast<int64_t>(apb.turnaround);
  const int64_t reach = turnaround + 2;
  for (const Last last : {Last::kApb, Last::kTap}) {
    const char* name = kLastNames[static_cast<int>(last)];
    int meetings = 0;
    std::string trail;
    for (int64_t aim = std::max<int64_t>(alone.tap_end - reach, static_cast<int64_t>(apb.lead));
         aim <= alone.tap_end + reach; ++aim) {
      const Meet m = meet(last, aim);
      const long long at = static_cast<long long>(m.apb_end);
      check(m.tap_ok, "%s, read at %lld: TAP RESUME refused", name, at);
      check(std::llabs(m.apb_end - m.tap_end) >= turnaround,
            "%s: the log read and RESUME served %lld cycles apart, fewer than R (%lld)", name,
            static_cast<long long>(m.apb_end - m.tap_end), static_cast<long long>(turnaround));
      const bool apb_first = m.apb_end < m.tap_end;
      check(m.rdata == (apb_first ? word0 : 0u), "%s, read at %lld, RESUME at %lld: record word 0 reads 0x%08x", name, at,
            static_cast<long long>(m.tap_end), m.rdata);
      const int64_t natural = m.apb_end - static_cast<int64_t>(m.extra);
      if (apb_first) {
        check(m.extra == 0, "%s, read at %lld: served before the RESUME, but held %u cycles", name, at, m.extra);
      } else {
        const int64_t expected = std::max(natural, m.tap_end + turnaround);
        check(m.apb_end == expected, "%s, read requested for %lld: served at %lld after the RESUME at %lld, "
              "expected %lld", name, static_cast<long long>(natural), at, static_cast<long long>(m.tap_end),
              static_cast<long long>(expected));
      }
      if (last == Last::kTap) {
        check(apb_first || natural > m.tap_end, "%s, read requested for %lld, RESUME at %lld: the APB did not go "
              "first", name, static_cast<long long>(natural), static_cast<long long>(m.tap_end));
        if (apb_first && m.tap_end == m.apb_end + turnaround) ++meetings;
      } else {
        const bool met = natural == m.tap_end;
        check(!met || (!apb_first && m.extra == apb.turnaround),
              "%s, read at %lld (%u extra wait states), RESUME at %lld: the TAP did not go first", name, at, m.extra,
              static_cast<long long>(m.tap_end));
        if (met) ++meetings;
      }
      trail += m.extra ? 'w' : (apb_first ? 'a' : 't');
    }
    check(meetings > 0, "%s: no read met the RESUME", name);
    note("%s: order by read offset %s", name, trail.c_str());
  }
}

// CHAIN REQUESTS AROUND A SHIFT

// SHIFT of instance 4 with a known segment and an old window. Window words, status
// and writes aimed at single edges: the three words turn new in one cycle, the
// given number of cycles before busy falls, and CHAIN_INST, CHAIN_WORD1, SHIFT, START
// and a fuse READ are refused exactly while CHAIN_STATUS reads busy.
void test_chain_meets_shift() {
  auto h = make_harness(3111, case_bound(0));
  const ApbTimer apb(*h);
  const uint32_t inst = 4;
  const uint32_t length = chain_length(*h);
  uint32_t stop = 0;
  for (uint32_t i = 0; i <= inst; ++i) stop += segment_bits(*h, static_cast<int>(i));

  RepairWord segment;
  segment.rows[0] = {true, 77};
  segment.rows[1] = {false, 5};
  segment.cols[0] = {true, 9};
  segment.cols[1] = {true, 60};
  chain_replace(*h, inst, segment);
  const std::array<uint32_t, 3> fresh = words_of(segment);
  const std::array<uint32_t, 3> stale = {0x13572468u, 0x2468ACE0u, 0x0ABCDEF1u};
  check(!h->load_ucode({pause(0x00FFFFFF), end()}), "microcode load");
  write_ok(*h, Master::kApb, kInstSel, 1u << 3);
  write_ok(*h, Master::kApb, kMode, kSrcUcode);

  // The SHIFT with one request aimed at PREADY edge accept + offset
  auto probe = [&](uint64_t offset, const ApbBfm::Transfer& item) {
    arm(*h, case_bound(20000));
    write_ok(*h, Master::kApb, kChainInst, inst);
    for (uint32_t w = 0; w < 3; ++w) write_ok(*h, Master::kApb, kChainWord + w, stale[w]);
    const auto [shift, t] = apb.after(*h, apb_transfer(true, kChainCtrl, kChainShift), offset, item);
    check(!shift.slverr, "SHIFT refused");
    check(t.end_cycle == shift.end_cycle + offset && t.waits == apb.waits, "request at %llu off its edge",
          static_cast<unsigned long long>(offset));
    if (h->busy()) abort_run(*h);
    wait_chain_idle(*h);
    wait_fuse_idle(*h);
    return t;
  };

  // Busy at the start and where it falls
  std::vector<uint64_t> offsets;
  for (uint64_t k = apb.back_to_back; k <= apb.back_to_back + 5; ++k) offsets.push_back(k);
  for (uint64_t k = length; k <= length + 12; ++k) offsets.push_back(k);
  uint64_t idle_from = 0;
  for (const uint64_t k : offsets) {
    const uint32_t status = probe(k, apb_transfer(false, kChainStatus)).rdata;
    const bool busy = status & kChainBusy;
    if (!busy && idle_from == 0) idle_from = k;
    check(busy == (idle_from == 0), "CHAIN_STATUS 0x%x at %llu, busy after reading idle", status,
          static_cast<unsigned long long>(k));
  }
  check(idle_from > length, "CHAIN_STATUS busy did not fall within the reads");
  note("SHIFT busy read until PREADY edge %llu, CHAIN_LEN %u", static_cast<unsigned long long>(idle_from - 1), length);
  const uint32_t status_after = read_ok(*h, Master::kApb, kChainStatus);
  check(status_after & kChainWindow, "CHAIN_STATUS 0x%x after the SHIFT, window not set", status_after);

  // Window words: all three turn new at one edge, CHAIN_LEN + 1 - stop edges before busy falls
  const uint64_t expected = idle_from - (length + 1 - stop);
  uint64_t turned[3] = {0, 0, 0};
  for (uint64_t k = expected - 5; k <= expected + 5; ++k) {
    for (uint32_t w = 0; w < 3; ++w) {
      const uint32_t value = probe(k, apb_transfer(false, kChainWord + w)).rdata;
      check(value == stale[w] || value == fresh[w], "CHAIN_WORD%u read 0x%08x at %llu, neither old nor new", w, value,
            static_cast<unsigned long long>(k));
      if (value == fresh[w] && turned[w] == 0) turned[w] = k;
      check(value == fresh[w] || turned[w] == 0, "CHAIN_WORD%u old again at %llu", w, static_cast<unsigned long long>(k));
    }
  }
  check(turned[0] != 0 && turned[0] == turned[1] && turned[1] == turned[2],
        "window words turned new at %llu, %llu and %llu", static_cast<unsigned long long>(turned[0]),
        static_cast<unsigned long long>(turned[1]), static_cast<unsigned long long>(turned[2]));
  check(turned[0] == expected, "window written at %llu, %lld edges before busy fell, expected %u", 
        static_cast<unsigned long long>(turned[0]), diff(idle_from, turned[0]), length + 1 - stop);

  // Writes and commands around the fall of busy
  for (uint64_t k = idle_from - 3; k <= idle_from + 2; ++k) {
    const unsigned long long at = k;
    const bool busy = k < idle_from;
    const ApbBfm::Transfer inst_write = probe(k, apb_transfer(true, kChainInst, inst));
    const uint32_t status = read_ok(*h, Master::kApb, kChainStatus);
    check(inst_write.slverr == busy && ((status & kChainWindow) != 0) == busy,
          "CHAIN_INST write at %llu: slverr %d, CHAIN_STATUS 0x%x, busy read %d", at, inst_write.slverr, status, busy);

    const ApbBfm::Transfer word_write = probe(k, apb_transfer(true, kChainWord + 1, 0x55AA55AAu));
    const uint32_t word1 = read_ok(*h, Master::kApb, kChainWord + 1);
    check(word_write.slverr == busy && word1 == (busy ? fresh[1] : 0x55AA55AAu),
          "CHAIN_WORD1 write at %llu: slverr %d, CHAIN_WORD1 0x%08x, busy read %d", at, word_write.slverr, word1, busy);

    const ApbBfm::Transfer again = probe(k, apb_transfer(true, kChainCtrl, kChainShift));
    check(again.slverr == busy, "SHIFT at %llu %s, busy read %d", at, again.slverr ? "refused" : "accepted", busy);

    // START and fuse commands are judged against the chain's busy state of the
    // cycle before the one in which they are performed (Register access)
    const bool busy_before = k <= idle_from;
    const ApbBfm::Transfer start = probe(k, apb_transfer(true, kCtrl, kStart));
    check(start.slverr == busy_before, "START at %llu %s, busy read %d, busy the cycle before %d", at,
          start.slverr ? "refused" : "accepted", busy, busy_before);

    const ApbBfm::Transfer read = probe(k, apb_transfer(true, kFuseCmd, kCmdRead));
    check(read.slverr == busy_before, "fuse READ at %llu %s, busy read %d, busy the cycle before %d", at,
          read.slverr ? "refused" : "accepted", busy, busy_before);
  }
}

// START AND COMMANDS AT THE END OF A FUSE COMMAND

// A fuse READ and requests aimed at each edge after it: START, SHIFT and a second READ
// are refused exactly while FUSE_STATUS.busy reads 1, and IRQ_STATUS.fuse reads set
// from the cycle in which busy reads 0.
void test_start_meets_fuse_end() {
  auto h = make_harness(3112, case_bound(0));
  const ApbTimer apb(*h);
  check(!h->load_ucode({pause(0x00FFFFFF), end()}), "microcode load");
  write_ok(*h, Master::kApb, kInstSel, 1u << 3);
  write_ok(*h, Master::kApb, kMode, kSrcUcode);
  write_ok(*h, Master::kApb, kFuseAddr, 3);

  auto probe = [&](uint64_t offset, const ApbBfm::Transfer& item) {
    arm(*h, case_bound(20000));
    write_ok(*h, Master::kApb, kIrqStatus, 0xF);
    const auto [read, t] = apb.after(*h, apb_transfer(true, kFuseCmd, kCmdRead), offset, item);
    check(!read.slverr, "fuse READ refused");
    check(t.end_cycle == read.end_cycle + offset && t.waits == apb.waits, "request at %llu off its edge",
          static_cast<unsigned long long>(offset));
    if (h->busy()) abort_run(*h);
    wait_chain_idle(*h);
    wait_fuse_idle(*h);
    return t;
  };

  uint64_t idle_from = 0;
  for (uint64_t k = apb.back_to_back; k <= 24; ++k) {
    const uint32_t status = probe(k, apb_transfer(false, kFuseStatus)).rdata;
    const uint32_t irq = probe(k, apb_transfer(false, kIrqStatus)).rdata;
    const bool fuse_busy = status & kFsBusy;
    if (!fuse_busy && idle_from == 0) idle_from = k;
    check(fuse_busy == (idle_from == 0), "FUSE_STATUS 0x%x at %llu, busy after reading idle", status,
          static_cast<unsigned long long>(k));
    check(((irq & kIrqFuse) != 0) == !fuse_busy, "IRQ_STATUS 0x%x at %llu with FUSE_STATUS.busy %d", irq,
          static_cast<unsigned long long>(k), fuse_busy);
  }
  check(idle_from > apb.back_to_back, "FUSE_STATUS.busy not seen after the READ");
  note("READ busy read until PREADY edge %llu after the command", static_cast<unsigned long long>(idle_from - 1));

  for (uint64_t k = std::max<uint64_t>(apb.back_to_back, idle_from - 3); k <= idle_from + 2; ++k) {
    const unsigned long long at = k;
    const bool fuse_busy = k < idle_from;
    // START is judged against the fuse controller's busy state of the cycle
    // before the one in which it is performed (Register access)
    const bool busy_before = k <= idle_from;
    const ApbBfm::Transfer start = probe(k, apb_transfer(true, kCtrl, kStart));
    check(start.slverr == busy_before, "START at %llu %s, FUSE_STATUS.busy read %d, the cycle before %d", at,
          start.slverr ? "refused" : "accepted", fuse_busy, busy_before);
    const ApbBfm::Transfer shift = probe(k, apb_transfer(true, kChainCtrl, kChainShift));
    check(shift.slverr == fuse_busy, "SHIFT at %llu %s, FUSE_STATUS.busy read %d", at,
          shift.slverr ? "refused" : "accepted", fuse_busy);
    const ApbBfm::Transfer read = probe(k, apb_transfer(true, kFuseCmd, kCmdRead));
    check(read.slverr == fuse_busy, "second READ at %llu %s, FUSE_STATUS.busy read %d", at,
          read.slverr ? "refused" : "accepted", fuse_busy);
  }
  check(read_ok(*h, Master::kApb, kFuseRdata) == 0, "FUSE_RDATA of a blank word");
}

// CAPTURE AND VERDICT READS AROUND THE END OF THE SEARCH

// Instance 4 with a map that its search has to work on. RA_STATUS, RA_VERDICT_LO, a
// CAPTURE and PROGRAM aimed at each edge around the rise of RA_STATUS.valid: the
// verdict reads "not run" until it is final, a CAPTURE takes the merged word exactly
// when valid reads 1 in its cycle and the applied word otherwise, and PROGRAM is
// refused exactly while valid reads 0.
void test_capture_meets_analysis() {
  auto h = make_harness(3113, case_bound(0));
  RunSweep run(*h, 0);
  h->mem(3).clear_faults();
  add_store_map(*h);
  run.config = make_config(*h, kSrcUcode, 1u << 4, write_read());
  write_ok(*h, Master::kApb, kInstSel, run.config.inst_sel);
  const Analysis a = analyze(*h, run.config, 4, RepairWord{});
  run.want = a.outcome;
  check(a.verdict == RaVerdict::kRepairable, "model verdict %s", ra_verdict_name(a.verdict));
  write_ok(*h, Master::kApb, kFusePulse, 2);
  h->fuse().pulse_cycles = 2;

  // done of this run
  arm(*h, case_bound(4 * run.bound()));
  const uint64_t s = run.start();
  check(wait_run_end(*h, 4 * run.bound()), "run did not end");
  const uint64_t done_at = PinTrace::after(run.trace->done_rises, s - run.apb.lead) - s;
  const uint64_t search = ra_shape_of(h->shape(4)).search_bound();

  // Coarse then fine reads of RA_STATUS
  uint64_t valid_from = 0;
  for (uint64_t k = done_at; k <= done_at + search + 16 && valid_from == 0; k += 6) {
    if (run.probe(k, apb_transfer(false, kRaStatus)).rdata & kRaValid) valid_from = k;
  }
  check(valid_from != 0, "RA_STATUS.valid not read within %llu cycles of done", static_cast<unsigned long long>(search));
  if (valid_from == 0) return;
  for (uint64_t k = valid_from - 5; k < valid_from; ++k) {
    if (run.probe(k, apb_transfer(false, kRaStatus)).rdata & kRaValid) {
      valid_from = k;
      break;
    }
  }
  note("RA_STATUS.valid read from PREADY edge %llu, o_done at %llu", static_cast<unsigned long long>(valid_from),
       static_cast<unsigned long long>(done_at));

  bool verdict_seen = false;
  for (uint64_t k = valid_from - 4; k <= valid_from + 2; ++k) {
    const unsigned long long at = k;
    const bool valid = k >= valid_from;
    const uint32_t check_valid = run.probe(k, apb_transfer(false, kRaStatus)).rdata & kRaValid;
    check((check_valid != 0) == valid, "RA_STATUS.valid %u at %llu in a second run", check_valid, at);

    const uint32_t verdict = verdict_of(run.probe(k, apb_transfer(false, kRaVerdictLo)).rdata, 4);
    check(verdict == kNotRun || verdict == static_cast<uint32_t>(a.verdict), "verdict %u at %llu", verdict, at);
    check(!valid || verdict == static_cast<uint32_t>(a.verdict), "verdict %u at %llu with RA_STATUS.valid read 1",
          verdict, at);
    check(!verdict_seen || verdict != kNotRun, "verdict \"not run\" again at %llu", at);
    verdict_seen |= verdict != kNotRun;

    const ApbBfm::Transfer capture = run.probe(k, apb_transfer(true, kChainCtrl, kCapture));
    check(!capture.slverr, "CAPTURE at %llu refused", at);
    wait_chain_idle(*h);
    const RepairWord word = chain_shift(*h, 4);
    check(word == (valid ? a.word : RepairWord{}), "CAPTURE at %llu took the %s word, RA_STATUS.valid read %d", at,
          word == a.word ? "merged" : "applied", valid);

    if (k <= valid_from + 1) {
      h->fuse().clear();
      const ApbBfm::Transfer program = run.probe(k, apb_transfer(true, kFuseCmd, kCmdProgram));
      // PROGRAM is judged against RA_STATUS.valid of the cycle before the one
      // in which it is performed (Register access)
      const bool valid_before = k > valid_from;
      check(program.slverr == !valid_before, "PROGRAM at %llu %s, RA_STATUS.valid read %d, the cycle before %d", at,
            program.slverr ? "refused" : "accepted", valid, valid_before);
      wait_fuse_idle(*h);
      h->fuse().clear();
    }
  }
}

// ABORT AROUND THE SEAL

// The write-then-read run of instance 3 with its stuck cell, ABORT aimed at each edge
// from six before the first STATUS read with busy 0 to one after it. That read is
// performed in the done cycle e + 2, where e is the cycle in which the group drains.
// An ABORT aimed at the same edge is performed in that cycle too and accepted one
// cycle later, so the ABORT of three edges earlier is accepted in e. One accepted
// before e leaves the analysis unsealed, so its verdict reads "not run". One
// accepted from e on lets it seal, and the run still ends aborted with
// RA_STATUS.valid at 0 and the verdict readable. An ABORT performed in the done
// cycle has no effect.
void test_abort_meets_seal() {
  constexpr int kInst = 3;
  auto h = make_harness(3116, case_bound(0));
  RunSweep run(*h, 0);
  const Analysis a = analyze(*h, run.config, kInst, RepairWord{});
  const uint32_t want_verdict = static_cast<uint32_t>(a.verdict);
  check(a.verdict == RaVerdict::kRepairable || a.verdict == RaVerdict::kUnrepairable, "model verdict %s",
        ra_verdict_name(a.verdict));
  const uint64_t search = ra_shape_of(h->shape(kInst)).search_bound();

  // Edge of the done cycle, the first at which STATUS reads busy 0
  uint64_t end_k = 0;
  for (uint64_t k = run.done_at - 8; k <= run.done_at + 6 && end_k == 0; ++k) {
    if (!(run.probe(k, apb_transfer(false, kStatus)).rdata & kStBusy)) end_k = k;
  }
  check(end_k != 0, "STATUS did not read busy 0 within 6 edges of o_done");
  if (end_k == 0) return;
  const uint64_t first_sealing = end_k - 3;  // ABORT accepted in e

  // u unsealed, s sealed and aborted, n no effect, x anything else
  std::string trail;
  for (uint64_t k = end_k - 6; k <= end_k + 1; ++k) {
    const unsigned long long at = k;
    const ApbBfm::Transfer abort = run.probe(k, apb_transfer(true, kCtrl, kAbort));
    h->clock(search + 16);
    const uint32_t status = read_ok(*h, Master::kApb, kStatus);
    const uint32_t ra_status = read_ok(*h, Master::kApb, kRaStatus);
    const uint32_t verdict = verdict_of(read_ok(*h, Master::kApb, kRaVerdictLo), kInst);
    const uint32_t ending = status & (kStDone | kStAborted | kStError | kStBusy);
    char seen = 'x';
    if (ending == (kStDone | kStAborted) && ra_status == 0 && verdict == kNotRun) seen = 'u';
    if (ending == (kStDone | kStAborted) && ra_status == 0 && verdict == want_verdict) seen = 's';
    if (ending == kStDone && (ra_status & kRaValid) && verdict == want_verdict) seen = 'n';
    trail += seen;
    const char expected = k < first_sealing ? 'u' : (k < end_k ? 's' : 'n');
    check(!abort.slverr && seen == expected,
          "ABORT at %llu, accepted in e %+lld: STATUS 0x%08x RA_STATUS 0x%x verdict %u, expected %s", at,
          diff(k, first_sealing), status, ra_status, verdict,
          expected == 'u' ? "aborted and not run" : (expected == 's' ? "aborted and the verdict" : "no effect"));
  }
  note("ABORT from %llu to %llu, done read from %llu (u unsealed, s sealed and aborted, n no effect): %s",
       static_cast<unsigned long long>(end_k - 6), static_cast<unsigned long long>(end_k + 1),
       static_cast<unsigned long long>(end_k), trail.c_str());
}

// START AND FUSE COMMANDS WHILE A HAND-OVER STEP OUTLASTS DONE

// A repair-and-retest run of instance 6 with two stuck cells, aborted at each edge of
// the hand-over. For the first ABORT edges that reach the capture or the update,
// START and a fuse READ aimed at the edges after the ABORT are refused exactly while
// STATUS.busy or CHAIN_STATUS.busy reads 1, also after done where a step outlasts it.
void test_retest_step_after_done() {
  constexpr int kInst = 6;
  auto h = make_harness(3114, case_bound(0));
  auto trace = add_trace(*h);
  const ApbTimer apb(*h);
  const InstShape& shape = h->shape(kInst);
  h->mem(kInst).add_fault(saf(shape.pack(0, 5, 0), 3));
  h->mem(kInst).add_fault(saf(shape.pack(1, 20, 2), 30));
  const RunConfig config = make_config(*h, kSrcUcode | kModeRetest, 1u << kInst, write_read());
  load_program(*h, config);
  write_ok(*h, Master::kApb, kInstSel, config.inst_sel);
  write_ok(*h, Master::kApb, kMode, config.mode);
  const RunConfig pass = make_config(*h, kSrcUcode, 1u << kInst, write_read());
  const uint64_t bound = 8 * run_bound(predict(*h, pass)) + ra_shape_of(shape).search_bound() + 200;

  // Back to no repair: a zero word REPLACEd into the instance and applied, or i_por_n
  // where the chain content is not valid
  auto restore = [&] {
    if (h->mem_port(kInst).repair == RepairWord{}) return;
    if (read_ok(*h, Master::kApb, kChainStatus) & kChainValid) {
      chain_replace(*h, kInst, RepairWord{});
      chain_run(*h, kChainUpdate, "UPDATE of the zero word");
      h->clock(8);
    }
    if (h->mem_port(kInst).repair == RepairWord{}) return;
    h->set_por_n(false);
    h->clock(4);
    h->set_por_n(true);
    h->clock(4);
    h->wait_repair_load();
    write_ok(*h, Master::kApb, kInstSel, config.inst_sel);
    write_ok(*h, Master::kApb, kMode, config.mode);
  };
  auto start = [&] {
    arm(*h, case_bound(bound));
    restore();
    const ApbBfm::Transfer t = apb.now(*h, apb_transfer(true, kCtrl, kStart));
    check(!t.slverr, "START refused");
    return t.end_cycle;
  };

  // Reference: the repair is applied at this edge from the START
  const size_t changes = trace->repair_changes.size();
  const uint64_t s = start();
  check(wait_run_end(*h, bound), "reference run did not end");
  check(trace->repair_changes.size() == changes + 1, "reference run changed o_mem_repair %zu times",
        trace->repair_changes.size() - changes);
  const uint64_t update_at = trace->repair_changes.size() > changes ? trace->repair_changes[changes] - s : 0;
  note("repair applied %llu edges after the START", static_cast<unsigned long long>(update_at));

  // ABORT at each edge up to the update. Where it falls after the capture was given,
  // a step may still run when done rises.
  std::vector<uint64_t> stepped;
  std::string trail;
  for (uint64_t j = update_at - 8; j <= update_at + 1; ++j) {
    const uint64_t s_abort = start();
    const size_t before = trace->repair_changes.size();
    apb.at(*h, s_abort + j, apb_transfer(true, kCtrl, kAbort));
    check(wait_run_end(*h, bound), "run aborted at %llu did not end", static_cast<unsigned long long>(j));
    wait_chain_idle(*h);
    const bool applied = trace->repair_changes.size() > before;
    const bool captured = read_ok(*h, Master::kApb, kChainStatus) & kChainCaptured;
    if (applied || captured) stepped.push_back(j);
    trail += applied ? 'u' : (captured ? 'c' : '-');
  }
  note("hand-over steps reached by ABORT edge from %llu (c captured, u applied): %s",
       static_cast<unsigned long long>(update_at - 8), trail.c_str());
  check(!stepped.empty(), "no ABORT fell inside the capture or update");
  if (stepped.size() > 4) stepped.resize(4);

  // Request aimed at ABORT + k, after START + j
  auto aborted_with = [&](uint64_t j, uint64_t k, const ApbBfm::Transfer& item) {
    const uint64_t s_run = start();
    ApbBfm::Transfer t;
    if (k == apb.back_to_back) {
      t = apb.pair_at(*h, s_run + j, apb_transfer(true, kCtrl, kAbort), item).second;
    } else {
      const uint64_t abort = apb.at(*h, s_run + j, apb_transfer(true, kCtrl, kAbort)).end_cycle;
      t = apb.at(*h, abort + k, item);
    }
    check(t.waits == apb.waits, "request %llu edges after the ABORT off its edge", static_cast<unsigned long long>(k));
    wait_run_end(*h, bound);
    abort_run(*h);
    wait_chain_idle(*h);
    wait_fuse_idle(*h);
    return t;
  };

  int refusals_after_done = 0;
  for (const uint64_t j : stepped) {
    for (uint64_t k = apb.back_to_back; k <= apb.back_to_back + 5; ++k) {
      const unsigned long long at = j;
      const unsigned long long after = k;
      const bool run_busy = aborted_with(j, k, apb_transfer(false, kStatus)).rdata & kStBusy;
      const bool chain_busy = aborted_with(j, k, apb_transfer(false, kChainStatus)).rdata & kChainBusy;
      const ApbBfm::Transfer start_request = aborted_with(j, k, apb_transfer(true, kCtrl, kStart));
      const ApbBfm::Transfer fuse_request = aborted_with(j, k, apb_transfer(true, kFuseCmd, kCmdRead));
      check(start_request.slverr == (run_busy || chain_busy),
            "ABORT at %llu, START %llu edges later %s, STATUS.busy %d CHAIN_STATUS.busy %d", at, after,
            start_request.slverr ? "refused" : "accepted", run_busy, chain_busy);
      check(fuse_request.slverr == (run_busy || chain_busy),
            "ABORT at %llu, fuse READ %llu edges later %s, STATUS.busy %d CHAIN_STATUS.busy %d", at, after,
            fuse_request.slverr ? "refused" : "accepted", run_busy, chain_busy);
      if (!run_busy && chain_busy) ++refusals_after_done;
    }
  }
  note("%d request edges fell after done while a hand-over step still ran", refusals_after_done);
}

// WRITES AND READS WHILE BUSY

// During a run: the writes that a busy run lets through are performed and
// change nothing in the test, the run-changing ones are refused and leave their
// registers and the microcode store alone, and RUN_CYCLES is live.
void test_writes_while_busy() {
  auto h = make_harness(3115, case_bound(0));
  const ApbTimer apb(*h);
  const uint32_t sel = (1u << 3) | (1u << 6);
  h->mem(3).add_fault(saf(17, 3));
  h->mem(6).add_fault(saf(200, 7));
  const RunConfig config = make_config(*h, kSrcUcode, sel, write_read());
  load_program(*h, config);
  const RunOutcome want = predict(*h, config);
  arm(*h, case_bound(4 * run_bound(want)));
  const RunResult clean = h->run(spec_of(config));
  compare_fail_counts(*h, clean, want, "clean run");

  // The window flag set, the store pointer at entry 0 with 0 in UCODE_LO, so a
  // UCODE_HI write that got through would put END at entry 0
  chain_shift(*h, 6);
  write_ok(*h, Master::kApb, kUcodeAddr, 0);
  write_ok(*h, Master::kApb, kUcodeLo, 0);
  check(read_ok(*h, Master::kApb, kChainStatus) & kChainWindow, "window flag not set by the SHIFT");

  arm(*h, case_bound(4 * run_bound(want)));
  write_ok(*h, Master::kApb, kCtrl, kStart);
  h->clock(20);
  struct Write {
    uint32_t addr;
    uint32_t data;
  };
  const Write performed[] = {{kIrqEn, 0x6},         {kIrqStatus, 0xF},    {kChainInst, 2},     {kChainWord, 0x11},
                             {kChainWord + 1, 0x22}, {kChainWord + 2, 0x33}, {kFuseSense, 5},    {kFusePulse, 7},
                             {kFuseRetry, 0x0102},  {kFuseAddr, 0x21}};
  for (const Write& w : performed) {
    const RegResult result = h->reg(Master::kApb, true, w.addr, w.data);
    check(result.ok(), "write of 0x%x to 0x%03x refused while busy", w.data, w.addr);
    if (w.addr != kIrqStatus) {
      const uint32_t value = read_ok(*h, Master::kApb, w.addr);
      check(value == w.data, "0x%03x reads 0x%x after a write of 0x%x while busy", w.addr, value, w.data);
    }
  }
  check(!(read_ok(*h, Master::kApb, kChainStatus) & kChainWindow), "CHAIN_INST write while busy left the window flag");
  const Write refused_writes[] = {{kMode, kSrcSet},  {kInstSel, 1},     {kToggleBudget, 1}, {kStepBudget, 1},
                                  {kUcodeAddr, 9},   {kUcodeLo, 0x77},  {kUcodeHi, 0},      {kByteMask, 1},
                                  {kRomSel, 0},      {kMisrPoly, 1},    {kRomExp, 1}};
  for (const Write& w : refused_writes) {
    const uint32_t before = read_ok(*h, Master::kApb, w.addr);
    expect_write_refused(*h, Master::kApb, w.addr, w.data, "(while busy)");
    check(read_ok(*h, Master::kApb, w.addr) == before, "0x%03x changed by a refused write", w.addr);
  }
  expect_write_refused(*h, Master::kApb, kCtrl, kStart, "(START while busy)");
  expect_write_refused(*h, Master::kApb, kChainCtrl, kCapture, "(CAPTURE while busy)");
  expect_write_refused(*h, Master::kApb, kFuseCmd, kCmdRead, "(READ while busy)");

  // Live counters: RUN_CYCLES moves by exactly the edges between two reads
  const auto [first, second] = apb.pair(*h, apb_transfer(false, kRunCycles), apb_transfer(false, kRunCycles));
  check(second.rdata - first.rdata == second.end_cycle - first.end_cycle,
        "RUN_CYCLES read %u then %u, %lld edges apart", first.rdata, second.rdata,
        diff(second.end_cycle, first.end_cycle));
  uint32_t last_steps = 0;
  uint32_t last_count = 0;
  while (h->busy()) {
    const uint32_t steps = read_ok(*h, Master::kApb, kSteps);
    const uint32_t count = read_ok(*h, Master::kApb, kFailCount + 6);
    const uint32_t pc = read_ok(*h, Master::kApb, kPc);
    check(steps >= last_steps && count >= last_count && count <= clean.fail_count[6] && (pc & 0x3F) < 3,
          "live STEPS %u FAIL_COUNT[6] %u PC 0x%x", steps, count, pc);
    last_steps = steps;
    last_count = count;
    h->clock(50);
  }
  check(wait_run_end(*h, 4 * run_bound(want)), "run did not end");
  const RunResult result = h->collect();
  check(result.run_cycles == clean.run_cycles && (result.status & kStRunBits) == (clean.status & kStRunBits) &&
            result.steps == clean.steps,
        "run with writes while busy: RUN_CYCLES %u STATUS 0x%08x STEPS %u, clean %u 0x%08x %u", result.run_cycles,
        result.status, result.steps, clean.run_cycles, clean.status, clean.steps);
  compare_fail_counts(*h, result, want, "run with writes while busy");

  // The store is unchanged, and the fuse timing written while busy applies to READ
  write_ok(*h, Master::kApb, kUcodeAddr, 3);
  const RunResult again = h->run(spec_of(config));
  compare_fail_counts(*h, again, want, "run after the refused UCODE_HI write");
  h->fuse().sense_cycles = 5;
  h->fuse().array[0x21] = 0x2A5A5A5A5ull;
  write_ok(*h, Master::kApb, kFuseCmd, kCmdRead);
  wait_fuse_idle(*h);
  check(read_ok(*h, Master::kApb, kFuseRdata) == 0xA5A5A5A5u, "READ of word 0x21 with the sense length written while busy");
}

}  // namespace

// SUITE

int main(int argc, char** argv) {
  Arguments arguments(argc, argv);
  const std::vector<Case> cases = {
      {"arbiter_same_cycle", test_arbiter_same_cycle},
      {"apb_meets_reset", test_apb_meets_reset},
      {"tap_meets_core_reset", test_tap_meets_core_reset},
      {"tap_reset_meets_request", test_tap_reset_meets_request},
      {"capture_timing", test_capture_timing},
      {"run_end_meets_requests", test_run_end_meets_requests},
      {"start_meets_group_formation", test_start_meets_group_formation},
      {"abort_meets_error", test_abort_meets_error},
      {"log_read_meets_push", test_log_read_meets_push},
      {"resume_meets_log_read", test_resume_meets_log_read},
      {"chain_meets_shift", test_chain_meets_shift},
      {"start_meets_fuse_end", test_start_meets_fuse_end},
      {"capture_meets_analysis", test_capture_meets_analysis},
      {"abort_meets_seal", test_abort_meets_seal},
      {"retest_step_after_done", test_retest_step_after_done},
      {"writes_while_busy", test_writes_while_busy},
  };
  CaseHooks hooks;
  hooks.before = [] { harness_assertions = 0; };
  hooks.after = [] {
    check(harness_assertions == 0, "%llu assertion errors", static_cast<unsigned long long>(harness_assertions));
  };
  return run_selected(arguments.names(), cases, {}, hooks);
}

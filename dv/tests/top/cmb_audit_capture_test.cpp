#include <algorithm>
#include <array>
#include <cstdio>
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

constexpr uint32_t kRunBits = kStBusy | kStDone | kStFail | kStError | kStAborted | kStStopped;

// LOG ACCESS
LogWords read_raw(Harness& h, uint32_t record, Master via = Master::kApb) {
  LogWords words{};
  for (uint32_t w = 0; w < kLogRecordWords; ++w) {
    words[w] = read_ok(h, via, kLogRec + kLogRecordWords * record + w);
  }
  return words;
}

bool all_zero(const LogWords& words) {
  return std::all_of(words.begin(), words.end(), [](uint32_t word) { return word == 0; });
}

// PROGRAMS AND MODEL
void prepare_irq(Harness& h) {
  write_ok(h, kIrqEn, kIrqDone | kIrqStopped);
  write_ok(h, kIrqStatus, 0xF);
}

// HOST RUN
// Starts the run and, at every stop, checks STATUS and LOG_COUNT, reads every word of
// the held records and of the first record past them, and resumes. At done it reads
// the result registers and the log the same way.
struct HostRun {
  bool timeout = false;
  bool start_refused = false;
  uint32_t stops = 0;
  std::vector<LogWords> stop_records;
  RunResult result;
  uint32_t log_count = 0;
  uint32_t log_overflow = 0;
  uint32_t log_total = 0;
  std::vector<LogWords> held;
};

void read_log(Harness& h, HostRun& run, Master via = Master::kApb) {
  run.log_count = read_ok(h, via, kLogCount);
  run.log_overflow = read_ok(h, via, kLogOverflow);
  run.log_total = read_ok(h, via, kLogTotal);
  run.held.clear();
  for (uint32_t r = 0; r < run.log_count && r < kLogRecords; ++r) run.held.push_back(read_raw(h, r, via));
  if (run.log_count < kLogRecords) {
    check(all_zero(read_raw(h, run.log_count, via)), "record %u past LOG_COUNT does not read 0",
          run.log_count);
  }
}

HostRun host_run(Harness& h, const RunConfig& config, const RunOutcome& want) {
  HostRun run;
  prepare_irq(h);
  run.start_refused = h.start(spec_of(config));
  const bool stopping = stop_mode(config.mode);
  const uint32_t n = stop_records(config.mode);
  const uint64_t limit = h.cycle() + want.slots + want.pause_cycles + 200000 + 60000ull * want.log.stops;
  for (;;) {
    if (!h.run_until([&] { return h.irq(); }, limit > h.cycle() ? limit - h.cycle() : 1)) {
      run.timeout = true;
      check(false, "no done or stop within the limit after %u stops", run.stops);
      break;
    }
    if (h.done() && !h.busy()) break;
    if (!stopping || run.stops > want.log.stops + 2) {
      check(false, "o_irq without done or an expected stop after %u stops", run.stops);
      run.timeout = true;
      break;
    }
    const uint32_t status = read_ok(h, kStatus);
    check((status & kRunBits) == (kStStopped | kStBusy),
          "STATUS 0x%08x at stop %u, expected stopped and busy", status, run.stops);
    const uint32_t count = read_ok(h, kLogCount);
    check(count == n, "LOG_COUNT %u at stop %u, expected %u", count, run.stops, n);
    for (uint32_t r = 0; r < count && r < kLogRecords; ++r) run.stop_records.push_back(read_raw(h, r));
    if (count < kLogRecords) {
      check(all_zero(read_raw(h, count)), "record %u past LOG_COUNT does not read 0 at stop %u", count,
            run.stops);
    }
    write_ok(h, kIrqStatus, kIrqStopped);
    check(h.resume(Master::kApb).ok(), "RESUME at stop %u refused", run.stops);
    ++run.stops;
    if (current->failures > 20) {
      run.timeout = true;
      break;
    }
  }
  if (run.timeout && h.busy()) {
    h.reg_write(kCtrl, kAbort);
    h.run_until([&] { return !h.busy(); }, 20000);
  }
  run.result = h.collect();
  run.result.timeout = run.timeout;
  run.result.start_refused = run.start_refused;
  read_log(h, run);
  return run;
}

// COMPARISONS
// Records are compared word for word, so reserved bits and failing bits above the
// instance width must read 0 as well.
bool compare_raw(const std::vector<LogWords>& seen, const std::vector<FailRecord>& want, size_t offset,
                 const char* label) {
  const size_t common = std::min(seen.size(), want.size());
  for (size_t k = 0; k < common; ++k) {
    const LogWords expected = want[k].words();
    if (seen[k] == expected) continue;
    int word = 0;
    while (word < 7 && seen[k][word] == expected[word]) ++word;
    check(false, "%s: record %zu word %d reads 0x%08x, model 0x%08x", label, offset + k, word, seen[k][word],
          expected[word]);
    note("  seen  %s", FailRecord::from_words(seen[k]).text().c_str());
    note("  model %s", want[k].text().c_str());
    return false;
  }
  if (seen.size() != want.size()) {
    check(false, "%s: %zu records, model %zu", label, seen.size(), want.size());
    return false;
  }
  return true;
}

void compare_run(Harness& h, const HostRun& run, const RunOutcome& want, uint32_t mode, const char* label) {
  check(!run.timeout && !run.start_refused, "%s: START refused or no done", label);
  for (int i = 0; i < h.num_inst(); ++i) {
    const bool read = i < static_cast<int>(run.result.fail_count.size());
    const uint32_t count = read ? run.result.fail_count[i] : ~0u;
    check(count == want.fail_count[i], "%s: FAIL_COUNT[%d] %u, model %u", label, i, count,
          want.fail_count[i]);
  }
  check(run.result.inst_fail == want.inst_fail, "%s: INST_FAIL 0x%08x, model 0x%08x", label,
        run.result.inst_fail, want.inst_fail);
  const uint32_t expected = kStDone | (want.inst_fail ? kStFail : 0) | (want.err_code ? kStError : 0);
  check((run.result.status & kRunBits) == expected && run.result.err_code == want.err_code,
        "%s: STATUS 0x%08x, expected run bits 0x%02x and error code %u", label, run.result.status, expected,
        want.err_code);
  if (stop_mode(mode)) {
    check(run.stops == want.log.stops, "%s: %u stops, model %u", label, run.stops, want.log.stops);
    std::vector<LogWords> all = run.stop_records;
    all.insert(all.end(), run.held.begin(), run.held.end());
    compare_raw(all, want.fails, 0, label);
  }
  check(run.log_count == want.log.log_count && run.log_overflow == want.log.log_overflow &&
            run.log_total == want.log.log_total,
        "%s: LOG_COUNT %u LOG_OVERFLOW %u LOG_TOTAL %u, model %u %u %u", label, run.log_count,
        run.log_overflow, run.log_total, want.log.log_count, want.log.log_overflow, want.log.log_total);
  compare_raw(run.held, want.log.held, 0, label);
  check(sum_of(run.result.fail_count) == run.log_total + run.log_overflow,
        "%s: sum of FAIL_COUNT %u, LOG_TOTAL %u + LOG_OVERFLOW %u", label, sum_of(run.result.fail_count),
        run.log_total, run.log_overflow);
}

HostRun run_compared(Harness& h, const RunConfig& config, const char* label, RunOutcome* outcome = nullptr) {
  load_program(h, config);
  const RunOutcome want = predict(h, config);
  const HostRun run = host_run(h, config, want);
  compare_run(h, run, want, config.mode, label);
  if (outcome) *outcome = want;
  return run;
}

// PROBE CASES

// Stops and overflow across groups. The toggle budget of 4 splits instances 2, 3, 4
// and 6 into {2, 3}, {4} and {6}. The last read of the first group fails, the first
// read of the second group fails, and the third group overflows the log.
void test_groups_stop_replay() {
  auto h = make_harness(2001, 4000000);
  const uint32_t sel = (1u << 2) | (1u << 3) | (1u << 4) | (1u << 6);
  h->mem(3).add_fault(saf(5, 1));
  h->mem(3).add_fault(saf(511, 2));
  h->mem(2).add_fault(saf(1023, 3));
  h->mem(4).add_fault(saf(0, 4));
  h->mem(4).add_fault(saf(639, 5));
  for (uint32_t word = 0; word < 12; ++word) h->mem(6).add_fault(saf(word, word % 8));

  for (const int stop_n : {-1, 0, 1, 2, 15}) {
    const uint32_t mode = kSrcUcode | (stop_n >= 0 ? stop_bits(static_cast<uint32_t>(stop_n)) : 0);
    const RunConfig config = make_config(*h, mode, sel, write_read(), 4);
    char label[48];
    std::snprintf(label, sizeof label, stop_n < 0 ? "count mode" : "stop_n %d", stop_n);
    RunOutcome want;
    const HostRun run = run_compared(*h, config, label, &want);
    check(want.groups == std::vector<uint32_t>{0x0C, 0x10, 0x40} && want.fails.size() == 17,
          "%s: model groups or fail count not as the case needs (%zu fails)", label, want.fails.size());
    const uint32_t group = read_ok(*h, kGroup);
    check(group == 0x40, "%s: GROUP 0x%02x after the run, expected the last group 0x40", label, group);
    note("%s: %u stops, RUN_CYCLES %u", label, run.stops, run.result.run_cycles);
  }

  // Built-in set, so the tags of every algorithm cross the stops, in groups {3} and {6}
  for (const uint32_t i : {3u, 6u}) {
    h->mem(i).clear_faults();
    h->mem(i).add_fault(saf(17, 2));
    h->mem(i).add_fault(saf(200, 6, false));
  }
  RunOutcome want;
  const HostRun run = run_compared(*h, make_config(*h, stop_bits(15), (1u << 3) | (1u << 6), {}, 4),
                                   "built-in set, stop_n 15", &want);
  check(want.groups == std::vector<uint32_t>{0x08, 0x40}, "model groups not {3} and {6}");
  note("built-in set: %zu fails, %u stops, RUN_CYCLES %u", want.fails.size(), run.stops,
       run.result.run_cycles);
}

// Core reset while the records of a stop are still on their way, at several offsets
// after the failing read. The log is back at reset values and the next run equals
// the first run, in records and RUN_CYCLES.
void test_reset_in_flight() {
  auto h = make_harness(2008, 4000000);
  const uint32_t sel = (1u << 2) | (1u << 3) | (1u << 6);
  for (const uint32_t i : {2u, 3u, 6u}) {
    h->mem(i).add_fault(saf(10, 1));
    h->mem(i).add_fault(saf(11, 2));
  }
  const RunConfig config = make_config(*h, kSrcUcode | stop_bits(1), sel, write_read());
  const HostRun reference = run_compared(*h, config, "first run");

  uint64_t read_cycle = 0;
  h->add_monitor([&read_cycle](Harness& harness) {
    const MemPort& port = harness.mem_port(2);
    if (read_cycle == 0 && port.test_mode && port.ce && !port.we && port.addr == 10) {
      read_cycle = harness.cycle();
    }
  });
  for (const uint32_t offset : {1u, 3u, 5u, 8u, 11u, 14u, 20u}) {
    prepare_irq(*h);
    read_cycle = 0;
    check(!h->start(spec_of(config)), "offset %u: START refused", offset);
    check(h->run_until([&] { return read_cycle != 0 && h->cycle() >= read_cycle + offset; }, 100000),
          "offset %u: failing read not seen", offset);
    h->set_rst_n(false);
    h->clock(4);
    h->set_rst_n(true);
    h->clock(4);
    check(!h->busy(), "offset %u: busy after the core reset", offset);
    HostRun after;
    read_log(*h, after);
    const uint32_t status = read_ok(*h, kStatus);
    check(after.log_count == 0 && after.log_total == 0 && after.log_overflow == 0 && (status & kRunBits) == 0,
          "offset %u: after reset LOG_COUNT %u LOG_TOTAL %u LOG_OVERFLOW %u STATUS 0x%08x", offset,
          after.log_count, after.log_total, after.log_overflow, status);
    const HostRun again = run_compared(*h, config, "run after reset");
    check(again.result.run_cycles == reference.result.run_cycles, "offset %u: RUN_CYCLES %u, first run %u",
          offset, again.result.run_cycles, reference.result.run_cycles);
  }
}

// Records 0 to LOG_COUNT - 1 are valid. The host reads LOG_COUNT and right behind it
// the record that LOG_COUNT last showed as the next one, over and over while records
// are pushed. A record read after a LOG_COUNT read that covers it must be complete,
// and any record read must be 0 or its final value.
void test_log_read_race() {
  auto h = make_harness(2002, 6000000);
  const uint32_t sel = (1u << 2) | (1u << 3) | (1u << 6);
  for (uint32_t k = 0; k < 8; ++k) {
    const uint32_t word = 16 + 29 * k;
    h->mem(2).add_fault(saf(word, 1));
    if (k % 2 == 0) h->mem(3).add_fault(saf(word, 2));
    if (k % 3 == 0) h->mem(6).add_fault(saf(word, 3));
  }
  for (uint32_t j = 0; j < 10; ++j) h->mem(2).add_fault(saf(300 + 23 * j, 4 + j % 8));

  for (const bool stopping : {false, true}) {
    const char* label = stopping ? "stop_n 15" : "count mode";
    const RunConfig config = make_config(*h, kSrcUcode | (stopping ? stop_bits(15) : 0), sel, write_read());
    load_program(*h, config);
    const RunOutcome want = predict(*h, config);
    check(want.fails.size() == 25, "%s: model has %zu fails, the case needs 25", label, want.fails.size());
    prepare_irq(*h);
    check(!h->start(spec_of(config)), "%s: START refused", label);
    h->clock(4);

    size_t offset = 0;  // index in the fail list of record 0
    uint32_t known = 0;
    uint32_t polls = 0;
    uint32_t covered_reads = 0;
    uint32_t stops = 0;
    int reported = 0;
    auto expected_word = [&](uint32_t record, uint32_t w) -> int64_t {
      const size_t index = offset + record;
      return index < want.fails.size() ? int64_t(want.fails[index].words()[w]) : -1;
    };
    while (!(h->done() && !h->busy()) && polls < 4000) {
      ++polls;
      if (h->irq()) {
        // Stop with 16 records
        check(stopping && read_ok(*h, kLogCount) == 16, "%s: o_irq before done, not a stop of 16", label);
        std::vector<LogWords> records;
        for (uint32_t r = 0; r < 16; ++r) records.push_back(read_raw(*h, r));
        compare_raw(records,
                    std::vector<FailRecord>(want.fails.begin() + offset,
                                            want.fails.begin() + std::min(offset + 16, want.fails.size())),
                    offset, label);
        write_ok(*h, kIrqStatus, kIrqStopped);
        check(h->resume(Master::kApb).ok(), "%s: RESUME refused", label);
        offset += 16;
        known = 0;
        ++stops;
        continue;
      }
      const uint32_t record = std::min<uint32_t>(known, 15);
      const size_t count_index = h->apb().post(apb_transfer(false, kLogCount));
      const size_t word0_index = h->apb().post(apb_transfer(false, kLogRec + 8 * record));
      const size_t word3_index = h->apb().post(apb_transfer(false, kLogRec + 8 * record + 3));
      h->apb().wait_idle();
      const ApbBfm::Transfer count = h->apb().results()[count_index];
      const ApbBfm::Transfer word0 = h->apb().results()[word0_index];
      const ApbBfm::Transfer word3 = h->apb().results()[word3_index];
      if (count.slverr || word0.slverr || word3.slverr) {
        check(false, "%s: log read refused during the run", label);
        break;
      }
      check(count.rdata >= known && count.rdata <= 16, "%s: LOG_COUNT %u after %u", label, count.rdata,
            known);
      const int64_t want0 = expected_word(record, 0);
      const int64_t want3 = expected_word(record, 3);
      if (count.rdata > record) {
        ++covered_reads;
        if ((int64_t(word0.rdata) != want0 || int64_t(word3.rdata) != want3) && reported++ < 4) {
          check(false,
                "%s: LOG_COUNT %u at cycle %llu, then record %u words 0 and 3 read 0x%08x 0x%08x at cycles "
                "%llu and %llu, model 0x%08llx 0x%08llx",
                label, count.rdata, static_cast<unsigned long long>(count.end_cycle), record, word0.rdata,
                word3.rdata, static_cast<unsigned long long>(word0.end_cycle),
                static_cast<unsigned long long>(word3.end_cycle), static_cast<long long>(want0),
                static_cast<long long>(want3));
        }
      } else {
        const bool word0_ok = word0.rdata == 0 || int64_t(word0.rdata) == want0;
        const bool word3_ok = word3.rdata == 0 || int64_t(word3.rdata) == want3;
        if ((!word0_ok || !word3_ok) && reported++ < 4) {
          check(false, "%s: record %u not yet counted reads 0x%08x 0x%08x, neither 0 nor the model's", label,
                record, word0.rdata, word3.rdata);
        }
      }
      known = count.rdata;
    }
    check(wait_run_end(*h, 200000), "%s: run did not end", label);
    HostRun run;
    run.stops = stops;
    run.result = h->collect();
    read_log(*h, run);
    if (stopping) {
      // Records of the stop were compared above, the held records follow them
      check(stops == want.log.stops, "%s: %u stops, model %u", label, stops, want.log.stops);
      compare_raw(run.held, want.log.held, offset, label);
      check(run.log_count == want.log.log_count && run.log_total == want.log.log_total &&
                run.log_overflow == 0,
            "%s: LOG_COUNT %u LOG_TOTAL %u LOG_OVERFLOW %u at done", label, run.log_count, run.log_total,
            run.log_overflow);
    } else {
      compare_run(*h, run, want, config.mode, label);
    }
    note("%s: %u polls, %u record reads after a LOG_COUNT that covered them", label, polls, covered_reads);
  }
}

// A MODE write between runs while the log holds 16 records from a count-mode run.
// The collector takes stop_en and stop_n at the pass start, so nothing may stop.
void test_mode_write_idle() {
  auto h = make_harness(2003, 3000000);
  const uint32_t sel = 1u << 3;
  for (uint32_t word = 0; word < 20; ++word) h->mem(3).add_fault(saf(word, word % 8));
  run_compared(*h, make_config(*h, kSrcUcode, sel, write_read()), "count mode");
  prepare_irq(*h);
  for (const uint32_t stop_n : {15u, 0u}) {
    write_ok(*h, kMode, kSrcUcode | stop_bits(stop_n));
    h->clock(200);
    const uint32_t status = read_ok(*h, kStatus);
    const uint32_t irq_status = read_ok(*h, kIrqStatus);
    check((status & (kStStopped | kStBusy)) == 0 && irq_status == 0 && !h->irq(),
          "stop_n %u written while idle: STATUS 0x%08x IRQ_STATUS 0x%x o_irq %d", stop_n, status, irq_status,
          h->irq());
    check(read_ok(*h, kLogCount) == 16, "stop_n %u written while idle: LOG_COUNT changed", stop_n);
    check(write_refused(*h, kCtrl, kResume), "stop_n %u written while idle: RESUME not refused", stop_n);
  }
  run_compared(*h, make_config(*h, kSrcUcode | stop_bits(15), sel, write_read()), "stop_n 15 afterwards");
}

// An error ends the slot stream while fails of the last element are still on their
// way. In stop mode the run must still stop for them, and then end with the error.
void test_error_end_stop() {
  auto h = make_harness(2004, 4000000);
  const uint32_t sel = (1u << 3) | (1u << 6);
  const std::vector<uint64_t> illegal = {element(false, false, kLinear, 0, {kW0}),
                                         element(false, false, kLinear, 0, {kR0}), illegal_opcode()};
  for (uint32_t word = 508; word < 512; ++word) h->mem(3).add_fault(saf(word, word % 8));
  h->mem(6).add_fault(saf(255, 1));

  RunOutcome want;
  run_compared(*h, make_config(*h, kSrcUcode | stop_bits(0), sel, illegal), "illegal opcode, stop_n 0",
               &want);
  check(want.err_code == 1 && want.fails.size() == 5, "model: error %u with %zu fails", want.err_code,
        want.fails.size());

  run_compared(*h, make_config(*h, kSrcUcode | stop_bits(2), sel, illegal), "illegal opcode, stop_n 2",
               &want);

  for (uint32_t word = 490; word < 508; ++word) h->mem(3).add_fault(saf(word, word % 8));
  run_compared(*h, make_config(*h, kSrcUcode, sel, illegal), "illegal opcode, count mode", &want);
  check(want.fails.size() == 23 && want.err_code == 1, "model: error %u with %zu fails", want.err_code,
        want.fails.size());

  // Instruction 3 of a budget of 2 is the END after the read element
  RunConfig budget = make_config(*h, kSrcUcode | stop_bits(1), sel, write_read());
  budget.step_budget = 2;
  run_compared(*h, budget, "step budget, stop_n 1", &want);
  check(want.err_code == 5, "model: error %u, expected the step budget", want.err_code);
  h->clock(500);
  note("after the step budget error: RA_STATUS 0x%x, RA_VERDICT_LO 0x%08x", read_ok(*h, kRaStatus),
       read_ok(*h, kRaVerdictLo));
}

// ABORT and RESUME back to back at a stop, in both orders
void test_abort_resume_back_to_back() {
  auto h = make_harness(2005, 3000000);
  const uint32_t sel = (1u << 3) | (1u << 6);
  for (const uint32_t word : {10u, 20u, 30u, 40u}) h->mem(3).add_fault(saf(word, 1));
  for (const uint32_t word : {10u, 50u}) h->mem(6).add_fault(saf(word, 2));
  const RunConfig config = make_config(*h, kSrcUcode | stop_bits(0), sel, write_read());
  load_program(*h, config);
  const RunOutcome want = predict(*h, config);
  check(want.fails.size() == 6, "model has %zu fails", want.fails.size());

  for (const bool abort_first : {true, false}) {
    const char* label = abort_first ? "ABORT then RESUME" : "RESUME then ABORT";
    prepare_irq(*h);
    check(!h->start(spec_of(config)), "%s: START refused", label);
    check(h->run_until([&] { return h->irq(); }, 100000), "%s: no stop", label);
    check((read_ok(*h, kStatus) & kStStopped) != 0, "%s: not stopped", label);
    const size_t first = h->apb().post(apb_transfer(true, kCtrl, abort_first ? kAbort : kResume));
    const size_t second = h->apb().post(apb_transfer(true, kCtrl, abort_first ? kResume : kAbort));
    h->apb().wait_idle();
    const ApbBfm::Transfer one = h->apb().results()[first];
    const ApbBfm::Transfer two = h->apb().results()[second];
    check(wait_run_end(*h, 5000), "%s: run did not end", label);
    const uint32_t status = read_ok(*h, kStatus);
    check((status & (kStDone | kStAborted | kStStopped | kStBusy)) == (kStDone | kStAborted),
          "%s: STATUS 0x%08x, expected done and aborted", label, status);
    HostRun run;
    read_log(*h, run);
    if (abort_first) {
      check(!one.slverr && two.slverr, "%s: ABORT refused %d, RESUME refused %d, expected RESUME refused",
            label, one.slverr, two.slverr);
      check(run.log_count == 1 && run.log_total == 1 && run.log_overflow == 0,
            "%s: LOG_COUNT %u LOG_TOTAL %u LOG_OVERFLOW %u, expected the stop's record kept", label,
            run.log_count, run.log_total, run.log_overflow);
      compare_raw(run.held, {want.fails[0]}, 0, label);
    } else {
      check(!one.slverr && !two.slverr, "%s: RESUME refused %d, ABORT refused %d", label, one.slverr,
            two.slverr);
      check(run.log_count <= 1 && run.log_total == 1 + run.log_count && run.log_overflow == 0,
            "%s: LOG_COUNT %u LOG_TOTAL %u LOG_OVERFLOW %u", label, run.log_count, run.log_total,
            run.log_overflow);
      const auto next = want.fails.begin() + 1;
      compare_raw(run.held, std::vector<FailRecord>(next, next + std::min<size_t>(run.log_count, 5)), 1,
                  label);
      note("%s: %u record logged after RESUME before the abort took effect", label, run.log_count);
    }
    // The next START runs like a first run
    run_compared(*h, config, abort_first ? "run after ABORT then RESUME" : "run after RESUME then ABORT");
  }
}

// REDUNDANCY ANALYSIS ACROSS GROUPS AND STOPS
struct RaPrediction {
  std::vector<RaVerdict> verdict;
  std::vector<RepairWord> word;
  std::vector<RepairWord> seed;
};

RaPrediction predict_ra(Harness& h, const RunOutcome& outcome, uint32_t sel) {
  const int n = h.num_inst();
  RaPrediction p;
  p.verdict.assign(n, RaVerdict::kNotRun);
  p.word.assign(n, RepairWord{});
  for (int i = 0; i < n; ++i) p.seed.push_back(h.mem_port(i).repair);
  std::vector<std::vector<RaRead>> reads(n);
  for (const FailRecord& fail : outcome.fails) {
    RaRead read;
    read.row = (fail.bank << 16) | fail.row;
    read.col = fail.col;
    read.bits = fail.bits & Bits::ones(static_cast<int>(std::min<uint32_t>(h.shape(fail.inst).width, 144)));
    reads[fail.inst].push_back(read);
  }
  for (int i = 0; i < n; ++i) {
    if (!((sel >> i) & 1u) || outcome.err_code != 0) continue;
    const RaShape shape = ra_shape_of(h.shape(i));
    RaModel ra(shape);
    const RepairWord seed = h.mem_port(i).repair;
    ra.pass_start(seed);
    for (const RaRead& read : reads[i]) ra.read(read);
    ra.seal();
    p.verdict[i] = ra.verdict();
    p.word[i] = ra.word();
    const RaExhaustive exhaustive =
        ra_exhaustive(ra_cells_of(reads[i]), shape.spare_rows, shape.spare_cols, shape.seeded(seed));
    const bool model_repairable = p.verdict[i] == RaVerdict::kRepairable || p.verdict[i] == RaVerdict::kClean;
    check(model_repairable == exhaustive.repairable,
          "instance %d: analysis model and exhaustive check differ", i);
  }
  return p;
}

void compare_ra(Harness& h, const RaPrediction& p, const char* label) {
  uint32_t ra_status = 0;
  for (int k = 0; k < 500; ++k) {
    ra_status = read_ok(h, kRaStatus);
    if (ra_status & kRaValid) break;
    h.clock(8);
  }
  check(ra_status == kRaValid, "%s: RA_STATUS 0x%x, expected valid", label, ra_status);
  const uint32_t verdicts = read_ok(h, kRaVerdictLo);
  const std::vector<RepairWord> captured = captured_words(h);
  for (int i = 0; i < h.num_inst(); ++i) {
    const uint32_t seen = (verdicts >> (2 * i)) & 3u;
    check(seen == static_cast<uint32_t>(p.verdict[i]), "%s: instance %d verdict %s, model %s", label, i,
          ra_verdict_name(static_cast<RaVerdict>(seen)), ra_verdict_name(p.verdict[i]));
    const bool merged = p.verdict[i] == RaVerdict::kClean || p.verdict[i] == RaVerdict::kRepairable;
    const RepairWord& expected = merged ? p.word[i] : p.seed[i];
    const std::array<uint32_t, 3> want = words_of(expected);
    const std::array<uint32_t, 3> got = words_of(captured[i]);
    for (uint32_t w = 0; w < 3; ++w) {
      check(got[w] == want[w], "%s: captured word of instance %d, word %u 0x%08x, model 0x%08x", label, i, w,
            got[w], want[w]);
    }
  }
}

// The analysis sees the same reads whatever the grouping and the stops, so the
// verdicts and words of a run split into groups, and of a stopped run, equal those
// of one straight group.
void test_ra_groups_and_stops() {
  auto h = make_harness(2006, 8000000);
  const uint32_t sel = (1u << 2) | (1u << 3) | (1u << 4) | (1u << 6);
  // Instance 2: one spare row, no column. Instance 3: two columns and no row, three
  // bits fail. Instance 4: a row line, a column line and one cell. Instance 6: two
  // cells of one bit in both banks.
  h->mem(2).add_fault(saf(100, 3));
  for (const uint32_t bit : {1u, 2u, 5u}) h->mem(3).add_fault(saf(40 + 8 * bit, bit));
  const InstShape& four = h->shape(4);
  h->mem(4).add_fault(saf(four.pack(0, 10, 0), 3));
  h->mem(4).add_fault(saf(four.pack(0, 10, 1), 9, false));
  h->mem(4).add_fault(saf(four.pack(0, 10, 2), 17));
  for (const uint32_t row : {50u, 60u, 70u}) h->mem(4).add_fault(saf(four.pack(0, row, row % 4), 40));
  h->mem(4).add_fault(saf(four.pack(0, 120, 3), 7));
  const InstShape& six = h->shape(6);
  h->mem(6).add_fault(saf(six.pack(0, 3, 1), 5));
  h->mem(6).add_fault(saf(six.pack(1, 7, 2), 5, false));

  RaPrediction reference;
  struct Plan {
    const char* label;
    uint32_t mode;
    uint32_t budget;
  };
  const Plan plans[] = {{"one group", kMarchCm, 0xFFFF},
                        {"three groups", kMarchCm, 4},
                        {"three groups, stop_n 0", kMarchCm | stop_bits(0), 4},
                        {"one group, stop_n 4", kMarchCm | stop_bits(4), 0xFFFF}};
  for (const Plan& plan : plans) {
    RunOutcome want;
    run_compared(*h, make_config(*h, plan.mode, sel, {}, plan.budget), plan.label, &want);
    const RaPrediction p = predict_ra(*h, want, sel);
    if (&plan == &plans[0]) {
      reference = p;
      check(p.verdict[2] == RaVerdict::kRepairable && p.verdict[3] == RaVerdict::kUnrepairable &&
                p.verdict[4] == RaVerdict::kRepairable && p.verdict[6] == RaVerdict::kRepairable,
            "model verdicts not as the case needs");
    }
    compare_ra(*h, p, plan.label);
  }

  // RA_STATUS after an aborted run has no stated value, so it is only printed
  prepare_irq(*h);
  check(!h->start(spec_of(make_config(*h, kMarchCm, sel, {}, 4))), "START refused");
  h->clock(3000);
  write_ok(*h, kCtrl, kAbort);
  wait_run_end(*h, 5000);
  h->clock(500);
  note("after ABORT in the first group: RA_STATUS 0x%x, RA_VERDICT_LO 0x%08x", read_ok(*h, kRaStatus),
       read_ok(*h, kRaVerdictLo));
}

// A few fails, far apart, never fill a FIFO to its threshold, so the run must not
// hold at all: every access at the same cycle as in the fault-free run.
struct Access {
  uint64_t cycle;
  uint32_t inst;
  bool we;
  uint32_t addr;
};

struct Tracer {
  std::vector<Access> accesses;
  uint64_t busy_rise = 0;
  bool busy_before = false;
  bool active = false;
};

// The monitor stays with the harness, so its state lives on the heap
std::vector<Access> traced_run(Harness& h, const RunConfig& config, const char* label, uint32_t* run_cycles) {
  auto tracer = std::make_shared<Tracer>();
  tracer->busy_before = h.busy();
  tracer->active = true;
  h.add_monitor([tracer](Harness& harness) {
    if (!tracer->active) return;
    if (harness.busy() && !tracer->busy_before && tracer->busy_rise == 0) tracer->busy_rise = harness.cycle();
    tracer->busy_before = harness.busy();
    if (!tracer->busy_rise) return;
    for (int i = 0; i < harness.num_inst(); ++i) {
      const MemPort& port = harness.mem_port(i);
      if (port.test_mode && port.ce) {
        tracer->accesses.push_back({harness.cycle() - tracer->busy_rise, static_cast<uint32_t>(i), port.we,
                                    port.addr});
      }
    }
  });
  const HostRun run = run_compared(h, config, label);
  tracer->active = false;
  *run_cycles = run.result.run_cycles;
  return tracer->accesses;
}

void test_sparse_fails_no_hold() {
  const uint32_t sel = (1u << 2) | (1u << 3) | (1u << 6);
  uint32_t clean_cycles = 0;
  uint32_t faulty_cycles = 0;
  std::vector<Access> clean;
  {
    auto h = make_harness(2007, 2000000);
    clean = traced_run(*h, make_config(*h, kMarchCm, sel), "fault-free", &clean_cycles);
  }
  auto h = make_harness(2007, 2000000);
  for (uint32_t word = 0; word < 1024; word += 64) {
    h->mem(2).add_fault(saf(word, 0));
    if (word < 512) h->mem(3).add_fault(saf(word, 0));
    if (word < 256) h->mem(6).add_fault(saf(word, 0));
  }
  const std::vector<Access> faulty =
      traced_run(*h, make_config(*h, kMarchCm, sel), "sparse fails", &faulty_cycles);
  bool same = clean.size() == faulty.size();
  size_t first = std::min(clean.size(), faulty.size());
  for (size_t k = 0; same && k < clean.size(); ++k) {
    if (clean[k].cycle != faulty[k].cycle || clean[k].inst != faulty[k].inst || clean[k].we != faulty[k].we ||
        clean[k].addr != faulty[k].addr) {
      same = false;
      first = k;
    }
  }
  check(same, "accesses differ from the fault-free run from access %zu (%zu and %zu accesses)", first,
        clean.size(), faulty.size());
  if (!same && first < clean.size() && first < faulty.size()) {
    note("fault-free access at +%llu, with fails at +%llu",
         static_cast<unsigned long long>(clean[first].cycle),
         static_cast<unsigned long long>(faulty[first].cycle));
  }
  check(faulty_cycles == clean_cycles, "RUN_CYCLES %u with fails, %u fault-free", faulty_cycles,
        clean_cycles);
  note("RUN_CYCLES %u fault-free, %u with fails", clean_cycles, faulty_cycles);
}

}  // namespace

// SUITE

int main(int argc, char** argv) {
  const std::vector<Case> cases = {
      {"groups_stop_replay", test_groups_stop_replay},
      {"log_read_race", test_log_read_race},
      {"reset_in_flight", test_reset_in_flight},
      {"mode_write_idle", test_mode_write_idle},
      {"error_end_stop", test_error_end_stop},
      {"abort_resume_back_to_back", test_abort_resume_back_to_back},
      {"ra_groups_and_stops", test_ra_groups_and_stops},
      {"sparse_fails_no_hold", test_sparse_fails_no_hold},
  };
  CaseHooks hooks;
  hooks.before = [] { harness_assertions = 0; };
  hooks.after = [] {
    check(harness_assertions == 0, "%llu assertion errors",
          static_cast<unsigned long long>(harness_assertions));
  };
  return run_selected(Arguments(argc, argv).names(), cases, {}, hooks);
}

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "cmb_fuse_image.h"
#include "cmb_harness.h"
#include "cmb_ra_model.h"
#include "cmb_ref_model.h"
#include "cmb_repair_common.h"
#include "cmb_test_common.h"

using namespace cmb;
using namespace cmb::test;

namespace {

// FUSE STATUS
constexpr uint32_t kFsLoadResult = 0xFFCu;  // bits 2 to 11, kept until the next load

// Records of the given instances in that order
std::vector<fuse::Record> records_of(Harness& h, const std::vector<uint32_t>& instances,
                                     uint64_t& rng) {
  std::vector<fuse::Record> records;
  for (const uint32_t inst : instances) {
    records.push_back({inst, random_repair(h.shape(static_cast<int>(inst)), rng)});
  }
  return records;
}

// Up to `count` instances with spares, ascending
std::vector<uint32_t> random_instances(Harness& h, uint32_t count, uint64_t& rng) {
  std::set<uint32_t> chosen;
  for (int tries = 0; chosen.size() < count && tries < 1000; ++tries) {
    const uint32_t inst = static_cast<uint32_t>(splitmix(rng) % h.num_inst());
    if (h.shape(static_cast<int>(inst)).spare_rows + h.shape(static_cast<int>(inst)).spare_cols)
      chosen.insert(inst);
  }
  return {chosen.begin(), chosen.end()};
}

// BENCH
// A harness with a watchdog, the fuse port rules, assertion counting and a record
// of every cycle in which o_mem_repair changed, with the instances that changed.
class Bench {
 public:
  Bench(uint64_t seed, uint64_t cycles) : h(std::make_unique<Harness>(seed)) {
    Harness& harness = *h;
    for (int i = 0; i < harness.num_inst(); ++i) {
      spares.push_back({harness.shape(i).spare_rows, harness.shape(i).spare_cols});
    }
    chain_len = fuse::chain_length(spares);
    watchdog_ = harness.cycle() + kResetCycles;
    add_watchdog(harness, &watchdog_);
    last_.resize(harness.num_inst());
    harness.add_monitor([this](Harness& edge) {
      const uint32_t changed = changed_instances(edge, last_);
      if (changed) changes.push_back({edge.cycle(), changed});
      if (valid_last_ && !edge.repair_valid() && edge.por_n()) ++valid_drops;
      valid_last_ = edge.repair_valid();
      done_rises += (edge.done() && !done_last_) ? 1 : 0;
      done_last_ = edge.done();
      const uint64_t errors = edge.assertion_errors();
      if (errors != errors_seen_ && assertion_cycles.size() < 8) assertion_cycles.push_back(edge.cycle());
      errors_seen_ = errors;
    });
    harness.clock(4);
    fuse().clear();
    harness.reset_all();
    wait_fuse_idle();
    assertions_ = note_reset_assertions(harness);
    assertion_cycles.clear();
    changes.clear();
    valid_drops = 0;
    arm(cycles);
  }

  ~Bench() {
    case_cycles = h->cycle();
    check_port("end of the case");
  }

  std::unique_ptr<Harness> h;
  std::vector<fuse::InstSpares> spares;
  uint32_t chain_len = 0;
  std::vector<std::pair<uint64_t, uint32_t>> changes;  // cycle, instances changed
  uint64_t valid_drops = 0;  // falls of o_repair_valid outside power-on reset
  uint64_t done_rises = 0;
  std::vector<uint64_t> assertion_cycles;  // edges at which the error count grew

  FuseBfm& fuse() { return h->fuse(); }
  void arm(uint64_t cycles) { watchdog_ = h->cycle() + cycles; }

  uint32_t rd(uint32_t addr, Master via = Master::kApb) { return read_ok(*h, via, addr); }
  void wr(uint32_t addr, uint32_t data, Master via = Master::kApb) { write_ok(*h, via, addr, data); }
  bool refused(uint32_t addr, uint32_t data, Master via = Master::kApb) {
    return write_refused(*h, via, addr, data);
  }

  // APB write, the cycle in which PREADY was sampled, or 0 when refused
  uint64_t write_at(uint32_t addr, uint32_t data) { return apb_write_cycle(*h, addr, data); }

  // APB write, the cycle from which it is seen, or 0 when refused
  uint64_t seen_at(uint32_t addr, uint32_t data) {
    const uint64_t pready = write_at(addr, data);
    return pready == 0 ? 0 : pready - reg_lat(*h) + kAcceptLat;
  }

  void timing(uint32_t sense, uint32_t pulse, uint32_t retry) {
    set_fuse_timing(*h, sense, pulse, retry);
    sense_ = sense;
    retry_ = retry;
  }

  // The macro model and the bench's copy of the timing back at reset values
  void reset_timing() {
    fuse().sense_cycles = kFuseSenseReset;
    fuse().pulse_cycles = kFusePulseReset;
    sense_ = kFuseSenseReset;
    retry_ = kRetryReset;
  }

  uint32_t sense() const { return sense_; }
  uint32_t retry() const { return retry_; }

  // Polls FUSE_STATUS until busy falls, returns the last status
  uint32_t wait_fuse_idle(uint64_t limit = 2000000) {
    const uint64_t end = h->cycle() + limit;
    uint32_t status = rd(kFuseStatus);
    while (status & kFsBusy) {
      if (h->cycle() > end) {
        check(false, "FUSE_STATUS.busy set for %llu cycles", static_cast<unsigned long long>(limit));
        break;
      }
      h->clock(16);
      status = rd(kFuseStatus);
    }
    return status;
  }

  uint64_t wait_chain_idle(uint64_t limit = 20000) {
    const uint64_t end = h->cycle() + limit;
    while (h->cycle() < end) {
      const RegResult status = h->reg(Master::kApb, false, kChainStatus);
      if (status.ok() && !(status.rdata & kChainBusy)) return h->cycle();
    }
    check(false, "CHAIN_STATUS.busy set for %llu cycles", static_cast<unsigned long long>(limit));
    return 0;
  }

  std::vector<RepairWord> applied() const { return applied_words(*h); }

  void check_applied(const std::vector<RepairWord>& expected, const std::string& when) {
    const std::vector<RepairWord> now = applied();
    for (size_t i = 0; i < now.size(); ++i) {
      check(same_word(now[i], expected[i]), "%s: o_mem_repair[%zu] %s, expected %s", when.c_str(), i,
            text_of(now[i]).c_str(), text_of(expected[i]).c_str());
    }
  }

  // o_mem_repair changes since `from`: none, or one cycle for every instance that
  // differs between the two sets of words
  void check_changes(size_t from, const std::vector<RepairWord>& before,
                     const std::vector<RepairWord>& after, const std::string& when) {
    uint32_t differ = 0;
    for (size_t i = 0; i < before.size(); ++i)
      if (!same_word(before[i], after[i])) differ |= 1u << i;
    const size_t seen = changes.size() - from;
    if (differ == 0) {
      check(seen == 0, "%s: o_mem_repair changed in %zu cycles, expected none", when.c_str(), seen);
      return;
    }
    check(seen == 1, "%s: o_mem_repair changed in %zu cycles, expected one", when.c_str(), seen);
    if (seen >= 1) {
      check(changes[from].second == differ, "%s: instances 0x%x changed together, expected 0x%x",
            when.c_str(), changes[from].second, differ);
    }
  }

  // Fuse port rules, no pulse on a set bit, no assertion error
  void check_port(const std::string& label) {
    for (size_t k = reported_log_; k < fuse().violation_log.size(); ++k) {
      check(false, "%s: fuse port rule: %s", label.c_str(), fuse().violation_log[k].c_str());
    }
    reported_log_ = fuse().violation_log.size();
    check(fuse().violations == reported_violations_, "%s: %llu fuse port violations", label.c_str(),
          static_cast<unsigned long long>(fuse().violations - reported_violations_));
    reported_violations_ = fuse().violations;
    check(fuse().redundant_pulses == 0, "%s: %llu pulses on bits already set", label.c_str(),
          static_cast<unsigned long long>(fuse().redundant_pulses));
    fuse().redundant_pulses = 0;
    if (h->assertion_errors() != assertions_) {
      std::string cycles;
      for (const uint64_t cycle : assertion_cycles) cycles += " " + std::to_string(cycle);
      check(false, "%s: %llu assertion errors, first in cycles%s", label.c_str(),
            static_cast<unsigned long long>(h->assertion_errors() - assertions_), cycles.c_str());
    }
    assertions_ = h->assertion_errors();
    assertion_cycles.clear();
    check(valid_drops == 0, "%s: o_repair_valid fell %llu times outside power-on reset",
          label.c_str(), static_cast<unsigned long long>(valid_drops));
    valid_drops = 0;
  }

  // LOAD of the array, checked against the model: status, image register,
  // applied repair, chain status and the busy time against the bound
  fuse::LoadResult load(const fuse::Array& array, const std::string& label) {
    fuse().array = array;
    const fuse::LoadResult model = fuse::load(array, spares);
    const std::vector<RepairWord> before = applied();
    const bool valid_before = h->repair_valid();
    const size_t from = changes.size();
    // FUSE_STATUS.busy falls in the cycle in which IRQ_STATUS.fuse is set, seen
    // on o_irq while IRQ_EN.fuse is set
    wr(kIrqStatus, kIrqFuse);
    wr(kIrqEn, kIrqFuse);
    const uint64_t accepted = seen_at(kFuseCmd, kCmdLoad);
    check(accepted != 0, "%s: LOAD refused", label.c_str());
    check(h->run_until([this] { return h->irq(); }, 4000000), "%s: LOAD did not end", label.c_str());
    const uint64_t busy = h->cycle() - accepted - 1;
    wr(kIrqEn, 0);
    const uint64_t bound = fuse::load_cycles(model, sense_, retry_, chain_len);
    check(busy <= bound, "%s: LOAD busy at least %llu cycles, bound %llu", label.c_str(),
          static_cast<unsigned long long>(busy), static_cast<unsigned long long>(bound));
    longest_load = std::max(longest_load, busy);
    check_outcome(model, before, model.corrupt() ? valid_before : true, false, from, label);
    return model;
  }

  // i_por_n pulse, then the power-on load of the array at the reset timing
  fuse::LoadResult power_on(const fuse::Array& array, const std::string& label) {
    fuse().array = array;
    const fuse::LoadResult model = fuse::load(array, spares);
    h->set_por_n(false);
    h->clock(3);
    reset_timing();
    h->clock(2);
    const size_t from = changes.size();
    h->set_por_n(true);
    released = h->cycle();
    wait_fuse_idle();
    check_outcome(model, std::vector<RepairWord>(h->num_inst()), !model.corrupt(), true, from, label);
    return model;
  }

  // o_repair_valid is expected at `valid` after the load
  void check_outcome(const fuse::LoadResult& model, const std::vector<RepairWord>& before,
                     bool valid, bool power_on, size_t from, const std::string& label) {
    const char* text = label.c_str();
    const bool good = model.image == fuse::LoadResult::Class::kGood;
    const uint32_t status = rd(kFuseStatus);
    check(!(status & (kFsBusy | kFsPending)), "%s: FUSE_STATUS 0x%04x busy or pending", text,
          status);
    check(((status & kFsCorrupt) != 0) == model.corrupt() && ((status & kFsApplied) != 0) == good,
          "%s: FUSE_STATUS 0x%04x, model %s (%s)", text, status,
          model.corrupt() ? "corrupt" : (good ? "good" : "blank"), model.reason.c_str());
    const uint32_t attempts = model.corrupt() ? (retry_ & 0xF) + 1 : 1;
    check(attempts > 15 || attempts_of(status) == attempts, "%s: %u attempts, expected %u", text,
          attempts_of(status), attempts);
    if (!model.corrupt()) {
      const uint32_t image = rd(kFuseImage);
      check(image == model.fuse_image_reg(), "%s: FUSE_IMAGE 0x%08x, model 0x%08x", text, image,
            model.fuse_image_reg());
    }
    const std::vector<RepairWord> expected = good ? model.applied : before;
    check_applied(expected, text);
    check_changes(from, power_on ? std::vector<RepairWord>(h->num_inst()) : before, expected, text);
    check(h->repair_valid() == valid, "%s: o_repair_valid %d, expected %d", text,
          h->repair_valid(), valid);
    const uint32_t chain = rd(kChainStatus);
    check(chain == (good ? kChainValid : 0u), "%s: CHAIN_STATUS 0x%x after the load, expected 0x%x",
          text, chain, good ? kChainValid : 0u);
    const uint32_t irq = rd(kIrqStatus);
    check(irq & kIrqFuse, "%s: IRQ_STATUS.fuse not set (0x%x)", text, irq);
    wr(kIrqStatus, kIrqFuse);
    check_port(label);
  }

  uint64_t longest_load = 0;
  uint64_t released = 0;  // last edge before i_por_n rose

 private:
  uint64_t watchdog_ = 0;
  uint64_t assertions_ = 0;
  uint64_t reported_violations_ = 0;
  size_t reported_log_ = 0;
  uint32_t sense_ = kFuseSenseReset;
  uint32_t retry_ = kRetryReset;
  std::vector<RepairWord> last_;
  bool valid_last_ = false;
  bool done_last_ = false;
  uint64_t errors_seen_ = 0;
};

// Segments of the chain read back one SHIFT each, against the words expected
void check_segments(Bench& bench, const std::vector<RepairWord>& expected, uint32_t inst_sel,
                    const std::string& when) {
  Harness& h = *bench.h;
  for (int i = 0; i < h.num_inst(); ++i) {
    if (!((inst_sel >> i) & 1u)) continue;
    const RepairWord window = chain_shift(h, static_cast<uint32_t>(i));
    check(same_word(window, expected[i]), "%s: segment %d reads %s, expected %s", when.c_str(), i,
          text_of(window).c_str(), text_of(expected[i]).c_str());
  }
}

// VERDICTS AND BOUNDS
uint32_t verdict_reg(const std::vector<RaVerdict>& verdicts) {
  uint32_t reg = kAllNotRun;
  for (size_t i = 0; i < verdicts.size() && i < 16; ++i) {
    reg &= ~(3u << (2 * i));
    reg |= static_cast<uint32_t>(verdicts[i]) << (2 * i);
  }
  return reg;
}

// Cycles a pass may take by the specification, and a retest run with its hand-over
uint64_t pass_bound(const PassPrediction& pass) { return run_bound(pass.outcome); }

uint64_t search_bound(Harness& h, uint32_t inst_sel) {
  uint64_t bound = 0;
  for (int i = 0; i < h.num_inst(); ++i) {
    if ((inst_sel >> i) & 1u) bound = std::max<uint64_t>(bound, ra_shape_of(h.shape(i)).search_bound());
  }
  return bound;
}

uint64_t retest_bound(Harness& h, const RetestPrediction& r, uint32_t inst_sel) {
  return pass_bound(r.test) + pass_bound(r.retest) + search_bound(h, inst_sel) +
         chain::kCaptureBusy + chain::kUpdateBusy + 64;
}

// Starts over APB and waits for o_done, then polls RA_STATUS until valid
struct RunSeen {
  bool accepted = false;
  bool finished = false;
  uint64_t start = 0;  // PREADY of the START write
  uint32_t status = 0;
  uint32_t ra_status = 0;
  uint32_t inst_fail = 0;
};

RunSeen run_and_wait(Bench& bench, uint32_t mode, uint32_t inst_sel, uint64_t bound) {
  Harness& h = *bench.h;
  RunSeen seen;
  bench.wr(kInstSel, inst_sel);
  bench.wr(kMode, mode);
  seen.start = bench.write_at(kCtrl, kStart);
  seen.accepted = seen.start != 0;
  if (!seen.accepted) return seen;
  h.clock(2);
  seen.finished = h.run_until([&h] { return h.done() && !h.busy(); }, bound);
  const uint64_t end = h.cycle() + 4000;
  do {
    seen.ra_status = bench.rd(kRaStatus);
  } while (!(seen.ra_status & kRaValid) && h.cycle() < end);
  seen.status = bench.rd(kStatus);
  seen.inst_fail = bench.rd(kInstFail);
  return seen;
}

// FUSE IMAGES THROUGH THE CHAIN

// The array holds the records as its first segment and is blank after it
void check_programmed(Bench& bench, const std::vector<fuse::Record>& records) {
  const std::vector<uint32_t> data = fuse::segment_data(records);
  for (size_t k = 0; k < fuse::kWords; ++k) {
    const uint64_t want = k < data.size() ? fuse::encode(data[k]) : 0;
    check(bench.fuse().array[k] == want, "fuse word %zu is %s, expected %s", k,
          fuse::hex_word(bench.fuse().array[k]).c_str(), fuse::hex_word(want).c_str());
  }
}

// A load applies the last record of each instance over all good segments, and the
// chain keeps the loaded words for SHIFT and UPDATE
void check_loaded_chain(Bench& bench, const fuse::LoadResult& model, const std::string& label) {
  Harness& h = *bench.h;
  check_segments(bench, model.applied, h.all_inst_mask(), label + ", chain after the load");
  const uint32_t chain = bench.rd(kChainStatus);
  check((chain & (kChainValid | kChainCaptured)) == kChainValid,
        "%s: CHAIN_STATUS 0x%x after the SHIFTs, expected valid and not captured", label.c_str(),
        chain);
  const size_t from = bench.changes.size();
  chain_run(h, kChainUpdate, label + ", UPDATE of the loaded chain");
  h.clock(chain::kUpdateApply + 2);
  check(bench.changes.size() == from, "%s: UPDATE of the loaded chain changed o_mem_repair",
        label.c_str());
  bench.check_applied(model.applied, label + ", after UPDATE");
}

void test_last_record_wins() {
  Bench bench(401, 4000000);
  Harness& h = *bench.h;
  uint64_t rng = 0x1A57;
  const int n = h.num_inst();
  bench.timing(1, 2, 0);

  struct Case {
    std::string name;
    fuse::Image image;
  };
  std::vector<Case> cases;

  // Later segments re-repair instances, with a void word and an interrupted
  // segment between them
  {
    Case item{"re-repair across segments", {}};
    item.image.append(records_of(h, {0, 1, 4, 6}, rng));
    item.image.append_void();
    item.image.append_interrupted(records_of(h, {1, 5}, rng), 5);
    item.image.append(records_of(h, {1, 7}, rng));
    item.image.append(records_of(h, {4}, rng));
    cases.push_back(item);
  }

  // First and last instance of the chain in every one of eight segments
  {
    Case item{"first and last instance eight times", {}};
    for (int s = 0; s < 8; ++s) {
      std::vector<uint32_t> instances = {0};
      for (const uint32_t inst : random_instances(h, 2, rng))
        if (inst != 0 && inst != static_cast<uint32_t>(n - 1)) instances.push_back(inst);
      instances.push_back(static_cast<uint32_t>(n - 1));
      item.image.append(records_of(h, instances, rng));
    }
    cases.push_back(item);
  }

  // Every instance in each of two segments
  {
    Case item{"every instance twice", {}};
    std::vector<uint32_t> all;
    for (int i = 0; i < n; ++i) all.push_back(static_cast<uint32_t>(i));
    item.image.append(records_of(h, all, rng));
    item.image.append(records_of(h, all, rng));
    cases.push_back(item);
  }

  // Disabled fields of absent spares hold values, the enabled ones are legal
  {
    Case item{"fields of absent spares", {}};
    std::vector<fuse::Record> records;
    for (int i = 0; i < n; ++i) {
      const InstShape& shape = h.shape(i);
      fuse::Record record{static_cast<uint32_t>(i), random_repair(shape, rng)};
      for (uint32_t k = shape.spare_rows; k < 4; ++k) record.repair.rows[k] = {false, 0x2A000u + k};
      for (uint32_t k = shape.spare_cols; k < 2; ++k) record.repair.cols[k] = {false, 0xA5u - k};
      if (shape.spare_rows > 0 && !record.repair.rows[0].en) record.repair.rows[0].addr = 0x3FFFF;
      records.push_back(record);
    }
    item.image.append(records);
    cases.push_back(item);
  }

  const std::vector<RepairWord> zero(n);
  for (const Case& item : cases) {
    // A different repair first, so that the load changes o_mem_repair
    fuse::Image other;
    other.append(records_of(h, random_instances(h, 3, rng), rng));
    bench.load(other.raw, item.name + ", reference image");

    const fuse::LoadResult model = bench.load(item.image.raw, item.name);
    check(model.image == fuse::LoadResult::Class::kGood, "model: %s not good (%s)", item.name.c_str(),
          model.reason.c_str());
    check_loaded_chain(bench, model, item.name);

    const fuse::LoadResult power = bench.power_on(item.image.raw, item.name + ", power-on");
    check(power.applied == model.applied, "model: power-on and LOAD differ");
    bench.timing(1, 2, 0);
  }
  note("longest LOAD %llu cycles", static_cast<unsigned long long>(bench.longest_load));
}

// Bits 31:30 of record word 3 are ignored but covered by the CRC
void test_record_top_bits() {
  Bench bench(402, 1000000);
  Harness& h = *bench.h;
  uint64_t rng = 0x70B;
  bench.timing(1, 2, 0);
  const std::vector<fuse::Record> records = records_of(h, {1, 5, 6}, rng);
  std::vector<uint32_t> data = fuse::segment_data(records);
  for (size_t m = 0; m < records.size(); ++m) data[4 + 4 * m] |= 0xC0000000u;
  data[data.size() - 2] = fuse::crc32c_words(std::vector<uint32_t>(data.begin(), data.end() - 2));
  fuse::Array array{};
  for (size_t w = 0; w < data.size(); ++w) array[w] = fuse::encode(data[w]);
  const fuse::LoadResult model = bench.load(array, "record word 3 with bits 31:30 set");
  check(model.image == fuse::LoadResult::Class::kGood &&
            model.applied == fuse::merge({records}, bench.spares),
        "model: bits 31:30 not ignored (%s)", model.reason.c_str());
  check_loaded_chain(bench, model, "record word 3 with bits 31:30 set");
}

// Records out of instance order in a segment make the image corrupt: nothing is
// applied, the chain is left cleared and invalid, UPDATE is refused
void test_record_order() {
  Bench bench(403, 4000000);
  Harness& h = *bench.h;
  uint64_t rng = 0x0D3;
  const int n = h.num_inst();
  const uint32_t last = static_cast<uint32_t>(n - 1);
  bench.timing(1, 2, 1);

  fuse::Image reference;
  reference.append(records_of(h, {1, 3, 4}, rng));
  const fuse::LoadResult applied = bench.load(reference.raw, "reference image");

  const std::vector<std::pair<std::string, std::vector<std::vector<uint32_t>>>> cases = {
      {"two records descending", {{5, 2}}},
      {"one instance twice", {{3, 3}}},
      {"one instance twice in the middle", {{0, 4, 4, last}}},
      {"last instance before the first", {{last, 0}}},
      {"good segment, then one out of order", {{1, 6}, {2, 6, 5}}},
      {"out of order, then a good segment", {{6, 1}, {0, 2}}},
      {"descending after an ascending run", {{0, 1, 2, 5, 4}}},
  };
  for (const auto& item : cases) {
    fuse::Image image;
    for (const auto& instances : item.second) image.append(records_of(h, instances, rng));
    const fuse::LoadResult model = bench.load(image.raw, item.first);
    check(model.corrupt(), "model: %s not corrupt", item.first.c_str());
    bench.check_applied(applied.applied, item.first + ", applied repair kept");

    // The last attempt left the chain cleared and invalid
    expect_write_refused(h, kChainCtrl, kChainUpdate, "(UPDATE after a corrupt load)");
    check_segments(bench, std::vector<RepairWord>(n), (1u << 0) | (1u << 6) | (1u << last),
                   item.first + ", chain after the load");
    check(bench.rd(kChainStatus) == kChainWindow, "%s: CHAIN_STATUS 0x%x after SHIFT, expected window only",
          item.first.c_str(), bench.rd(kChainStatus));
    expect_write_refused(h, kChainCtrl, kChainUpdate, "(UPDATE after SHIFTs of a cleared chain)");
  }

  // Power-on load of an image out of order: nothing applied, o_repair_valid low
  fuse::Image image;
  image.append(records_of(h, {2, 4}, rng));
  image.append(records_of(h, {6, 6}, rng));
  const fuse::LoadResult model = bench.power_on(image.raw, "power-on, one instance twice");
  check(model.corrupt(), "model: power-on image not corrupt");
  check(!h.repair_valid(), "o_repair_valid after a corrupt power-on load");
  expect_write_refused(h, kChainCtrl, kChainUpdate, "(UPDATE after a corrupt power-on load)");

  // A CAPTURE without analysis rebuilds the chain from the applied words
  const ChainCommand capture = chain_run(h, kCapture, "CAPTURE after the corrupt load");
  check(capture.status == (kChainValid | kChainCaptured), "CHAIN_STATUS 0x%x after CAPTURE",
        capture.status);
  check_segments(bench, std::vector<RepairWord>(n), h.all_inst_mask(), "chain after CAPTURE");
  const size_t from = bench.changes.size();
  chain_run(h, kChainUpdate, "UPDATE after CAPTURE");
  h.clock(chain::kUpdateApply + 2);
  check(bench.changes.size() == from, "UPDATE of the captured applied words changed o_mem_repair");
  check(h.repair_valid(), "o_repair_valid low after UPDATE");
}

// REPAIR-AND-RETEST, THEN PROGRAM AND POWER-ON (CR-3)

struct Cell {
  int inst;
  uint32_t bank;
  uint32_t row;
  uint32_t col;
  uint32_t bit;
};

std::string stuck(Harness& h, const Cell& cell, int value) {
  return "<x/" + std::to_string(value) + "> " +
         std::to_string(h.shape(cell.inst).pack(cell.bank, cell.row, cell.col)) + ":" +
         std::to_string(cell.bit);
}

// Records that PROGRAM writes after the run: every instance whose test or retest
// verdict is repairable and neither is unrepairable, with the latest merged word
std::vector<fuse::Record> qualifying(const RetestPrediction& r, bool retest_ran) {
  std::vector<fuse::Record> records;
  for (size_t i = 0; i < r.test.verdict.size(); ++i) {
    const RaVerdict test = r.test.verdict[i];
    const RaVerdict retest = retest_ran ? r.retest.verdict[i] : RaVerdict::kNotRun;
    const bool repairable = test == RaVerdict::kRepairable || retest == RaVerdict::kRepairable;
    const bool broken = test == RaVerdict::kUnrepairable || retest == RaVerdict::kUnrepairable;
    if (repairable && !broken)
      records.push_back({static_cast<uint32_t>(i), retest_ran ? r.retest.word[i] : r.test.word[i]});
  }
  return records;
}

void test_retest_program() {
  Bench bench(404, 200000);
  Harness& h = *bench.h;
  const int n = h.num_inst();
  bench.timing(2, 2, 0x0100);
  const uint32_t sel = (1u << 1) | (1u << 2) | (1u << 3) | (1u << 4) | (1u << 6);

  // Instance 1: a row of three cells. 2: two rows, one spare row, unrepairable.
  // 3: clean. 4: a column of two cells. 6: one cell, then its spare row fails.
  const std::vector<Cell> cells = {{1, 0, 40, 1, 3},  {1, 0, 40, 5, 17}, {1, 0, 40, 6, 60},
                                   {2, 0, 7, 1, 2},   {2, 0, 90, 3, 9},  {4, 0, 12, 1, 33},
                                   {4, 0, 150, 2, 33}, {6, 1, 5, 3, 9}};
  for (const Cell& cell : cells) h.mem(cell.inst).add_fault(stuck(h, cell, 1));
  h.mem(6).add_fault("<x/0> R0.1:20");

  RunConfig config = make_config(h, kMarchCm | kModeRetest, sel);
  const std::vector<RepairWord> zero(n);
  const RetestPrediction r = predict_retest(h, config, zero);
  check(r.test.verdict[1] == RaVerdict::kRepairable && r.retest.verdict[1] == RaVerdict::kClean,
        "model: instance 1 not repairable, then clean");
  check(r.test.verdict[2] == RaVerdict::kUnrepairable, "model: instance 2 not unrepairable");
  check(r.test.verdict[6] == RaVerdict::kRepairable && r.retest.verdict[6] == RaVerdict::kUnrepairable,
        "model: the faulty spare of instance 6 not found by the retest");
  const std::vector<fuse::Record> records = qualifying(r, true);
  check(records.size() == 2 && records[0].inst == 1 && records[1].inst == 4,
        "model: qualifying instances are not 1 and 4");

  // Repair and retest
  bench.arm(case_bound(retest_bound(h, r, sel)));
  const size_t from = bench.changes.size();
  const RunSeen run = run_and_wait(bench, config.mode, sel, 2 * retest_bound(h, r, sel));
  check(run.accepted && run.finished, "retest run refused or not finished");
  if (bench.changes.size() > from) {
    note("START accepted at cycle %llu, repair applied at cycle %llu",
         static_cast<unsigned long long>(run.start),
         static_cast<unsigned long long>(bench.changes[from].first));
  }
  check(run.ra_status == (kRaValid | kRaRetest), "RA_STATUS 0x%x after the retest run", run.ra_status);
  check(bench.rd(kRaVerdictLo) == verdict_reg(r.test.verdict), "RA_VERDICT_LO 0x%08x, model 0x%08x",
        bench.rd(kRaVerdictLo), verdict_reg(r.test.verdict));
  check(bench.rd(kRetestVerdictLo) == verdict_reg(r.retest.verdict),
        "RETEST_VERDICT_LO 0x%08x, model 0x%08x", bench.rd(kRetestVerdictLo),
        verdict_reg(r.retest.verdict));
  bench.check_changes(from, zero, r.test.captured, "retest hand-over");
  bench.check_applied(r.test.captured, "after the retest run");
  check(bench.rd(kChainStatus) == kChainValid, "CHAIN_STATUS 0x%x after the retest run",
        bench.rd(kChainStatus));
  bench.check_port("retest run");

  // PROGRAM writes the records of the retest run and applies nothing
  const size_t before_program = bench.changes.size();
  bench.arm(case_bound(4000000));
  check(!bench.refused(kFuseCmd, kCmdProgram), "PROGRAM refused after the retest run");
  const uint32_t status = bench.wait_fuse_idle();
  check(result_of(status) == kResOk, "PROGRAM result %u", result_of(status));
  check(bench.changes.size() == before_program, "PROGRAM changed o_mem_repair");
  check(bench.rd(kChainStatus) == (kChainValid | kChainCaptured),
        "CHAIN_STATUS 0x%x after PROGRAM, expected valid and captured", bench.rd(kChainStatus));
  check_programmed(bench, records);
  bench.wr(kIrqStatus, kIrqFuse);
  bench.check_port("PROGRAM after the retest run");

  // Power-on: the merged words of the retest run are applied
  std::vector<RepairWord> expected(n);
  for (const fuse::Record& record : records) expected[record.inst] = record.repair;
  const fuse::LoadResult model = bench.power_on(bench.fuse().array, "power-on after PROGRAM");
  check(model.applied == expected, "model: programmed image does not apply the retest words");
  bench.check_applied(expected, "o_mem_repair after i_por_n");
  check(h.repair_valid(), "o_repair_valid low after the power-on load");

  // The programmed instances now test clean
  const uint32_t repaired = (1u << 1) | (1u << 4);
  RunConfig plain = make_config(h, kMarchCm, repaired);
  std::vector<MemModel> memories = snapshot(h);
  const PassPrediction after = predict_pass(h, memories, plain, expected);
  const RunSeen second = run_and_wait(bench, kMarchCm, repaired, 2 * pass_bound(after) + 1000);
  check(second.accepted && second.finished && second.inst_fail == 0,
        "run after the power-on load: accepted %d finished %d INST_FAIL 0x%x", second.accepted,
        second.finished, second.inst_fail);
  check(verdict_field(bench.rd(kRaVerdictLo), 1) == 0 && verdict_field(bench.rd(kRaVerdictLo), 4) == 0,
        "programmed instances not clean after the power-on load");
}


// RESETS IN MID-OPERATION

// Fuse port activity seen at each edge, for the phases of a load or PROGRAM
struct PortTrace {
  std::vector<uint64_t> active;  // cycles with o_fuse_sense or o_fuse_pgm high
};

void add_port_trace(Harness& h, std::shared_ptr<PortTrace> trace) {
  h.add_monitor([trace](Harness& edge) {
    if (edge.dut().o_fuse_sense || edge.dut().o_fuse_pgm) trace->active.push_back(edge.cycle());
  });
}

// Quiet stretches of the fuse port between `from` and `to`, longer than `gap`
// cycles: the chain rotates there
std::vector<std::pair<uint64_t, uint64_t>> quiet_spans(const PortTrace& trace, uint64_t from,
                                                       uint64_t to, uint64_t gap) {
  std::vector<std::pair<uint64_t, uint64_t>> spans;
  uint64_t last = from;
  for (const uint64_t cycle : trace.active) {
    if (cycle <= from || cycle > to) continue;
    if (cycle - last > gap) spans.push_back({last + 1, cycle - 1});
    last = cycle;
  }
  if (to > last + gap) spans.push_back({last + 1, to});
  return spans;
}

// Accesses posted in the first cycle after a core reset ends: UPDATE must be
// refused, and CHAIN_STATUS, CHAIN_INST and the window read 0
struct FirstAccess {
  size_t update = 0;
  size_t chain_status = 0;
  size_t chain_inst = 0;
  size_t window = 0;
  size_t fuse_status = 0;
};

// Core reset (i_rst_n, or i_por_n when power is set) low for three edges. The
// accesses are posted so that the first setup phase falls in the first cycle
// after the pin rises.
FirstAccess core_reset_with_access(Harness& h, bool power = false) {
  if (power) {
    h.set_por_n(false);
  } else {
    h.set_rst_n(false);
  }
  h.clock(2);
  FirstAccess first;
  first.update = h.apb().post({true, kChainCtrl, kChainUpdate});
  first.chain_status = h.apb().post({false, kChainStatus});
  first.chain_inst = h.apb().post({false, kChainInst});
  first.window = h.apb().post({false, kChainWord});
  first.fuse_status = h.apb().post({false, kFuseStatus});
  h.clock(1);
  if (power) {
    h.set_por_n(true);
  } else {
    h.set_rst_n(true);
  }
  h.apb().wait_idle();
  return first;
}

void check_first_access(Harness& h, const FirstAccess& first, const std::string& when) {
  const auto& results = h.apb().results();
  const ApbBfm::Transfer& update = results[first.update];
  check(update.done && update.slverr, "%s: UPDATE in the first cycle after the reset not refused",
        when.c_str());
  check(results[first.chain_status].rdata == 0 && !results[first.chain_status].slverr,
        "%s: CHAIN_STATUS 0x%x after the reset", when.c_str(), results[first.chain_status].rdata);
  check(results[first.chain_inst].rdata == 0 && results[first.window].rdata == 0,
        "%s: CHAIN_INST 0x%x, CHAIN_WORD0 0x%x after the reset", when.c_str(),
        results[first.chain_inst].rdata, results[first.window].rdata);
}

// Core reset in mid-rotation of SHIFT or REPLACE, d cycles after the write
void reset_in_rotation(Bench& bench, uint32_t command, const std::vector<uint64_t>& offsets,
                       uint64_t& rng) {
  Harness& h = *bench.h;
  const int n = h.num_inst();
  const char* name = command == kChainShift ? "SHIFT" : "REPLACE";
  const std::vector<RepairWord> applied = bench.applied();
  int k = 0;
  for (const uint64_t offset : offsets) {
    bench.arm(case_bound(8 * chain::rotation_busy(bench.chain_len)));
    const std::string when = std::string(name) + ", core reset " + std::to_string(offset) +
                             " cycles after the write";
    chain_run(h, kCapture, when + ", CAPTURE before");
    const uint32_t target = static_cast<uint32_t>(k++ % n);
    const RepairWord word = random_repair(h.shape(static_cast<int>(target)), rng);
    bench.wr(kChainInst, target);
    if (command == kChainReplace) write_window(h, Master::kApb, word);

    const size_t from = bench.changes.size();
    const uint64_t accepted = bench.write_at(kChainCtrl, command);
    check(accepted != 0, "%s: refused", when.c_str());
    h.clock(offset);
    const FirstAccess first = core_reset_with_access(h);
    check_first_access(h, first, when);
    h.apb().clear_results();

    // Nothing applied, the segments are lost and UPDATE stays refused
    h.clock(chain::rotation_busy(bench.chain_len));
    check(bench.changes.size() == from, "%s: o_mem_repair changed", when.c_str());
    check(h.repair_valid(), "%s: o_repair_valid low", when.c_str());
    check_segments(bench, std::vector<RepairWord>(n), 1u << target, when);
    if (command == kChainReplace) {
      // CR-2: one REPLACE after the reset must not make the chain valid
      chain_replace(h, target, word);
      check(!(bench.rd(kChainStatus) & kChainValid), "%s: REPLACE set CHAIN_STATUS.valid",
            when.c_str());
    }
    expect_write_refused(h, kChainCtrl, kChainUpdate, (when + ", UPDATE").c_str());
    h.clock(chain::kUpdateApply + 2);
    check(bench.changes.size() == from, "%s: o_mem_repair changed after the refused UPDATE",
          when.c_str());
    bench.check_applied(applied, when);
    bench.check_port(when);
  }
}

// The first cycles and every cycle around the end of the rotation, or for the
// long chain of the max build a few points of it
std::vector<uint64_t> rotation_offsets(uint32_t chain_len, bool full) {
  const uint64_t end = chain::rotation_busy(chain_len);
  if (!full) return {0, chain_len / 2, chain_len, end};
  std::vector<uint64_t> offsets = {0, 1, 2, 3, 4, 5, 8, chain_len / 2};
  for (uint64_t d = chain_len >= 4 ? chain_len - 4 : 0; d <= end + 2; ++d) offsets.push_back(d);
  return offsets;
}

// Instances whose segments are read back: all of them, or on the max build the
// first, the last and the one addressed
uint32_t readback_mask(Harness& h, bool full, uint32_t target) {
  if (full) return h.all_inst_mask();
  return 1u | (1u << (h.num_inst() - 1)) | (1u << target);
}

// Applied repair from a good image, so that a lost UPDATE would show
struct Loaded {
  fuse::Array raw{};
  fuse::LoadResult model;
};

Loaded load_reference(Bench& bench, uint64_t& rng, const std::string& label) {
  Harness& h = *bench.h;
  fuse::Image image;
  image.append(records_of(h, random_instances(h, 4, rng), rng));
  image.append(records_of(h, random_instances(h, 3, rng), rng));
  Loaded loaded{image.raw, bench.load(image.raw, label)};
  check(loaded.model.image == fuse::LoadResult::Class::kGood, "model: %s not good", label.c_str());
  return loaded;
}

void test_core_reset_rotation(bool full) {
  Bench bench(501, 400000);
  uint64_t rng = 0x5E7;
  bench.timing(1, 2, 0);
  load_reference(bench, rng, "reference image");
  const std::vector<uint64_t> offsets = rotation_offsets(bench.chain_len, full);
  reset_in_rotation(bench, kChainShift, offsets, rng);
  reset_in_rotation(bench, kChainReplace, offsets, rng);

  // The host rebuilds the chain with CAPTURE, and UPDATE changes nothing
  Harness& h = *bench.h;
  const std::vector<RepairWord> applied = bench.applied();
  chain_run(h, kCapture, "CAPTURE after the resets");
  check_segments(bench, applied, readback_mask(h, full, 1), "chain rebuilt by CAPTURE");
  const size_t from = bench.changes.size();
  chain_run(h, kChainUpdate, "UPDATE of the rebuilt chain");
  h.clock(chain::kUpdateApply + 2);
  check(bench.changes.size() == from, "UPDATE of the rebuilt chain changed o_mem_repair");
}

// An UPDATE launched over the TAP and parked in Pause-DR, with Update-DR in the
// first TCK cycles after a core reset in mid-rotation: not performed
void test_core_reset_tap_update() {
  Bench bench(502, 400000);
  Harness& h = *bench.h;
  uint64_t rng = 0x7A9;
  bench.timing(1, 2, 0);
  load_reference(bench, rng, "reference image");
  const std::vector<RepairWord> applied = bench.applied();
  for (const uint64_t offset : {uint64_t(5), uint64_t(bench.chain_len / 2)}) {
    bench.arm(case_bound(4 * chain::rotation_busy(bench.chain_len)));
    const std::string when = "UPDATE over the TAP after a core reset " + std::to_string(offset) +
                             " cycles into SHIFT";
    chain_run(h, kCapture, when + ", CAPTURE before");
    h.tap().launch_parked(true, kChainCtrl, kChainUpdate);
    const size_t from = bench.changes.size();
    check(bench.write_at(kChainCtrl, kChainShift) != 0, "%s: SHIFT refused", when.c_str());
    h.clock(offset);
    h.set_rst_n(false);
    h.clock(3);
    h.set_rst_n(true);
    h.tap().unpark();
    h.tap().idle(h.tap().min_idle);
    uint64_t raw = h.tap().poll();
    for (int k = 0; k < h.tap().max_polls && TapBfm::pending(raw); ++k) {
      h.tap().idle(h.tap().min_idle);
      raw = h.tap().poll();
    }
    const RegResult response = TapBfm::decode(raw);
    check(response.done && response.error, "%s: response %s, expected an error",
          when.c_str(), response_text(response).c_str());
    h.clock(chain::rotation_busy(bench.chain_len));
    check(bench.changes.size() == from, "%s: o_mem_repair changed", when.c_str());
    check(bench.rd(kChainStatus) == 0, "%s: CHAIN_STATUS 0x%x", when.c_str(), bench.rd(kChainStatus));
    bench.check_applied(applied, when);
    bench.check_port(when);
  }
}

// A TAP reset alone in mid-rotation disturbs nothing in the core
void test_tap_reset_rotation(bool full) {
  Bench bench(503, 400000);
  Harness& h = *bench.h;
  uint64_t rng = 0x7A7;
  const int n = h.num_inst();
  bench.timing(1, 2, 0);
  load_reference(bench, rng, "reference image");
  std::vector<RepairWord> applied = bench.applied();
  std::vector<uint64_t> offsets = {6, bench.chain_len / 2};
  if (full) offsets = {1, 6, bench.chain_len / 2, bench.chain_len};
  int k = 0;
  for (const uint32_t command : {kChainShift, kChainReplace}) {
    for (const uint64_t offset : offsets) {
      bench.arm(case_bound(8 * chain::rotation_busy(bench.chain_len)));
      const std::string when = std::string(command == kChainShift ? "SHIFT" : "REPLACE") +
                               ", TAP reset " + std::to_string(offset) + " cycles after the write";
      chain_run(h, kCapture, when + ", CAPTURE before");
      std::vector<RepairWord> segments = applied;
      const uint32_t target = static_cast<uint32_t>((3 * k++ + 1) % n);
      const RepairWord word = fuse::chain_word(random_repair(h.shape(static_cast<int>(target)), rng),
                                               bench.spares[target]);
      bench.wr(kChainInst, target);
      if (command == kChainReplace) {
        write_window(h, Master::kApb, word);
        segments[target] = word;
      }
      const uint64_t accepted = bench.write_at(kChainCtrl, command);
      check(accepted != 0, "%s: refused", when.c_str());
      h.clock(offset);
      h.set_trst_n(false);
      h.clock(25);
      h.set_trst_n(true);

      // First TCK cycles after the release: the controller leaves Test-Logic-Reset
      // on TMS = 0, and the first REGACC capture shows met_reset without done
      const size_t status_index = h.apb().post({false, kChainStatus});
      h.tap().forget_ir();
      h.tap().idle(1);
      const RegResult first = TapBfm::decode(h.tap().launch(false, kChainStatus, 0));
      check(!first.done && first.met_reset, "%s: first REGACC capture after the TAP reset: %s",
            when.c_str(), response_text(first).c_str());
      h.tap().idle(h.tap().min_idle);
      const RegResult read = TapBfm::decode(h.tap().poll());
      check(read.done && !read.error && (read.rdata & kChainValid) && (read.rdata & kChainCaptured),
            "%s: CHAIN_STATUS over the TAP after the reset: %s", when.c_str(),
            response_text(read).c_str());
      h.apb().wait_idle();
      const ApbBfm::Transfer& status = h.apb().results()[status_index];
      check(status.done && !status.slverr && (status.rdata & kChainValid),
            "%s: CHAIN_STATUS 0x%x over APB in the first cycle after the TAP reset", when.c_str(),
            status.rdata);
      h.apb().clear_results();

      // The rotation completed as if no reset had come
      bench.wait_chain_idle();
      const uint32_t chain = bench.rd(kChainStatus);
      check(chain == (kChainValid | kChainCaptured | kChainWindow),
            "%s: CHAIN_STATUS 0x%x after the rotation", when.c_str(), chain);
      if (command == kChainShift) {
        const RepairWord window = read_window(h);
        check(same_word(window, applied[target]), "%s: window %s, expected %s", when.c_str(),
              text_of(window).c_str(), text_of(applied[target]).c_str());
      }
      check_segments(bench, segments, readback_mask(h, full, target), when);
      const size_t from = bench.changes.size();
      chain_run(h, kChainUpdate, when + ", UPDATE");
      h.clock(chain::kUpdateApply + 2);
      bench.check_changes(from, applied, segments, when + ", UPDATE");
      applied = segments;
      bench.check_applied(applied, when);
      bench.check_port(when);
    }
  }
}

// Core reset in mid-load of a LOAD command: the load is not pending, so it does
// not restart, and the applied repair and the result of the last load are kept
void test_core_reset_load() {
  Bench bench(504, 400000);
  Harness& h = *bench.h;
  uint64_t rng = 0x10AD;
  bench.timing(2, 2, 0);
  auto trace = std::make_shared<PortTrace>();
  add_port_trace(h, trace);

  fuse::Image image;
  image.append(records_of(h, {0, 2, 5}, rng));
  image.append(records_of(h, {1, 6}, rng));
  image.append(records_of(h, {3, 4, 7}, rng));
  const fuse::LoadResult model = fuse::load(image.raw, bench.spares);

  // Reference LOAD without a reset, for the phases of the load
  const Loaded loaded = load_reference(bench, rng, "reference image");
  const fuse::LoadResult& reference = loaded.model;
  const uint32_t reference_status = bench.rd(kFuseStatus) & kFsLoadResult;
  bench.fuse().array = image.raw;
  const size_t before = bench.changes.size();
  const uint64_t accepted = bench.write_at(kFuseCmd, kCmdLoad);
  bench.wait_fuse_idle();
  const uint32_t image_status = bench.rd(kFuseStatus) & kFsLoadResult;
  bench.check_applied(model.applied, "LOAD without a reset");
  check(bench.changes.size() == before + 1, "LOAD without a reset changed o_mem_repair %zu times",
        bench.changes.size() - before);
  const uint64_t length = bench.changes.size() > before ? bench.changes.back().first - accepted : 0;
  const auto spans = quiet_spans(*trace, accepted, accepted + length, 2 + 3 + 4);
  check(spans.size() >= 3, "LOAD of three segments shows %zu quiet spans of the fuse port",
        spans.size());
  note("LOAD of three segments: o_mem_repair changed %llu cycles after the write, %zu rotations",
       static_cast<unsigned long long>(length), spans.size());

  // Start, the first rotations (first, middle and last cycle), the last rotation,
  // and every cycle around the update at the end
  std::vector<uint64_t> offsets = {1, 2, 3, 6, 40, length / 2};
  for (size_t k = 0; k < spans.size(); ++k) {
    if (k >= 3 && k + 1 != spans.size()) continue;
    offsets.push_back(spans[k].first - accepted + 1);
    offsets.push_back((spans[k].first + spans[k].second) / 2 - accepted);
    offsets.push_back(spans[k].second - accepted);
  }
  for (uint64_t d = length >= 6 ? length - 6 : 0; d <= length + 4; ++d) offsets.push_back(d);

  for (const uint64_t offset : offsets) {
    bench.arm(case_bound(4 * fuse::load_cycles(model, 2, 0, bench.chain_len)));
    const std::string when = "core reset " + std::to_string(offset) + " cycles into LOAD";
    bench.timing(2, 2, 0);
    if (!(bench.applied() == reference.applied)) bench.load(loaded.raw, when + ", reference image");
    bench.fuse().array = image.raw;
    const size_t from = bench.changes.size();
    const uint64_t reads = bench.fuse().sense_reads;
    check(bench.write_at(kFuseCmd, kCmdLoad) != 0, "%s: LOAD refused", when.c_str());
    h.clock(offset);
    const FirstAccess first = core_reset_with_access(h);
    check_first_access(h, first, when);
    const uint32_t status = h.apb().results()[first.fuse_status].rdata;
    h.apb().clear_results();
    check(!(status & (kFsBusy | kFsPending)) && result_of(status) == kResNone,
          "%s: FUSE_STATUS 0x%04x in the first cycle after the reset", when.c_str(), status);

    // The load is cut and does not restart, where a pending load would start in
    // the first cycle after the reset
    const uint64_t cut_reads = bench.fuse().sense_reads;
    h.clock(200);
    check(bench.fuse().sense_reads == cut_reads, "%s: the cut LOAD started again", when.c_str());
    const bool applied = bench.changes.size() > from;
    if (applied) {
      bench.check_changes(from, reference.applied, model.applied, when);
      bench.check_applied(model.applied, when);
    } else {
      bench.check_applied(reference.applied, when);
    }
    const uint32_t kept = status & kFsLoadResult;
    if (offset + 16 < length) {
      check(!applied && kept == reference_status,
            "%s: applied %d, FUSE_STATUS load result 0x%03x, expected 0x%03x of the last load",
            when.c_str(), applied, kept, reference_status);
    } else {
      check(kept == reference_status || kept == image_status,
            "%s: FUSE_STATUS load result 0x%03x, neither the old 0x%03x nor the new 0x%03x",
            when.c_str(), kept, reference_status, image_status);
    }
    check(h.repair_valid(), "%s: o_repair_valid low", when.c_str());
    check(cut_reads >= reads, "%s: sense counter", when.c_str());
    bench.check_port(when);
  }

  // The chain still works: a full LOAD applies the image
  bench.timing(2, 2, 0);
  bench.load(image.raw, "LOAD after the resets");
}


// Core reset or i_por_n in mid power-on load: the load restarts from word 0
// after the reset, and START and chain commands stay refused until it ends
void power_on_resets(Bench& bench, const fuse::Array& array, const std::string& name,
                     size_t points = 12) {
  Harness& h = *bench.h;
  auto trace = std::make_shared<PortTrace>();
  add_port_trace(h, trace);
  bench.fuse().log_reads = true;
  const fuse::LoadResult model = fuse::load(array, bench.spares);
  const bool good = model.image == fuse::LoadResult::Class::kGood;
  const uint64_t attempt = fuse::load_cycles(model, kFuseSenseReset, kRetryReset, bench.chain_len);

  // Reference power-on load, for the quiet spans in which the chain rotates
  bench.arm(case_bound(attempt));
  bench.power_on(array, name + ", power-on without a reset");
  const uint64_t released = bench.released;
  const uint64_t last_read = trace->active.empty() ? released : trace->active.back();
  // The first rotations of the walk, at their middle and at their last cycle
  std::vector<uint64_t> offsets = {1, 2, 5, 100};
  offsets.resize(std::min(offsets.size(), points / 2));
  for (const auto& span : quiet_spans(*trace, released, last_read, kFuseSenseReset + 3 + 4)) {
    if (span.second >= last_read || offsets.size() >= points) continue;
    offsets.push_back((span.first + span.second) / 2 - released);
    offsets.push_back(span.second - released);
  }
  uint32_t chain_busy = 0;
  note("%s: %zu reset points", name.c_str(), offsets.size());

  int k = 0;
  for (const uint64_t offset : offsets) {
    const bool power = (k++ % 3) == 2;
    const std::string when = name + ", " + (power ? "i_por_n " : "i_rst_n ") + std::to_string(offset) +
                             " cycles into the power-on load";
    bench.arm(case_bound(2 * attempt));
    h.set_por_n(false);
    h.clock(3);
    bench.reset_timing();
    h.clock(2);
    const size_t from = bench.changes.size();
    h.set_por_n(true);
    h.clock(offset);

    // First accesses after the reset: the load runs again, so every command waits
    const size_t restart = bench.fuse().read_log.size();
    const FirstAccess first = core_reset_with_access(h, power);
    const size_t status_index = h.apb().post({false, kStatus});
    const size_t capture_index = h.apb().post({true, kChainCtrl, kCapture});
    const size_t start_index = h.apb().post({true, kCtrl, kStart});
    h.apb().wait_idle();
    const auto& results = h.apb().results();
    check(results[first.update].slverr && results[capture_index].slverr && results[start_index].slverr,
          "%s: UPDATE, CAPTURE or START accepted during the load", when.c_str());
    check((results[first.fuse_status].rdata & (kFsBusy | kFsPending)) == (kFsBusy | kFsPending),
          "%s: FUSE_STATUS 0x%04x in the first cycle after the reset", when.c_str(),
          results[first.fuse_status].rdata);
    check(results[status_index].rdata & kStFuseBusy, "%s: STATUS 0x%08x, fuse_busy clear",
          when.c_str(), results[status_index].rdata);
    check((results[first.chain_status].rdata & ~kChainBusy) == 0, "%s: CHAIN_STATUS 0x%x",
          when.c_str(), results[first.chain_status].rdata);
    if (results[first.chain_status].rdata & kChainBusy) ++chain_busy;
    h.apb().clear_results();

    bench.wait_fuse_idle();
    std::set<uint32_t> words;
    for (size_t r = restart; r < bench.fuse().read_log.size(); ++r)
      words.insert(bench.fuse().read_log[r].second);
    check(!good || words.size() == fuse::kWords, "%s: the last load read %zu distinct words",
          when.c_str(), words.size());
    check(restart < bench.fuse().read_log.size() && bench.fuse().read_log[restart].second == 0,
          "%s: the load did not restart at word 0", when.c_str());
    bench.check_outcome(model, std::vector<RepairWord>(h.num_inst()), !model.corrupt(), true, from,
                        when);
    if (good) check_segments(bench, model.applied, 1u | (1u << (h.num_inst() - 1)), when);
  }
  check(chain_busy == 0, "%s: CHAIN_STATUS.busy read 1 in the first cycle after %u of %zu resets, "
        "while only the fuse controller used the chain", name.c_str(), chain_busy, offsets.size());
  bench.fuse().log_reads = false;
}

void test_power_on_load_resets(bool full) {
  Bench bench(505, 400000);
  Harness& h = *bench.h;
  uint64_t rng = 0x9043;
  fuse::Image good;
  good.append(records_of(h, random_instances(h, 3, rng), rng));
  good.append(records_of(h, random_instances(h, 4, rng), rng));
  power_on_resets(bench, good.raw, "good image", full ? 12 : 4);
  if (!full) return;

  fuse::Image corrupt;
  corrupt.append(records_of(h, random_instances(h, 3, rng), rng));
  corrupt.append(records_of(h, {4, 1}, rng));
  power_on_resets(bench, corrupt.raw, "records out of order");
}

// Core reset at points of a PROGRAM: in the scan, around its own capture, in the
// rotation between the records and while words are pulsed
struct ProgramSetup {
  std::vector<Cell> cells;
  uint32_t sel = 0;
  fuse::Image base;
};

// Write and read of every address, enough to find the stuck cells
const std::vector<uint64_t> kWriteRead = {element(false, false, kLinear, 0, {kW0}),
                                          element(false, false, kLinear, 0, {kR0}), end()};

ProgramSetup program_setup(Harness& h, uint64_t& rng) {
  check(!h.load_ucode(kWriteRead), "microcode load refused");
  ProgramSetup setup;
  setup.cells = {{3, 0, 20, 1, 5}, {4, 0, 77, 2, 40}, {6, 1, 9, 2, 30}};
  setup.sel = (1u << 3) | (1u << 4) | (1u << 6);
  for (const Cell& cell : setup.cells) h.mem(cell.inst).add_fault(stuck(h, cell, 1));
  setup.base.append(records_of(h, {1, 5}, rng));
  return setup;
}

// Base image loaded, analysis of the faults run, PROGRAM accepted. Returns the
// cycle of the PROGRAM write.
uint64_t start_program(Bench& bench, const ProgramSetup& setup, const std::string& when) {
  Harness& h = *bench.h;
  bench.timing(2, 2, 0x0100);
  bench.load(setup.base.raw, when + ", base image");
  RunConfig config = make_config(h, kSrcUcode, setup.sel, kWriteRead);
  std::vector<MemModel> memories = snapshot(h);
  const PassPrediction pass = predict_pass(h, memories, config, bench.applied());
  const RunSeen run = run_and_wait(bench, kSrcUcode, setup.sel, 2 * pass_bound(pass) + 1000);
  check(run.accepted && run.finished && (run.ra_status & kRaValid), "%s: analysis run failed",
        when.c_str());
  const uint64_t accepted = bench.write_at(kFuseCmd, kCmdProgram);
  check(accepted != 0, "%s: PROGRAM refused", when.c_str());
  return accepted;
}

void test_core_reset_program() {
  Bench bench(506, 400000);
  Harness& h = *bench.h;
  uint64_t rng = 0x9F06;
  auto trace = std::make_shared<PortTrace>();
  add_port_trace(h, trace);
  const ProgramSetup setup = program_setup(h, rng);

  // Reference PROGRAM, for its phases
  bench.arm(case_bound(1000000));
  const uint64_t accepted = start_program(bench, setup, "reference PROGRAM");
  const size_t before = bench.changes.size();
  const uint32_t status = bench.wait_fuse_idle();
  const uint64_t end = h.cycle();
  check(result_of(status) == kResOk, "reference PROGRAM result %u", result_of(status));
  check(bench.changes.size() == before, "PROGRAM changed o_mem_repair");
  bench.wr(kIrqStatus, kIrqFuse);
  const auto spans = quiet_spans(*trace, accepted, end - 40, 12);
  check(spans.size() >= 2, "PROGRAM of three records shows %zu quiet spans of the fuse port",
        spans.size());

  // Scan, just after the scan, in each quiet span, in pulses, and at the end
  std::vector<uint64_t> offsets = {200};
  for (const auto& span : spans) {
    offsets.push_back(span.first - accepted);
    offsets.push_back(span.first - accepted + 2);
    offsets.push_back((span.first + span.second) / 2 - accepted);
  }
  for (size_t k = 1; k < 4 && !spans.empty(); ++k) {
    offsets.push_back(spans.back().second + 40 * k - accepted);
  }
  note("PROGRAM took %llu cycles, %zu quiet spans", static_cast<unsigned long long>(end - accepted),
       spans.size());

  for (const uint64_t offset : offsets) {
    const std::string when = "core reset " + std::to_string(offset) + " cycles into PROGRAM";
    bench.arm(case_bound(1000000));
    bench.fuse().array = fuse::Array{};
    start_program(bench, setup, when);
    const std::vector<RepairWord> applied = bench.applied();
    const size_t from = bench.changes.size();
    h.clock(offset);
    const FirstAccess first = core_reset_with_access(h);
    check_first_access(h, first, when);
    const uint32_t fuse_status = h.apb().results()[first.fuse_status].rdata;
    h.apb().clear_results();
    check(!(fuse_status & kFsBusy) && result_of(fuse_status) == kResNone,
          "%s: FUSE_STATUS 0x%04x after the reset", when.c_str(), fuse_status);
    h.clock(200);
    check(bench.changes.size() == from, "%s: o_mem_repair changed", when.c_str());
    bench.check_applied(applied, when);
    check(h.repair_valid(), "%s: o_repair_valid low", when.c_str());
    bench.check_port(when);

    // What the cut left loads by the rules
    bench.timing(2, 2, 0);
    bench.load(bench.fuse().array, when + ", LOAD of what was programmed");
  }
}


// CR-1: PROGRAM of instances spread over the chain, first and last included,
// writes their records in ascending order, and a load applies them
void test_program_first_last() {
  Bench bench(406, 400000);
  Harness& h = *bench.h;
  const int last = h.num_inst() - 1;
  const uint32_t sel = 1u | (1u << 2) | (1u << 5) | (1u << last);
  check(!h.load_ucode(kWriteRead), "microcode load refused");
  const std::vector<Cell> cells = {{0, 0, 700, 3, 9}, {2, 0, 17, 1, 4}, {5, 0, 200, 2, 99},
                                   {last, 1, 300, 5, 11}};
  for (const Cell& cell : cells) h.mem(cell.inst).add_fault(stuck(h, cell, 1));
  bench.timing(2, 2, 0x0100);

  const RunConfig config = make_config(h, kSrcUcode, sel, kWriteRead);
  std::vector<MemModel> memories = snapshot(h);
  const PassPrediction pass = predict_pass(h, memories, config, bench.applied());
  std::vector<fuse::Record> records;
  for (int i = 0; i < h.num_inst(); ++i) {
    if (pass.verdict[i] == RaVerdict::kRepairable) records.push_back({static_cast<uint32_t>(i), pass.word[i]});
  }
  check(records.size() == cells.size(), "model: %zu repairable instances, expected %zu", records.size(),
        cells.size());
  bench.arm(case_bound(pass_bound(pass) + 2000000));
  const RunSeen run = run_and_wait(bench, kSrcUcode, sel, 2 * pass_bound(pass) + 1000);
  check(run.accepted && run.finished && (run.ra_status & kRaValid), "analysis run failed");

  auto trace = std::make_shared<PortTrace>();
  add_port_trace(h, trace);
  const uint64_t accepted = bench.write_at(kFuseCmd, kCmdProgram);
  check(accepted != 0, "PROGRAM refused");
  const uint32_t status = bench.wait_fuse_idle();
  check(result_of(status) == kResOk, "PROGRAM result %u", result_of(status));
  uint64_t quiet = 0;
  const auto spans = quiet_spans(*trace, accepted, trace->active.empty() ? accepted : trace->active.back(), 12);
  for (const auto& span : spans) quiet += span.second - span.first + 1;
  note("PROGRAM of %zu records: %zu quiet spans of the fuse port, %llu cycles in all (CHAIN_LEN + 16 = %u)",
       records.size(), spans.size(), static_cast<unsigned long long>(quiet), bench.chain_len + 16);
  check_programmed(bench, records);
  bench.wr(kIrqStatus, kIrqFuse);
  bench.check_port("PROGRAM of the first and the last instance");
  const fuse::LoadResult model = bench.load(bench.fuse().array, "LOAD of the programmed image");
  check(model.applied == fuse::merge({records}, bench.spares), "model: programmed image applies other words");
}

// CHAIN_STATUS.busy shows host commands and the retest hand-over only, so it
// stays 0 while a load or PROGRAM uses the chain
void test_chain_status_during_fuse() {
  Bench bench(405, 2000000);
  Harness& h = *bench.h;
  uint64_t rng = 0x5747;
  bench.timing(1, 2, 0);
  fuse::Image image;
  image.append(records_of(h, {0, 2, 5}, rng));
  image.append(records_of(h, {1, 7}, rng));
  bench.fuse().array = image.raw;
  const auto poll_during = [&](uint32_t command, const char* name) {
    check(bench.write_at(kFuseCmd, command) != 0, "%s refused", name);
    uint32_t busy_reads = 0;
    uint32_t reads = 0;
    uint32_t seen = 0;
    for (;;) {
      const uint32_t chain = bench.rd(kChainStatus);
      ++reads;
      if (chain & kChainBusy) ++busy_reads;
      seen |= chain;
      if (!(bench.rd(kFuseStatus) & kFsBusy)) break;
    }
    check(busy_reads == 0, "%s: CHAIN_STATUS.busy read 1 in %u of %u reads while the fuse "
          "controller used the chain", name, busy_reads, reads);
    bench.wr(kIrqStatus, kIrqFuse);
    return seen;
  };
  poll_during(kCmdLoad, "LOAD");
  const fuse::LoadResult model = fuse::load(image.raw, bench.spares);
  bench.check_applied(model.applied, "LOAD with CHAIN_STATUS polled");

  const ProgramSetup setup = program_setup(h, rng);
  bench.fuse().array = fuse::Array{};
  RunConfig config = make_config(h, kSrcUcode, setup.sel, kWriteRead);
  std::vector<MemModel> memories = snapshot(h);
  const PassPrediction pass = predict_pass(h, memories, config, bench.applied());
  const RunSeen run = run_and_wait(bench, kSrcUcode, setup.sel, 2 * pass_bound(pass) + 1000);
  check(run.accepted && run.finished, "analysis run failed");
  poll_during(kCmdProgram, "PROGRAM");
  bench.check_port("CHAIN_STATUS during fuse commands");
}

// TRST pulse, then the first REGACC capture, which must show met_reset without done
void tap_reset(Harness& h, const char* command) {
  h.set_trst_n(false);
  h.clock(25);
  h.set_trst_n(true);
  h.tap().forget_ir();
  h.tap().idle(1);
  const RegResult first = TapBfm::decode(h.tap().launch(false, kFuseStatus, 0));
  check(!first.done && first.met_reset, "%s: first REGACC capture after the TAP reset: %s", command,
        response_text(first).c_str());
}

// A TAP reset alone while a load or PROGRAM rotates the chain changes nothing
void test_tap_reset_load_program() {
  Bench bench(507, 1000000);
  Harness& h = *bench.h;
  uint64_t rng = 0x7A70;
  auto trace = std::make_shared<PortTrace>();
  add_port_trace(h, trace);
  bench.timing(2, 2, 0);

  // LOAD: TAP reset in the middle of the first quiet span
  fuse::Image image;
  image.append(records_of(h, {0, 3, 6}, rng));
  image.append(records_of(h, {2, 7}, rng));
  const fuse::LoadResult model = fuse::load(image.raw, bench.spares);
  bench.fuse().array = image.raw;
  uint64_t accepted = bench.write_at(kFuseCmd, kCmdLoad);
  bench.wait_fuse_idle();
  auto spans = quiet_spans(*trace, accepted, h.cycle(), 2 + 3 + 4);
  check(!spans.empty(), "LOAD shows no quiet span");
  const uint64_t load_offset = spans.empty() ? 500 : (spans[0].first + spans[0].second) / 2 - accepted;
  bench.wr(kIrqStatus, kIrqFuse);
  load_reference(bench, rng, "reference image");
  const size_t from = bench.changes.size();
  const std::vector<RepairWord> before = bench.applied();
  bench.fuse().array = image.raw;
  check(bench.write_at(kFuseCmd, kCmdLoad) != 0, "LOAD refused");
  h.clock(load_offset);
  tap_reset(h, "LOAD");
  bench.wait_fuse_idle();
  bench.check_outcome(model, before, true, false, from, "LOAD with a TAP reset");

  // PROGRAM: TAP reset in the rotation between its records
  const ProgramSetup setup = program_setup(h, rng);
  bench.fuse().array = fuse::Array{};
  accepted = start_program(bench, setup, "reference PROGRAM");
  bench.wait_fuse_idle();
  const fuse::Array programmed = bench.fuse().array;
  spans = quiet_spans(*trace, accepted, h.cycle() - 40, 12);
  check(spans.size() >= 2, "PROGRAM shows %zu quiet spans", spans.size());
  const uint64_t program_offset = spans.size() < 2 ? 2000 : (spans[1].first + spans[1].second) / 2 - accepted;
  bench.wr(kIrqStatus, kIrqFuse);
  bench.fuse().array = fuse::Array{};
  start_program(bench, setup, "PROGRAM with a TAP reset");
  const size_t before_program = bench.changes.size();
  h.clock(program_offset);
  tap_reset(h, "PROGRAM");
  const uint32_t status = bench.wait_fuse_idle();
  check(result_of(status) == kResOk, "PROGRAM with a TAP reset: result %u", result_of(status));
  check(bench.fuse().array == programmed, "PROGRAM with a TAP reset wrote other words");
  check(bench.changes.size() == before_program, "PROGRAM with a TAP reset changed o_mem_repair");
  bench.wr(kIrqStatus, kIrqFuse);
  bench.check_port("PROGRAM with a TAP reset");
}


// ABORT IN THE RETEST HAND-OVER

// An APB transfer posted right after an edge, with nothing in its way, has its
// setup phase one edge later and is served in the cycle after that. It is
// performed and seen these many cycles after the post.
constexpr uint64_t kPerformLead = 3 + kPerformLat;
constexpr uint64_t kAcceptLead = 3 + kAcceptLat;

// Stage a retest run reached when its ABORT was accepted
enum Stage { kNoCapture, kCaptured, kApplied, kRetestStarted };
const char* const kStageNames[] = {"nothing captured", "captured, not applied", "applied",
                                   "retest pass started"};

// Cycles of o_mem_ce activity of the selected instances
struct AccessTrace {
  uint32_t sel = 0;
  std::vector<uint64_t> cycles;
};

// The longest stretch without memory access after `from`: the hand-over
std::pair<uint64_t, uint64_t> hand_over_gap(const AccessTrace& trace, uint64_t from) {
  std::pair<uint64_t, uint64_t> best{0, 0};
  uint64_t last = 0;
  for (const uint64_t cycle : trace.cycles) {
    if (cycle < from) continue;
    if (last != 0 && cycle - last > best.second - best.first) best = {last, cycle};
    last = cycle;
  }
  return best;
}

// A repair-and-retest run of a write and a read of every address on instances 4
// and 6, two stuck cells on 4 and one on 6, each off the old spares loaded from
// fuses. The reference run without interruption gives the cycles of the hand-over.
class HandOver {
 public:
  explicit HandOver(Bench& bench) : bench_(bench), h_(*bench.h) {
    Harness& h = h_;
    check(!h.load_ucode(kWriteRead), "microcode load refused");
    const std::vector<Cell> cells = {{4, 0, 3, 1, 5}, {4, 0, 9, 2, 6}, {6, 1, 5, 2, 20}};
    for (const Cell& cell : cells) h.mem(cell.inst).add_fault(stuck(h, cell, 1));
    RepairWord old4;
    old4.rows[1] = {true, 100};
    RepairWord old6;
    old6.cols[0] = {true, 7};
    old_image.append({{4, old4}, {6, old6}});
    bench.timing(1, 2, 0);
    old_model = bench.load(old_image.raw, "old repair");
    old = old_model.applied;

    const RunConfig config = make_config(h, mode, sel, kWriteRead);
    r = predict_retest(h, config, old);
    check(r.test.verdict[4] == RaVerdict::kRepairable && r.test.verdict[6] == RaVerdict::kRepairable,
          "model: test verdicts of instances 4 and 6 not repairable");
    captured = r.test.captured;
    bound = retest_bound(h, r, sel);

    auto trace = std::make_shared<AccessTrace>();
    trace->sel = sel;
    h.add_monitor([trace](Harness& edge) {
      for (int i = 0; i < edge.num_inst(); ++i) {
        if (((trace->sel >> i) & 1u) && edge.mem_port(i).ce) {
          trace->cycles.push_back(edge.cycle());
          break;
        }
      }
    });

    // Reference run
    bench.arm(case_bound(bound));
    restore("reference run");
    trace->cycles.clear();
    const size_t changes = bench.changes.size();
    const uint64_t start = bench.seen_at(kCtrl, kStart);
    check(start != 0, "reference START refused");
    check(h.run_until([&h] { return h.done() && !h.busy(); }, 2 * bound), "reference run did not end");
    const auto gap = hand_over_gap(*trace, start);
    check(bench.changes.size() == changes + 1, "reference run changed o_mem_repair %zu times",
          bench.changes.size() - changes);
    update_at = bench.changes.size() > changes ? bench.changes[changes].first - start : 0;
    test_end = gap.first - start;
    retest_start = gap.second - start;
    bench.check_applied(captured, "reference run");
    check(gap.first != 0 && update_at > test_end && update_at < retest_start,
          "reference run: repair applied at %llu, outside the hand-over %llu to %llu",
          static_cast<unsigned long long>(update_at), static_cast<unsigned long long>(test_end),
          static_cast<unsigned long long>(retest_start));
    note("test pass ends %llu, repair applied %llu, retest pass starts %llu cycles after START",
         static_cast<unsigned long long>(test_end), static_cast<unsigned long long>(update_at),
         static_cast<unsigned long long>(retest_start));
    bench.check_port("reference run");
  }

  // The old repair, then a core reset, so that the chain is not valid
  void restore(const std::string& when) {
    if (!(bench_.applied() == old)) {
      bench_.timing(1, 2, 0);
      bench_.load(old_image.raw, when + ", old repair again");
    }
    h_.set_rst_n(false);
    h_.clock(3);
    h_.set_rst_n(true);
    bench_.reset_timing();
    h_.clock(4);
    bench_.wr(kInstSel, sel);
    bench_.wr(kMode, mode);
  }

  const uint32_t sel = (1u << 4) | (1u << 6);
  const uint32_t mode = kSrcUcode | kModeRetest;
  fuse::Image old_image;
  fuse::LoadResult old_model;
  std::vector<RepairWord> old;
  RetestPrediction r;
  std::vector<RepairWord> captured;
  uint64_t bound = 0;
  uint64_t test_end = 0;      // last access of the test pass, cycles after START is accepted
  uint64_t update_at = 0;     // o_mem_repair change
  uint64_t retest_start = 0;  // first access of the retest pass

 private:
  Bench& bench_;
  Harness& h_;
};

// PINS AND ACCESSES BY CYCLE

constexpr uint32_t kRaSearching = 1u << 1;
constexpr uint32_t kIrqAll = kIrqDone | kIrqError | kIrqStopped | kIrqFuse;
constexpr uint32_t kIrqRun = kIrqDone | kIrqError | kIrqStopped;

struct CyclePins {
  bool busy = false;
  bool done = false;
  bool irq = false;
  uint32_t test_mode = 0;
};

struct Access {
  uint64_t cycle = 0;
  int inst = 0;
  bool we = false;
  uint32_t addr = 0;
  bool operator==(const Access& other) const {
    return cycle == other.cycle && inst == other.inst && we == other.we && addr == other.addr;
  }
};

// o_busy, o_done and o_irq are read after the edge, so they are filed under the next
// cycle, numbered as PREADY is. The memory port and o_test_mode are sampled before the
// edge and filed under the cycle that it ends.
class PinTrace {
 public:
  PinTrace(Harness& h, uint32_t sel) : state_(std::make_shared<State>()) {
    state_->sel = sel;
    std::shared_ptr<State> state = state_;
    h.add_monitor([state](Harness& edge) {
      if (!state->armed) return;
      const uint64_t cycle = edge.cycle();
      uint32_t test_mode = 0;
      for (int i = 0; i < edge.num_inst(); ++i) {
        const MemPort& port = edge.mem_port(i);
        if (port.test_mode) test_mode |= 1u << i;
        if (((state->sel >> i) & 1u) && port.ce) state->accesses.push_back({cycle, i, port.we, port.addr});
      }
      state->at(cycle).test_mode = test_mode;
      CyclePins& next = state->at(cycle + 1);
      next.busy = edge.busy();
      next.done = edge.done();
      next.irq = edge.irq();
    });
  }

  void arm(uint64_t from) {
    state_->base = from;
    state_->levels.clear();
    state_->accesses.clear();
    state_->armed = true;
  }
  void disarm() { state_->armed = false; }
  uint64_t last() const { return state_->base + state_->levels.size() - 1; }

  CyclePins at(uint64_t cycle) const {
    if (cycle < state_->base || cycle - state_->base >= state_->levels.size()) return {};
    return state_->levels[cycle - state_->base];
  }

  // Accesses with their cycle counted from `start`
  std::vector<Access> accesses(uint64_t start) const {
    std::vector<Access> result;
    for (Access access : state_->accesses) {
      if (access.cycle < start) continue;
      access.cycle -= start;
      result.push_back(access);
    }
    return result;
  }

 private:
  struct State {
    bool armed = false;
    uint32_t sel = 0;
    uint64_t base = 0;
    std::vector<CyclePins> levels;
    std::vector<Access> accesses;
    CyclePins& at(uint64_t cycle) {
      if (cycle - base >= levels.size()) levels.resize(cycle - base + 1);
      return levels[cycle - base];
    }
  };
  std::shared_ptr<State> state_;
};

// Pins of a run accepted in cycle `start`, with the cycle in which done rose (0 if never)
uint64_t check_run_pins(const PinTrace& pins, uint64_t start, uint32_t sel, const std::string& when) {
  const char* text = when.c_str();
  uint64_t done = 0;
  for (uint64_t cycle = start; cycle <= pins.last() && done == 0; ++cycle) {
    if (pins.at(cycle).done) done = cycle;
  }
  check(done != 0, "%s: o_done never rose", text);
  if (done == 0) return 0;
  check(!pins.at(start - 1).busy && pins.at(start).busy, "%s: o_busy %d in the cycle before START "
        "was accepted and %d in that cycle", text, pins.at(start - 1).busy, pins.at(start).busy);
  uint64_t wrong = 0;
  for (uint64_t cycle = start; cycle < done && wrong == 0; ++cycle) {
    const CyclePins level = pins.at(cycle);
    if (!level.busy || level.done || level.irq) wrong = cycle;
  }
  check(wrong == 0, "%s: o_busy low, or o_done or o_irq high, %llu cycles after START, before done "
        "rose %llu cycles after START", text, static_cast<unsigned long long>(wrong - start),
        static_cast<unsigned long long>(done - start));
  check(!pins.at(done).busy && pins.at(done).irq, "%s: in the cycle done rose o_busy is %d and o_irq %d",
        text, pins.at(done).busy, pins.at(done).irq);

  for (int i = 0; i < 32; ++i) {
    if (!((sel >> i) & 1u)) continue;
    uint64_t rise = 0;
    uint64_t fall = 0;
    for (uint64_t cycle = start - 1; cycle <= pins.last(); ++cycle) {
      const bool high = (pins.at(cycle).test_mode >> i) & 1u;
      if (high && rise == 0) rise = cycle;
      if (!high && rise != 0 && fall == 0) fall = cycle;
    }
    check(rise >= start && rise <= start + 2, "%s: o_test_mode[%d] rose %lld cycles after START", text,
          i, static_cast<long long>(rise) - static_cast<long long>(start));
    check(fall >= done && fall <= done + 2, "%s: o_test_mode[%d] fell %lld cycles after done rose", text,
          i, static_cast<long long>(fall) - static_cast<long long>(done));
  }
  uint32_t unselected = 0;
  for (uint64_t cycle = start - 1; cycle <= pins.last(); ++cycle) unselected |= pins.at(cycle).test_mode & ~sel;
  check(unselected == 0, "%s: o_test_mode 0x%x on unselected instances", text, unselected);
  for (const Access& access : pins.accesses(start)) {
    if (!((pins.at(start + access.cycle).test_mode >> access.inst) & 1u)) {
      check(false, "%s: access of instance %d %llu cycles after START without test mode", text, access.inst,
            static_cast<unsigned long long>(access.cycle));
      break;
    }
  }
  return done;
}

// ABORT SWEEP OVER THE HAND-OVER

// A run without ABORT with one read performed `served` cycles after START is
// accepted. It returns the value of that cycle.
uint32_t read_in_run(Bench& bench, HandOver& hand, uint32_t addr, uint64_t served, const std::string& when) {
  Harness& h = *bench.h;
  const char* text = when.c_str();
  bench.arm(case_bound(hand.bound + fuse::load_cycles(hand.old_model, 1, 0, bench.chain_len)));
  hand.restore(when);
  const uint64_t start = bench.seen_at(kCtrl, kStart);
  check(start != 0, "%s: START refused", text);
  h.clock(start + served - kPerformLead - h.cycle());
  const size_t index = h.apb().post({false, addr});
  h.apb().wait_idle();
  const ApbBfm::Transfer read = h.apb().results()[index];
  const uint64_t performed = apb_performed(h, read);
  check(read.done && !read.slverr && performed == start + served,
        "%s: read performed %lld cycles after START, not %llu", text,
        static_cast<long long>(performed) - static_cast<long long>(start),
        static_cast<unsigned long long>(served));
  check(h.run_until([&h] { return h.done() && !h.busy(); }, 2 * hand.bound), "%s: no done", text);
  bench.wait_chain_idle();
  return read.rdata;
}

// The analysis may still be searching in the reads before v
bool open_ra_status_before_valid(uint32_t value) { return value == 0 || value == kRaSearching; }

// A field that an earlier ABORT left readable stays readable
bool open_verdict_before_valid(uint32_t field, bool readable_before) { return field == 3u && !readable_before; }

// Cycles counted from the cycle in which START is accepted: v, the first read of
// RA_STATUS.valid at 1, and the capture c = v + 2
struct HandOverCycles {
  uint64_t valid = 0;
  uint64_t capture = 0;
};

uint32_t chain_status_in_hand_over(uint64_t cycle, const HandOverCycles& at) {
  if (cycle <= at.valid) return 0;
  if (cycle <= at.capture) return kChainBusy;
  if (cycle == at.capture + 1) return kChainBusy | kChainCaptured | kChainValid;
  if (cycle < at.capture + 7) return kChainBusy | kChainValid;
  return kChainValid;
}

// From v on
uint32_t ra_status_in_hand_over(uint64_t cycle, const HandOverCycles& at) {
  return cycle <= at.capture + 7 ? kRaValid : kRaRetest;
}

// Stage of the hand-over for an ABORT accepted in cycle `abort`. A step given in the
// ABORT cycle completes, so an ABORT in c keeps the capture and one in c + 1 the update.
Stage stage_for_abort(uint64_t abort, uint64_t capture) {
  if (abort < capture) return kNoCapture;
  if (abort == capture) return kCaptured;
  if (abort < capture + 7) return kApplied;
  return kRetestStarted;
}

uint32_t chain_status_after_abort(Stage stage, uint32_t before_run) {
  if (stage == kNoCapture) return before_run;
  if (stage == kCaptured) return kChainCaptured | kChainValid;
  return kChainValid;
}

// Held records against the model, and the record after them reads 0. Empty when
// they agree.
std::string log_mismatch(Harness& h, const LogPrediction& log) {
  for (size_t r = 0; r < log.held.size() && r < kLogRecords; ++r) {
    const LogWords words = h.read_log_record(Master::kApb, static_cast<uint32_t>(r));
    const FailRecord seen = FailRecord::from_words(words);
    if (!((words[0] >> 31) & 1u) || !seen.same_fields(log.held[r])) {
      return "record " + std::to_string(r) + " reads " + seen.text() + ", model " + log.held[r].text();
    }
  }
  if (log.held.size() < kLogRecords) {
    const uint32_t next = static_cast<uint32_t>(log.held.size());
    const LogWords words = h.read_log_record(Master::kApb, next);
    for (const uint32_t word : words) {
      if (word != 0) return "record " + std::to_string(next) + " is not held and does not read 0";
    }
  }
  return "";
}

std::string cycles_text(const std::set<uint64_t>& cycles) {
  std::string text;
  for (const uint64_t cycle : cycles) text += " " + std::to_string(cycle);
  return text.empty() ? " none" : text;
}

void test_retest_abort_sweep() {
  Bench bench(601, 400000);
  Harness& h = *bench.h;
  HandOver hand(bench);
  PinTrace pins(h, hand.sel);
  const std::vector<RepairWord>& old = hand.old;
  const std::vector<RepairWord>& captured = hand.captured;
  const std::vector<RepairWord> cleared(h.num_inst());
  const RetestPrediction& r = hand.r;
  const uint32_t sel = hand.sel;
  const uint64_t bound = hand.bound;
  const uint64_t update_at = hand.update_at;
  const uint32_t test_verdicts = verdict_reg(r.test.verdict);
  const uint64_t first = hand.test_end - 4;
  const uint64_t last = hand.retest_start + 4;
  const uint64_t run_limit = bound + fuse::load_cycles(hand.old_model, 1, 0, bench.chain_len);
  const uint32_t test_fails = r.test.outcome.inst_fail;
  const LogPrediction& test_log = r.test.outcome.log;

  // The retest pass is clean in the model, so a retest pass cut short by ABORT reads no fail
  check(r.retest.outcome.inst_fail == 0 && r.retest.outcome.log.log_total == 0,
        "model: retest pass INST_FAIL 0x%x with %u records", r.retest.outcome.inst_fail,
        r.retest.outcome.log.log_total);

  // REFERENCE RUN WITH EVERY PIN
  bench.arm(case_bound(run_limit));
  hand.restore("pin reference run");
  bench.wr(kIrqStatus, kIrqAll);
  bench.wr(kIrqEn, kIrqRun);
  pins.arm(h.cycle());
  const size_t reference_from = bench.changes.size();
  const uint64_t reference_start = bench.seen_at(kCtrl, kStart);
  check(reference_start != 0, "pin reference run: START refused");
  check(h.run_until([&h] { return h.done() && !h.busy(); }, 2 * bound), "pin reference run: no done");
  bench.wait_chain_idle();
  h.clock(search_bound(h, sel) + 32);
  pins.disarm();
  const uint64_t reference_done = check_run_pins(pins, reference_start, sel, "pin reference run");
  const std::vector<Access> reference = pins.accesses(reference_start);
  size_t test_accesses = 0;
  while (test_accesses < reference.size() && reference[test_accesses].cycle <= hand.test_end) ++test_accesses;
  check(bench.changes.size() == reference_from + 1 &&
            bench.changes[reference_from].first == reference_start + update_at,
        "pin reference run: o_mem_repair did not change exactly once, %llu cycles after START",
        static_cast<unsigned long long>(update_at));
  {
    const uint32_t run_cycles = bench.rd(kRunCycles);
    const uint32_t status = bench.rd(kStatus);
    const uint32_t ra = bench.rd(kRaStatus);
    const uint32_t retest = bench.rd(kRetestVerdictLo);
    const uint32_t irq = bench.rd(kIrqStatus);
    const uint32_t expected = kStReady | kStDone | kStRaValid | kStRepairValid |
                              (r.retest.outcome.inst_fail ? kStFail : 0u);
    check(run_cycles == reference_done - reference_start, "pin reference run: RUN_CYCLES %u, done rose "
          "%llu cycles after START", run_cycles,
          static_cast<unsigned long long>(reference_done - reference_start));
    check(status == expected, "pin reference run: STATUS 0x%08x, expected 0x%08x", status, expected);
    check(ra == (kRaValid | kRaRetest), "pin reference run: RA_STATUS 0x%x, expected 0x%x", ra,
          kRaValid | kRaRetest);
    check(retest == verdict_reg(r.retest.verdict), "pin reference run: RETEST_VERDICT_LO 0x%08x, model "
          "0x%08x", retest, verdict_reg(r.retest.verdict));
    check(irq == kIrqDone, "pin reference run: IRQ_STATUS 0x%x, expected done only", irq);
  }

  // HAND-OVER CYCLES FROM READS IN RUNS WITHOUT ABORT
  const uint64_t probe_first = update_at - 12;
  const uint64_t probe_last = update_at + 5;
  const std::vector<std::pair<uint32_t, std::string>> probed = {
      {kRaStatus, "RA_STATUS"},
      {kChainStatus, "CHAIN_STATUS"},
      {kInstFail, "INST_FAIL"},
      {kLogCount, "LOG_COUNT"}};
  std::map<uint32_t, std::vector<uint32_t>> reads;
  for (uint64_t served = probe_first; served <= probe_last; ++served) {
    const std::string at = " read " + std::to_string(served) + " cycles after START";
    for (const auto& [addr, name] : probed) {
      reads[addr].push_back(read_in_run(bench, hand, addr, served, name + at));
    }
  }
  auto read_at = [&reads, probe_first](uint32_t addr, uint64_t served) {
    return reads[addr][served - probe_first];
  };
  for (const auto& [addr, name] : probed) {
    std::string text;
    for (const uint32_t value : reads[addr]) text += " " + std::to_string(value);
    note("%s read from %llu to %llu cycles after START:%s", name.c_str(),
         static_cast<unsigned long long>(probe_first), static_cast<unsigned long long>(probe_last),
         text.c_str());
  }

  // v from the RA_STATUS reads, then c = v + 2
  HandOverCycles at;
  for (uint64_t served = probe_first; served <= probe_last && at.valid == 0; ++served) {
    if (read_at(kRaStatus, served) & kRaValid) at.valid = served;
  }
  check(at.valid > probe_first, "RA_STATUS.valid read 1 %s", at.valid == 0 ? "in none of the reads" :
        "already in the first read");
  if (at.valid <= probe_first) at.valid = update_at - 7;
  at.capture = at.valid + 2;
  check(at.capture + 8 <= probe_last, "reads end %llu cycles after START, before c + 8 = %llu",
        static_cast<unsigned long long>(probe_last), static_cast<unsigned long long>(at.capture + 8));
  check(update_at == at.capture + 5, "RA_STATUS.valid read 1 from %llu cycles after START, so the update "
        "must change o_mem_repair in c + 5 = %llu, seen %llu", static_cast<unsigned long long>(at.valid),
        static_cast<unsigned long long>(at.capture + 5), static_cast<unsigned long long>(update_at));
  std::set<std::string> open_c7;  // INST_FAIL and LOG_COUNT in c + 7, open
  for (uint64_t served = probe_first; served <= probe_last; ++served) {
    const unsigned long long cycle = served;
    const uint32_t chain = read_at(kChainStatus, served);
    const uint32_t chain_want = chain_status_in_hand_over(served, at);
    check(chain == chain_want, "CHAIN_STATUS read %llu cycles after START, v = %llu: 0x%x, expected 0x%x",
          cycle, static_cast<unsigned long long>(at.valid), chain, chain_want);
    const uint32_t ra = read_at(kRaStatus, served);
    if (served < at.valid) {
      check(open_ra_status_before_valid(ra), "RA_STATUS read %llu cycles after START, before v: 0x%x, "
            "expected 0 or searching", cycle, ra);
      continue;
    }
    const uint32_t ra_want = ra_status_in_hand_over(served, at);
    check(ra == ra_want, "RA_STATUS read %llu cycles after START, v = %llu: 0x%x, expected 0x%x", cycle,
          static_cast<unsigned long long>(at.valid), ra, ra_want);
    const uint32_t inst_fail = read_at(kInstFail, served);
    const uint32_t log_count = read_at(kLogCount, served);
    if (served == at.capture + 7) {
      open_c7.insert("INST_FAIL " + std::to_string(inst_fail) + " LOG_COUNT " + std::to_string(log_count));
      continue;
    }
    const bool retest = served >= at.capture + 8;
    const uint32_t fails_want = retest ? 0u : test_fails;
    const uint32_t count_want = retest ? 0u : test_log.log_count;
    check(inst_fail == fails_want && log_count == count_want, "INST_FAIL 0x%x and LOG_COUNT %u read %llu "
          "cycles after START, v = %llu: expected 0x%x and %u", inst_fail, log_count, cycle,
          static_cast<unsigned long long>(at.valid), fails_want, count_want);
  }
  note("v %llu, capture %llu, update %llu, repair applied %llu, retest pass started %llu cycles after START",
       static_cast<unsigned long long>(at.valid), static_cast<unsigned long long>(at.capture),
       static_cast<unsigned long long>(at.capture + 1), static_cast<unsigned long long>(update_at),
       static_cast<unsigned long long>(at.capture + 7));
  for (const std::string& text : open_c7) note("in c + 7: %s (open)", text.c_str());

  // ABORT ACCEPTED IN EVERY CYCLE FROM THE END OF THE TEST PASS TO THE RETEST PASS
  const uint64_t capture = at.capture;
  std::string trail;  // stage seen for each ABORT cycle, x where the run was not aborted
  std::array<int, 4> count{};
  std::array<std::set<uint64_t>, 4> done_after{};  // cycles from ABORT to done, open
  std::set<uint64_t> retest_accesses;  // of the retest pass before the end, open
  uint32_t verdicts_seen = 0;  // instances whose test verdict an earlier ABORT left readable
  for (uint64_t offset = first; offset <= last; ++offset) {
    const std::string when = "ABORT accepted " + std::to_string(offset) + " cycles after START";
    const char* text = when.c_str();
    const Stage want = stage_for_abort(offset, capture);
    bench.arm(case_bound(run_limit));
    hand.restore(when);
    bench.wr(kIrqStatus, kIrqAll);
    bench.wr(kIrqEn, kIrqRun);
    const uint32_t chain_before = bench.rd(kChainStatus);
    pins.arm(h.cycle());
    const size_t from = bench.changes.size();
    const uint64_t rises = bench.done_rises;
    const uint64_t accepted = bench.seen_at(kCtrl, kStart);
    check(accepted != 0, "%s: START refused", text);
    h.clock(accepted + offset - kAcceptLead - h.cycle());
    const uint64_t abort_at = bench.seen_at(kCtrl, kAbort);
    check(abort_at == accepted + offset, "%s: the ABORT write was accepted %lld cycles after START", text,
          static_cast<long long>(abort_at) - static_cast<long long>(accepted));
    check(h.run_until([&h] { return h.done() && !h.busy(); }, 2 * bound), "%s: no done", text);
    bench.wait_chain_idle();
    h.clock(search_bound(h, sel) + 32);
    pins.disarm();

    // ABORT met a busy run, so it is taken
    check(pins.at(abort_at - 1).busy && pins.at(abort_at).busy,
          "%s: o_busy %d when the ABORT was performed and %d when it was accepted", text,
          pins.at(abort_at - 1).busy, pins.at(abort_at).busy);
    const uint64_t done = check_run_pins(pins, accepted, sel, when);
    check(bench.done_rises - rises == 1, "%s: o_done rose %llu times", text,
          static_cast<unsigned long long>(bench.done_rises - rises));

    // Registers after the run
    const uint32_t status = bench.rd(kStatus);
    const uint32_t run_cycles = bench.rd(kRunCycles);
    const uint32_t irq = bench.rd(kIrqStatus);
    const uint32_t ra = bench.rd(kRaStatus);
    const uint32_t verdicts = bench.rd(kRaVerdictLo);
    const uint32_t verdicts_hi = bench.rd(kRaVerdictHi);
    const uint32_t retest = bench.rd(kRetestVerdictLo);
    const uint32_t retest_hi = bench.rd(kRetestVerdictHi);
    const uint32_t inst_fail = bench.rd(kInstFail);
    const uint32_t chain = bench.rd(kChainStatus);
    const uint32_t log_count = bench.rd(kLogCount);
    const uint32_t log_total = bench.rd(kLogTotal);
    const uint32_t log_overflow = bench.rd(kLogOverflow);
    std::vector<uint32_t> fail_count;
    for (int i = 0; i < h.num_inst(); ++i) {
      fail_count.push_back(bench.rd(kFailCount + static_cast<uint32_t>(i)));
    }
    const std::vector<RepairWord> now = bench.applied();

    // Stage seen
    const bool aborted = (status & (kStBusy | kStDone | kStError | kStAborted)) == (kStDone | kStAborted);
    const bool updated = now == captured;
    const Stage before_update = (chain & kChainCaptured) ? kCaptured : kNoCapture;
    const Stage seen = (ra & kRaRetest) ? kRetestStarted : (updated ? kApplied : before_update);
    trail += aborted ? static_cast<char>('0' + seen) : 'x';
    ++count[seen];
    if (done != 0) done_after[seen].insert(done - abort_at);
    check(seen == want, "%s, capture given at %llu: expected \"%s\", seen \"%s\"", text,
          static_cast<unsigned long long>(capture), kStageNames[want], kStageNames[seen]);

    // Status, cycles and interrupt, exact
    const bool retest_pass = want == kRetestStarted;
    const uint32_t fails = retest_pass ? 0u : test_fails;
    const uint32_t expected = kStReady | kStDone | kStAborted | kStRepairValid | (fails ? kStFail : 0u);
    check(status == expected, "%s: STATUS 0x%08x, expected 0x%08x", text, status, expected);
    check(h.repair_valid(), "%s: o_repair_valid low", text);
    check(done == 0 || run_cycles == done - accepted, "%s: RUN_CYCLES %u, done rose %llu cycles after START",
          text, run_cycles, static_cast<unsigned long long>(done - accepted));
    check(irq == kIrqDone, "%s: IRQ_STATUS 0x%x, expected done only", text, irq);

    // Applied repair, changed in c + 5 and at most 4 cycles after the ABORT
    const bool applies = want >= kApplied;
    check(now == (applies ? captured : old), "%s: applied repair is the %s one, expected the %s one", text,
          updated ? "captured" : (now == old ? "old" : "neither old nor captured"),
          applies ? "captured" : "old");
    bench.check_changes(from, old, applies ? captured : old, when);
    if (bench.changes.size() > from) {
      const uint64_t change = bench.changes[from].first;
      check(change == accepted + capture + 5, "%s: o_mem_repair changed %llu cycles after START, expected "
            "c + 5 = %llu", text, static_cast<unsigned long long>(change - accepted),
            static_cast<unsigned long long>(capture + 5));
      check(change <= abort_at + 4, "%s: o_mem_repair changed %lld cycles after the ABORT, at most 4", text,
            static_cast<long long>(change) - static_cast<long long>(abort_at));
    }

    // Chain and analysis registers, exact
    const uint32_t chain_want = chain_status_after_abort(want, chain_before);
    check(chain == chain_want, "%s: CHAIN_STATUS 0x%x, expected 0x%x", text, chain, chain_want);
    const uint32_t ra_want = retest_pass ? kRaRetest : 0u;
    check(ra == ra_want, "%s: RA_STATUS 0x%x, expected 0x%x", text, ra, ra_want);
    check(retest == kAllNotRun && retest_hi == kAllNotRun && verdicts_hi == kAllNotRun,
          "%s: RETEST_VERDICT_LO 0x%08x, RETEST_VERDICT_HI 0x%08x, RA_VERDICT_HI 0x%08x, expected every field "
          "not run", text, retest, retest_hi, verdicts_hi);

    // Test verdicts, exact from v
    if (offset >= at.valid) {
      check(verdicts == test_verdicts, "%s: RA_VERDICT_LO 0x%08x, test pass 0x%08x", text, verdicts,
            test_verdicts);
    } else {
      for (int i = 0; i < 16; ++i) {
        const uint32_t field = verdict_field(verdicts, i);
        const uint32_t test_field = verdict_field(test_verdicts, i);
        const bool readable = field == test_field;
        check(readable || open_verdict_before_valid(field, (verdicts_seen >> i) & 1u),
              "%s: RA_VERDICT_LO instance %d reads %u, test pass %u%s", text, i, field, test_field,
              ((verdicts_seen >> i) & 1u) ? ", after an earlier ABORT left it readable" : "");
        if (readable) verdicts_seen |= 1u << i;
      }
    }

    // Fails of the pass that the run ended in, exact
    check(inst_fail == fails, "%s: INST_FAIL 0x%x, expected 0x%x", text, inst_fail, fails);
    for (int i = 0; i < h.num_inst(); ++i) {
      const uint32_t want_count = retest_pass ? 0u : r.test.outcome.fail_count[i];
      check(fail_count[i] == want_count, "%s: FAIL_COUNT[%d] %u, expected %u", text, i, fail_count[i],
            want_count);
    }
    const LogPrediction& log = retest_pass ? r.retest.outcome.log : test_log;
    check(log_count == log.log_count && log_total == log.log_total && log_overflow == log.log_overflow,
          "%s: LOG_COUNT %u LOG_TOTAL %u LOG_OVERFLOW %u, expected %u %u %u", text, log_count, log_total,
          log_overflow, log.log_count, log.log_total, log.log_overflow);
    const std::string records = log_mismatch(h, log);
    check(records.empty(), "%s: log %s", text, records.c_str());

    // Memory accesses, a prefix of the reference run
    const std::vector<Access> seen_accesses = pins.accesses(accepted);
    bool prefix = seen_accesses.size() <= reference.size();
    for (size_t k = 0; prefix && k < seen_accesses.size(); ++k) prefix = seen_accesses[k] == reference[k];
    check(prefix, "%s: the %zu memory accesses are not the first ones of the reference run", text,
          seen_accesses.size());
    if (offset > hand.test_end) {
      check(seen_accesses.size() >= test_accesses, "%s: %zu of the %zu test pass accesses made", text,
            seen_accesses.size(), test_accesses);
    }
    if (!retest_pass) {
      check(seen_accesses.size() <= test_accesses, "%s: %zu accesses after the test pass without a retest pass",
            text, seen_accesses.size() - test_accesses);
    } else if (seen_accesses.size() >= test_accesses) {
      retest_accesses.insert(seen_accesses.size() - test_accesses);
    }

    // PROGRAM stays refused. The segments hold what the run left, and a new CAPTURE
    // takes the applied words.
    expect_write_refused(h, kFuseCmd, kCmdProgram, "(PROGRAM after ABORT)");
    if (count[seen] == 1) {
      const std::vector<RepairWord>& segments =
          seen == kNoCapture ? cleared : (seen == kCaptured ? captured : now);
      check_segments(bench, segments, sel, when);
      chain_run(h, kCapture, when + ", CAPTURE");
      check_segments(bench, now, sel, when + ", CAPTURE after ABORT");
    }
    bench.check_port(when);
  }
  note("stages over %llu ABORT cycles: %d %d %d %d, by cycle from %llu: %s",
       static_cast<unsigned long long>(last - first + 1), count[0], count[1], count[2], count[3],
       static_cast<unsigned long long>(first), trail.c_str());
  for (int stage = 0; stage < 4; ++stage) {
    check(count[stage] > 0, "no ABORT cycle left the run at \"%s\"", kStageNames[stage]);
    note("\"%s\": done rose%s cycles after the ABORT (open)", kStageNames[stage],
         cycles_text(done_after[stage]).c_str());
  }
  note("retest pass accesses before the end after an ABORT in the retest pass:%s (open)",
       cycles_text(retest_accesses).c_str());
}

// Core reset swept over the retest hand-over: the run ends without done, the
// chain is cleared and invalid, and the applied repair is the old one or, where
// the update had reached the wrappers, the captured one for every instance
void test_retest_reset_sweep() {
  Bench bench(603, 400000);
  Harness& h = *bench.h;
  HandOver hand(bench);
  std::string trail;
  bool applied_before = false;
  for (uint64_t offset = hand.test_end - 2; offset <= hand.retest_start + 2;) {
    const std::string when = "core reset " + std::to_string(offset) + " cycles after START";
    bench.arm(case_bound(hand.bound + fuse::load_cycles(hand.old_model, 1, 0, bench.chain_len)));
    hand.restore(when);
    const size_t from = bench.changes.size();
    const uint64_t rises = bench.done_rises;
    const uint64_t accepted = bench.seen_at(kCtrl, kStart);
    check(accepted != 0, "%s: START refused", when.c_str());
    h.clock(accepted + offset - h.cycle());
    const FirstAccess first = core_reset_with_access(h);
    check_first_access(h, first, when);
    h.apb().clear_results();
    check(!h.busy() && !h.done(), "%s: o_busy %d o_done %d after the reset", when.c_str(), h.busy(),
          h.done());
    h.clock(hand.retest_start + 64);
    check(bench.done_rises == rises, "%s: o_done rose after the reset", when.c_str());
    check(bench.rd(kRaStatus) == 0, "%s: RA_STATUS 0x%x", when.c_str(), bench.rd(kRaStatus));
    check(bench.rd(kChainStatus) == 0, "%s: CHAIN_STATUS 0x%x", when.c_str(), bench.rd(kChainStatus));
    check(h.repair_valid(), "%s: o_repair_valid low", when.c_str());

    const bool updated = bench.applied() == hand.captured;
    check(updated || bench.applied() == hand.old, "%s: applied repair neither the old nor the "
          "captured one", when.c_str());
    bench.check_changes(from, hand.old, updated ? hand.captured : hand.old, when);
    if (updated && bench.changes.size() > from) {
      check(bench.changes[from].first - accepted == hand.update_at, "%s: repair applied %llu cycles "
            "after START, %llu without the reset", when.c_str(),
            static_cast<unsigned long long>(bench.changes[from].first - accepted),
            static_cast<unsigned long long>(hand.update_at));
    }
    check(!applied_before || updated, "%s: old repair kept, but an earlier reset found it applied",
          when.c_str());
    applied_before |= updated;
    trail += updated ? '1' : '0';
    expect_write_refused(h, kChainCtrl, kChainUpdate, (when + ", UPDATE").c_str());
    bench.check_port(when);

    // Every cycle near the update, every eighth elsewhere
    const bool near = offset + 12 >= hand.update_at && offset <= hand.update_at + 6;
    offset += near ? 1 : 8;
  }
  note("applied repair by reset cycle from %llu: %s",
       static_cast<unsigned long long>(hand.test_end - 2), trail.c_str());
}

// ABORT in the cycles of a run with INST_SEL = 0 (error 6), which changes
// nothing: the run ends with error 6, aborted 0 and RA_STATUS.valid set. Each run
// is repeated with the STATUS read placed in every cycle after the ABORT, so a
// one-cycle pulse of RA_STATUS.valid would be seen.
struct NoInstanceRun {
  uint64_t start = 0;   // PREADY of START
  uint64_t abort = 0;   // PREADY of ABORT
  uint64_t read = 0;    // PREADY of the STATUS read
  uint32_t status = 0;  // read value
  uint32_t final = 0;   // STATUS after the run
  uint64_t done_rise = 0;
};

NoInstanceRun no_instance_run(Bench& bench, uint32_t abort_gap, uint32_t read_gap, bool abort) {
  Harness& h = *bench.h;
  NoInstanceRun run;
  ApbBfm& apb = h.apb();
  apb.wait_idle();
  apb.clear_results();
  apb.idle_between = abort_gap;
  const size_t start = apb.post({true, kCtrl, kStart});
  const size_t second = apb.post({true, kCtrl, abort ? kAbort : 0u});
  const size_t read = apb.post({false, kStatus});
  const uint64_t rises = bench.done_rises;
  uint64_t done_rise = 0;
  bool switched = false;
  for (int k = 0; k < 200 && !apb.idle(); ++k) {
    const bool done_before = h.done();
    h.clock(1);
    if (!done_before && h.done() && done_rise == 0) done_rise = h.cycle();
    if (!switched && apb.results()[start].done) {
      apb.idle_between = read_gap;
      switched = true;
    }
  }
  apb.idle_between = 0;
  run.start = apb.results()[start].end_cycle;
  run.abort = apb.results()[second].end_cycle;
  run.read = apb.results()[read].end_cycle;
  run.status = apb.results()[read].rdata;
  for (int k = 0; k < 20 && done_rise == 0; ++k) {
    const bool done_before = h.done();
    h.clock(1);
    if (!done_before && h.done()) done_rise = h.cycle();
  }
  run.done_rise = done_rise;
  run.final = bench.rd(kStatus);
  check(bench.done_rises - rises == 1, "o_done rose %llu times in a run with INST_SEL = 0",
        static_cast<unsigned long long>(bench.done_rises - rises));
  return run;
}

void test_abort_no_instance() {
  Bench bench(602, 400000);
  Harness& h = *bench.h;
  bench.wr(kInstSel, 0);
  bench.wr(kMode, kMarchCm);

  // Without ABORT: error 6, RA_STATUS.valid set at once
  const NoInstanceRun plain = no_instance_run(bench, 0, 0, false);
  check((plain.final & (kStDone | kStError | kStAborted | kStRaValid)) == (kStDone | kStError | kStRaValid) &&
            ((plain.final >> 8) & 0xF) == 6,
        "STATUS 0x%08x after a run with INST_SEL = 0, expected done, error 6 and ra_valid", plain.final);
  const uint64_t length = plain.done_rise > plain.start ? plain.done_rise - plain.start : 0;
  note("run with INST_SEL = 0: o_done rose %llu cycles after the START write",
       static_cast<unsigned long long>(length));

  // ABORT from the first cycle an APB write can follow START to past done. The
  // checks are gathered per ABORT cycle, so one fault gives one line.
  std::map<std::string, int> outcomes;
  for (uint32_t abort_gap = 0; abort_gap <= length + 2; ++abort_gap) {
    bench.arm(case_bound(20000));
    uint64_t abort_offset = 0;
    uint32_t first_final = 0;
    bool both = false;
    bool other_code = false;
    bool valid_wrong = false;
    bool unstable = false;
    bool fell = false;
    bool risen = false;
    uint64_t fell_at = 0;
    for (uint32_t read_gap = 0; read_gap <= length + 6; ++read_gap) {
      const NoInstanceRun run = no_instance_run(bench, abort_gap, read_gap, true);
      abort_offset = run.abort - run.start;
      const bool aborted = run.final & kStAborted;
      const bool error = run.final & kStError;
      both |= aborted || !error;
      other_code |= error && ((run.final >> 8) & 0xF) != 6;
      valid_wrong |= !(run.final & kStRaValid);
      if (read_gap == 0) first_final = run.final;
      unstable |= (run.final & 0xF3F) != (first_final & 0xF3F);
      const bool valid = run.status & kStRaValid;
      if (risen && !valid && !fell) {
        fell = true;
        fell_at = run.read - run.start;
      }
      risen |= valid;
    }
    const unsigned long long at = abort_offset;
    check(!both, "ABORT %llu cycles after START: STATUS 0x%08x, expected error and aborted = 0",
          at, first_final);
    check(!other_code, "ABORT %llu cycles after START: STATUS 0x%08x, error code not 6", at, first_final);
    check(!valid_wrong, "ABORT %llu cycles after START: STATUS 0x%08x, ra_valid clear after error 6",
          at, first_final);
    check(!unstable, "ABORT %llu cycles after START: outcome differs between runs with the same "
          "ABORT cycle", at);
    check(!fell, "ABORT %llu cycles after START: ra_valid read 1, then 0 in cycle %llu after START",
          at, static_cast<unsigned long long>(fell_at));
    outcomes[std::to_string(abort_offset) + ((first_final & kStAborted) ? " aborted" : "") +
             ((first_final & kStError) ? " error" : "")]++;
  }
  std::string text;
  for (const auto& item : outcomes) text += " [" + item.first + "]";
  note("outcome by ABORT cycle after START:%s", text.c_str());

  // A retest run with INST_SEL = 0 captures and applies nothing
  const size_t from = bench.changes.size();
  bench.wr(kMode, kMarchCm | kModeRetest);
  const NoInstanceRun retest = no_instance_run(bench, 2, 0, true);
  h.clock(32);
  check((retest.final & (kStDone | kStError | kStAborted)) == (kStDone | kStError) &&
            ((retest.final >> 8) & 0xF) == 6,
        "STATUS 0x%08x after a retest run with INST_SEL = 0", retest.final);
  check(bench.changes.size() == from, "a retest run with INST_SEL = 0 changed o_mem_repair");
  check(bench.rd(kChainStatus) == 0 && bench.rd(kRaStatus) == kRaValid,
        "CHAIN_STATUS 0x%x, RA_STATUS 0x%x after a retest run with INST_SEL = 0",
        bench.rd(kChainStatus), bench.rd(kRaStatus));
  bench.check_port("ABORT with INST_SEL = 0");
}

// ABORT ACROSS THE SEAL
// The program of the hand-over without MODE.retest runs as one group, whose drain
// ends in cycle e = D - 2, D being the cycle in which done rises. An ABORT accepted
// before e leaves the pass unsealed, one accepted from e to D lets it seal while the
// run still ends aborted, and one performed in D has no effect.
void test_abort_at_seal() {
  Bench bench(604, 400000);
  Harness& h = *bench.h;
  HandOver hand(bench);
  PinTrace pins(h, hand.sel);
  const uint32_t sel = hand.sel;
  const uint32_t mode = kSrcUcode;
  const PassPrediction& pass = hand.r.test;
  const uint32_t verdicts_want = verdict_reg(pass.verdict);
  const uint32_t fail = pass.outcome.inst_fail ? kStFail : 0u;
  const uint64_t wait = search_bound(h, sel) + 32;
  const uint64_t run_limit = pass_bound(pass) + wait + fuse::load_cycles(hand.old_model, 1, 0, bench.chain_len);

  // Reference run
  bench.arm(case_bound(run_limit));
  hand.restore("seal reference run");
  bench.wr(kMode, mode);
  bench.wr(kIrqStatus, kIrqAll);
  bench.wr(kIrqEn, kIrqRun);
  pins.arm(h.cycle());
  const uint64_t reference_start = bench.seen_at(kCtrl, kStart);
  check(reference_start != 0, "seal reference run: START refused");
  check(h.run_until([&h] { return h.done() && !h.busy(); }, 2 * run_limit), "seal reference run: no done");
  h.clock(wait);
  pins.disarm();
  const uint64_t reference_done = check_run_pins(pins, reference_start, sel, "seal reference run");
  const uint64_t length = reference_done - reference_start;
  {
    const uint32_t status = bench.rd(kStatus);
    const uint32_t expected = kStReady | kStDone | kStRaValid | kStRepairValid | fail;
    check(status == expected, "seal reference run: STATUS 0x%08x, expected 0x%08x", status, expected);
    check(bench.rd(kRaStatus) == kRaValid, "seal reference run: RA_STATUS 0x%x", bench.rd(kRaStatus));
    check(bench.rd(kRaVerdictLo) == verdicts_want, "seal reference run: RA_VERDICT_LO 0x%08x, model 0x%08x",
          bench.rd(kRaVerdictLo), verdicts_want);
    check(bench.rd(kRunCycles) == length, "seal reference run: RUN_CYCLES %u, done rose %llu cycles after "
          "START", bench.rd(kRunCycles), static_cast<unsigned long long>(length));
  }

  // ABORT accepted in every cycle from the last slots to the cycle after done
  std::string trail;  // per ABORT cycle: n not run, s sealed, v valid analysis
  std::string moved;  // per ABORT cycle: cycles by which done moved against D
  for (uint64_t offset = length - 16; offset <= length + 1; ++offset) {
    const std::string when = "ABORT accepted " + std::to_string(offset) + " cycles after START, done in " +
                             std::to_string(length);
    const char* text = when.c_str();
    const bool performed_at_done = offset > length;
    const bool sealed = offset + 2 >= length;
    bench.arm(case_bound(run_limit));
    hand.restore(when);
    bench.wr(kMode, mode);
    bench.wr(kIrqStatus, kIrqAll);
    bench.wr(kIrqEn, kIrqRun);
    pins.arm(h.cycle());
    const uint64_t accepted = bench.seen_at(kCtrl, kStart);
    check(accepted != 0, "%s: START refused", text);
    h.clock(accepted + offset - kAcceptLead - h.cycle());
    const uint64_t abort_at = bench.seen_at(kCtrl, kAbort);
    check(abort_at == accepted + offset, "%s: the ABORT write was accepted %lld cycles after START", text,
          static_cast<long long>(abort_at) - static_cast<long long>(accepted));
    check(h.run_until([&h] { return h.done() && !h.busy(); }, 2 * run_limit), "%s: no done", text);
    h.clock(wait);
    pins.disarm();
    const uint64_t done = check_run_pins(pins, accepted, sel, when);
    moved += " " + (done == 0 ? std::string("-") : std::to_string(static_cast<int64_t>(done - accepted) -
                                                                  static_cast<int64_t>(length)));

    const uint32_t status = bench.rd(kStatus);
    const uint32_t ra = bench.rd(kRaStatus);
    const uint32_t verdicts = bench.rd(kRaVerdictLo);
    const uint32_t run_cycles = bench.rd(kRunCycles);
    const uint32_t inst_fail = bench.rd(kInstFail);
    const uint32_t irq = bench.rd(kIrqStatus);
    trail += (ra & kRaValid) ? 'v' : (verdicts == kAllNotRun ? 'n' : 's');

    const uint32_t expected =
        kStReady | kStDone | kStRepairValid | fail | (performed_at_done ? kStRaValid : kStAborted);
    check(status == expected, "%s: STATUS 0x%08x, expected 0x%08x", text, status, expected);
    const uint32_t ra_want = performed_at_done ? kRaValid : 0u;
    check(ra == ra_want, "%s: RA_STATUS 0x%x, expected 0x%x", text, ra, ra_want);
    const uint32_t verdicts_expected = sealed ? verdicts_want : kAllNotRun;
    check(verdicts == verdicts_expected, "%s: RA_VERDICT_LO 0x%08x, expected 0x%08x (pass %s)", text, verdicts,
          verdicts_expected, sealed ? "sealed" : "not sealed");
    check(inst_fail == pass.outcome.inst_fail, "%s: INST_FAIL 0x%x, model 0x%x", text, inst_fail,
          pass.outcome.inst_fail);
    check(done == 0 || run_cycles == done - accepted, "%s: RUN_CYCLES %u, done rose %llu cycles after START",
          text, run_cycles, static_cast<unsigned long long>(done - accepted));
    check(irq == kIrqDone, "%s: IRQ_STATUS 0x%x, expected done only", text, irq);
    bench.check_port(when);
  }
  note("done rose %llu cycles after START without ABORT, analysis by ABORT cycle from %llu: %s",
       static_cast<unsigned long long>(length), static_cast<unsigned long long>(length - 16), trail.c_str());
  note("done moved against D by ABORT cycle from %llu:%s (open)", static_cast<unsigned long long>(length - 16),
       moved.c_str());
}

}  // namespace

// SUITE

int main(int argc, char** argv) {
  const std::vector<Case> fuse_tests = {
      {"last_record_wins", test_last_record_wins},
      {"record_top_bits", test_record_top_bits},
      {"record_order", test_record_order},
      {"retest_program", test_retest_program},
      {"chain_status_during_fuse", test_chain_status_during_fuse},
      {"program_first_last", test_program_first_last},
  };
  const std::vector<Case> reset_tests = {
      {"core_reset_rotation", [] { test_core_reset_rotation(true); }},
      {"core_reset_tap_update", test_core_reset_tap_update},
      {"tap_reset_rotation", [] { test_tap_reset_rotation(true); }},
      {"core_reset_load", test_core_reset_load},
      {"power_on_load_resets", [] { test_power_on_load_resets(true); }},
      {"core_reset_program", test_core_reset_program},
      {"tap_reset_load_program", test_tap_reset_load_program},
      {"retest_reset_sweep", test_retest_reset_sweep},
  };
  const std::vector<Case> reset_max_tests = {
      {"max_core_reset_rotation", [] { test_core_reset_rotation(false); }},
      {"max_tap_reset_rotation", [] { test_tap_reset_rotation(false); }},
      {"max_power_on_load_resets", [] { test_power_on_load_resets(false); }},
  };
  const std::vector<Case> abort_tests = {
      {"retest_abort_sweep", test_retest_abort_sweep},
      {"abort_no_instance", test_abort_no_instance},
      {"abort_at_seal", test_abort_at_seal},
  };
  const std::vector<CaseGroup> groups = {{"fuse", fuse_tests},
                                         {"reset", reset_tests},
                                         {"reset_max", reset_max_tests},
                                         {"abort", abort_tests}};
  return run_selected(Arguments(argc, argv).names(), cases_of(groups), groups);
}

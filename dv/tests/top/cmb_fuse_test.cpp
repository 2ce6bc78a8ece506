#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <iterator>
#include <memory>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "cmb_fuse_image.h"
#include "cmb_harness.h"
#include "cmb_repair_common.h"
#include "cmb_test_common.h"

using namespace cmb;
using namespace cmb::test;

namespace {

std::string repair_text(const RepairWord& word) {
  const Bits packed = word.packed();
  char text[64];
  std::snprintf(text, sizeof(text), "%08llx_%016llx", static_cast<unsigned long long>(packed.w[1]),
                static_cast<unsigned long long>(packed.w[0]));
  return text;
}

// BENCH
// One harness of the default build with the fuse macro model checked on every
// edge, a watchdog and a record of the cycles in which o_mem_repair changed.
class Bench {
 public:
  Bench(uint64_t seed, uint64_t watchdog_cycles) : h(std::make_unique<Harness>(seed)) {
    Harness& harness = *h;
    for (int i = 0; i < harness.num_inst(); ++i) {
      spares.push_back({harness.shape(i).spare_rows, harness.shape(i).spare_cols});
    }
    chain_len = fuse::chain_length(spares);
    watchdog_ = watchdog_cycles;
    add_watchdog(harness, &watchdog_);
    last_repair_.resize(harness.num_inst());
    harness.add_monitor([this](Harness& edge) {
      bool changed = false;
      for (int i = 0; i < edge.num_inst(); ++i) {
        if (!(edge.mem_port(i).repair == last_repair_[i])) changed = true;
        last_repair_[i] = edge.mem_port(i).repair;
      }
      if (changed) repair_changes.push_back(edge.cycle());
    });

    // Start from reset with the macro model at the reset timing
    harness.clock(4);
    fuse().clear();
    fuse().log_reads = true;
    fuse().sense_cycles = kFuseSenseReset;
    fuse().pulse_cycles = kFusePulseReset;
    harness.reset_all();
    wait_idle();
    repair_changes.clear();
    assertions_ = harness.assertion_errors();
    if (assertions_ != 0) {
      note("%llu assertion errors before the end of the first power-on load",
           static_cast<unsigned long long>(assertions_));
    }
  }

  ~Bench() { case_cycles = h->cycle(); }

  std::unique_ptr<Harness> h;
  std::vector<fuse::InstSpares> spares;
  uint32_t chain_len = 0;
  uint64_t longest_load = 0;             // busy cycles of the longest LOAD
  std::vector<uint64_t> repair_changes;  // cycles in which any o_mem_repair changed
  size_t release_changes = 0;            // entries of repair_changes at the last i_por_n release
  std::optional<size_t> read_from;       // read log entry at which the load to check began

  FuseBfm& fuse() { return h->fuse(); }

  uint32_t rd(uint32_t addr) { return read_ok(*h, Master::kApb, addr); }
  void wr(uint32_t addr, uint32_t data) { write_ok(*h, Master::kApb, addr, data); }
  bool refused(uint32_t addr, uint32_t data) { return write_refused(*h, Master::kApb, addr, data); }

  void timing(uint32_t sense, uint32_t pulse, uint32_t retry) {
    set_fuse_timing(*h, sense, pulse, retry);
    sense_ = sense;
    retry_ = retry;
  }

  // Polls FUSE_STATUS until busy falls
  uint32_t wait_idle(uint64_t limit = 2000000) {
    const uint64_t end = h->cycle() + limit;
    uint32_t status = rd(kFuseStatus);
    while (status & kFsBusy) {
      if (h->cycle() > end) {
        check(false, "fuse controller busy for %llu cycles",
              static_cast<unsigned long long>(limit));
        break;
      }
      h->clock(24);
      status = rd(kFuseStatus);
    }
    return status;
  }

  // Fuse command, false when refused
  bool command(uint32_t bits, uint32_t* status = nullptr) {
    if (refused(kFuseCmd, bits)) return false;
    const uint32_t done = wait_idle();
    if (status) *status = done;
    return true;
  }

  // i_por_n pulse, the power-on load runs at the reset timing
  void power_cycle(bool wait = true) {
    read_from = fuse().read_log.size();
    h->set_por_n(false);
    h->clock(3);
    bool cleared = !h->repair_valid();
    for (int i = 0; i < h->num_inst(); ++i) cleared &= h->mem_port(i).repair == RepairWord();
    check(cleared, "o_mem_repair or o_repair_valid not cleared in power-on reset");
    reset_timing();
    h->clock(2);
    h->set_por_n(true);
    release_changes = repair_changes.size();
    if (wait) wait_idle();
  }

  // Timing registers and macro model back at their reset values
  void reset_timing() {
    fuse().sense_cycles = kFuseSenseReset;
    fuse().pulse_cycles = kFusePulseReset;
    sense_ = kFuseSenseReset;
    retry_ = kRetryReset;
  }

  // LOAD with its busy time. FUSE_STATUS.busy falls in the cycle in which
  // IRQ_STATUS.fuse is set, which o_irq shows while IRQ_EN.fuse is set, so the
  // count runs from the cycle after the write to that cycle. Returns ~0 when LOAD
  // was refused.
  uint64_t timed_load() {
    wr(kIrqStatus, kIrqFuse);
    wr(kIrqEn, kIrqFuse);
    read_from = fuse().read_log.size();
    const size_t index = h->apb().post({true, kFuseCmd, kCmdLoad});
    h->apb().wait_idle();
    const ApbBfm::Transfer write = h->apb().results()[index];
    h->apb().clear_results();
    if (!write.done || write.slverr || write.timeout) {
      wr(kIrqEn, 0);
      return ~uint64_t(0);
    }
    const bool ended = h->run_until([this] { return h->irq(); }, 4000000);
    check(ended, "fuse controller busy for 4,000,000 cycles");
    const uint64_t busy = h->cycle() - write.end_cycle - 1;
    wr(kIrqEn, 0);
    return busy;
  }

  std::vector<RepairWord> applied() const {
    std::vector<RepairWord> words;
    for (int i = 0; i < h->num_inst(); ++i) words.push_back(h->mem_port(i).repair);
    return words;
  }

  // Checks the outcome of the load that just ended against the model
  void check_load(const fuse::LoadResult& model, const std::vector<RepairWord>& before,
                  bool valid_before, bool power_on, size_t changes_before,
                  const std::string& label) {
    const uint32_t status = rd(kFuseStatus);
    const uint32_t image = rd(kFuseImage);
    const bool corrupt = model.corrupt();
    const bool good = model.image == fuse::LoadResult::Class::kGood;
    const bool blank = model.image == fuse::LoadResult::Class::kBlank;
    const char* text = label.c_str();
    const char* reason = model.reason.c_str();
    check(!(status & (kFsBusy | kFsPending)), "%s: FUSE_STATUS 0x%04x busy or pending", text,
          status);
    check(((status & kFsBlank) != 0) == blank && ((status & kFsCorrupt) != 0) == corrupt &&
              ((status & kFsApplied) != 0) == good,
          "%s: FUSE_STATUS 0x%04x, model %s %s", text, status,
          corrupt ? "corrupt" : (good ? "good" : "blank"), reason);
    if (!corrupt) {
      check(((status & kFsInterrupted) != 0) == model.interrupted &&
                ((status & kFsVoid) != 0) == model.void_word,
            "%s: FUSE_STATUS 0x%04x, model interrupted %d void %d", text, status, model.interrupted,
            model.void_word);
      check(image == model.fuse_image_reg(), "%s: FUSE_IMAGE 0x%08x, model 0x%08x", text, image,
            model.fuse_image_reg());
    } else {
      check((image >> 16) == 0, "%s: FUSE_IMAGE 0x%08x counts segments of a corrupt image", text,
            image);
    }
    const uint32_t attempts = corrupt ? (retry_ & 0xF) + 1 : 1;
    if (attempts <= 15) {
      check(attempts_of(status) == attempts, "%s: %u attempts, expected %u", text,
            attempts_of(status), attempts);
    } else {
      note("%s: 16 attempts read back as %u in the 4-bit field", text, attempts_of(status));
    }
    if (read_from && !corrupt) check_reads(model, *read_from, label);
    read_from.reset();

    // Applied repair
    const std::vector<RepairWord> now = applied();
    const std::vector<RepairWord> zero(now.size());
    const std::vector<RepairWord>& expected =
        good ? model.applied : ((corrupt && !power_on) ? before : zero);
    if (good || corrupt || power_on) {
      for (size_t i = 0; i < now.size(); ++i) {
        check(now[i] == expected[i], "%s: o_mem_repair[%zu] %s, expected %s (model %s)", text, i,
              repair_text(now[i]).c_str(), repair_text(expected[i]).c_str(),
              corrupt ? reason : "applied");
      }
    }
    const size_t changes = repair_changes.size() - changes_before;
    check(changes <= 1, "%s: o_mem_repair changed in %zu cycles during the load", text, changes);
    if (corrupt && !power_on) check(changes == 0, "%s: corrupt load changed o_mem_repair", text);

    const bool valid = (good || blank) ? true : (power_on ? false : valid_before);
    check(h->repair_valid() == valid, "%s: o_repair_valid %d, expected %d", text, h->repair_valid(),
          valid);

    // Every attempt clears the chain, and only a good image ends with an update
    const uint32_t chain = rd(kChainStatus);
    check(chain == (good ? kChainValid : 0u), "%s: CHAIN_STATUS 0x%x after the load, expected 0x%x",
          text, chain, good ? kChainValid : 0u);
    check_irq(label);
    check_port(label);
  }

  // The one attempt of a blank or good image senses the words of the walk once
  // each, so the body of an interrupted segment is never sensed
  void check_reads(const fuse::LoadResult& model, size_t from, const std::string& label) {
    std::vector<uint32_t> sensed;
    for (size_t k = from; k < fuse().read_log.size(); ++k) {
      sensed.push_back(fuse().read_log[k].second);
    }
    std::vector<uint32_t> expected = model.read;
    std::sort(sensed.begin(), sensed.end());
    std::sort(expected.begin(), expected.end());
    if (sensed == expected) return;
    std::vector<uint32_t> extra;
    std::vector<uint32_t> missing;
    std::set_difference(sensed.begin(), sensed.end(), expected.begin(), expected.end(),
                        std::back_inserter(extra));
    std::set_difference(expected.begin(), expected.end(), sensed.begin(), sensed.end(),
                        std::back_inserter(missing));
    check(false, "%s: %zu words sensed, expected %zu, first extra %d, first missing %d",
          label.c_str(), sensed.size(), expected.size(), extra.empty() ? -1 : int(extra[0]),
          missing.empty() ? -1 : int(missing[0]));
  }

  // IRQ_STATUS.fuse set by the end of a command or load, cleared by writing 1
  void check_irq(const std::string& label) {
    const uint32_t irq = rd(kIrqStatus);
    check(irq & kIrqFuse, "%s: IRQ_STATUS.fuse not set (0x%x)", label.c_str(), irq);
    wr(kIrqStatus, kIrqFuse);
  }

  void check_port(const std::string& label) {
    if (fuse().violations != reported_violations_) {
      for (size_t k = reported_log_; k < fuse().violation_log.size(); ++k) {
        check(false, "%s: fuse port rule: %s", label.c_str(), fuse().violation_log[k].c_str());
      }
      check(fuse().violations == reported_violations_, "%s: %llu fuse port violations",
            label.c_str(),
            static_cast<unsigned long long>(fuse().violations - reported_violations_));
      reported_violations_ = fuse().violations;
      reported_log_ = fuse().violation_log.size();
    }
    check(fuse().redundant_pulses == 0, "%s: %llu pulses on bits already set", label.c_str(),
          static_cast<unsigned long long>(fuse().redundant_pulses));
    check(h->assertion_errors() == assertions_, "%s: %llu assertion errors", label.c_str(),
          static_cast<unsigned long long>(h->assertion_errors() - assertions_));
    assertions_ = h->assertion_errors();
  }

  // LOAD command on the array given, checked against the model
  fuse::LoadResult load_and_check(const fuse::Array& array, const std::string& label) {
    fuse().array = array;
    const fuse::LoadResult model = fuse::load(array, spares);
    const std::vector<RepairWord> before = applied();
    const bool valid = h->repair_valid();
    const size_t changes = repair_changes.size();
    const uint64_t busy = timed_load();
    check(busy != ~uint64_t(0), "%s: LOAD refused", label.c_str());
    const uint64_t bound = fuse::load_cycles(model, sense_, retry_, chain_len);
    check(busy == ~uint64_t(0) || busy <= bound, "%s: LOAD busy at least %llu cycles, bound %llu",
          label.c_str(), static_cast<unsigned long long>(busy),
          static_cast<unsigned long long>(bound));
    longest_load = std::max(longest_load, busy == ~uint64_t(0) ? 0 : busy);
    check_load(model, before, valid, false, changes, label);
    return model;
  }

  // RECOVER burns a partial header to all ones. Pulses on bits already set
  // are noted, because only PROGRAM states that it pulses target bits at 0.
  bool recover(uint32_t* status) {
    const uint64_t redundant = fuse().redundant_pulses;
    const bool accepted = command(kCmdRecover, status);
    if (fuse().redundant_pulses != redundant) {
      note("RECOVER pulsed %llu bits that were already set",
           static_cast<unsigned long long>(fuse().redundant_pulses - redundant));
      fuse().redundant_pulses = redundant;
    }
    return accepted;
  }

  // Power-on load of the array given, checked against the model
  fuse::LoadResult power_on_and_check(const fuse::Array& array, const std::string& label) {
    fuse().array = array;
    const fuse::LoadResult model = fuse::load(array, spares);
    power_cycle();
    check_load(model, {}, false, true, release_changes, label);
    return model;
  }

  // Run of March C- and its repair analysis
  void run_analysis(uint32_t inst_sel) {
    RunSpec spec;
    spec.mode = kMarchCm;
    spec.inst_sel = inst_sel;
    spec.timeout_cycles = 400000;
    const RunResult result = h->run(spec);
    check(!result.start_refused && !result.timeout, "run on 0x%x: refused %d, timeout %d", inst_sel,
          result.start_refused, result.timeout);
    const uint64_t end = h->cycle() + 20000;
    while (!(rd(kRaStatus) & 1u)) {
      if (h->cycle() > end) {
        check(false, "RA_STATUS.valid not set after the run on 0x%x", inst_sel);
        return;
      }
      h->clock(16);
    }
  }

  uint32_t verdict(int inst) { return (rd(kRaVerdictLo) >> (2 * inst)) & 3u; }

  // Words of the selected instances through CAPTURE and one SHIFT each
  std::vector<RepairWord> chain_words(uint32_t inst_sel) {
    std::vector<RepairWord> words(h->num_inst());
    chain_run(*h, kCapture, "CAPTURE to read the repair words");
    for (int i = 0; i < h->num_inst(); ++i) {
      if ((inst_sel >> i) & 1u) words[i] = chain_shift(*h, static_cast<uint32_t>(i));
    }
    return words;
  }

 private:
  uint64_t watchdog_ = 0;
  std::vector<RepairWord> last_repair_;
  uint32_t sense_ = kFuseSenseReset;
  uint32_t retry_ = kRetryReset;
  uint64_t reported_violations_ = 0;
  size_t reported_log_ = 0;
  uint64_t assertions_ = 0;
};

// IMAGES
struct TestImage {
  fuse::Image image;
  std::vector<std::vector<fuse::Record>> segments;
};

TestImage random_image(Harness& h, int segments, uint64_t seed) {
  TestImage test;
  uint64_t rng = seed;
  for (int s = 0; s < segments; ++s) {
    test.segments.push_back(random_segment(h, rng));
    test.image.append(test.segments.back());
  }
  return test;
}

// The four flips of data bit j and its three check bits form a codeword
std::vector<int> codeword_flips(int data_bit) {
  std::vector<int> bits{data_bit};
  for (int c = 0; c < fuse::kCheckBits; ++c) {
    if ((fuse::column(data_bit) >> c) & 1u) bits.push_back(fuse::kDataBits + c);
  }
  return bits;
}

// The eight images of the sweeps, one to eight segments each
std::vector<TestImage> sweep_images(Harness& h) {
  std::vector<TestImage> images;
  for (int n = 1; n <= 8; ++n) images.push_back(random_image(h, n, 0xF05E0000u + n));
  return images;
}

// Word positions of a sweep: the image, the first blank word and the last word
std::vector<uint32_t> sweep_positions(const fuse::Image& image) {
  std::vector<uint32_t> positions;
  for (uint32_t w = 0; w <= image.end && w < fuse::kWords; ++w) positions.push_back(w);
  if (positions.back() != fuse::kWords - 1) positions.push_back(fuse::kWords - 1);
  return positions;
}

// LOAD CASES

// The macro model on its own, driven edge by edge
void test_macro_model() {
  FuseBfm bfm;
  bfm.sense_cycles = 3;
  bfm.pulse_cycles = 2;
  bfm.array[5] = 0x12345;
  uint64_t cycle = 0;
  const uint64_t noise = 0x5A5A5A5A5Aull;
  const auto edge = [&](uint32_t addr, bool sense, bool pgm, uint32_t bit, bool reset) {
    bfm.on_edge(addr, sense, pgm, bit, reset, noise, ++cycle);
  };
  const auto idle = [&](int cycles) {
    for (int k = 0; k < cycles; ++k) edge(0, false, false, 0, false);
  };
  const auto expect = [&](uint64_t violations, const char* what) {
    check(bfm.violations == violations, "%s: %llu violations, expected %llu", what,
          static_cast<unsigned long long>(bfm.violations),
          static_cast<unsigned long long>(violations));
  };
  idle(4);

  // Read: data only in the last strobe cycle
  uint64_t seen[3];
  for (int k = 0; k < 3; ++k) {
    seen[k] = bfm.rdata(5, true);
    edge(5, true, false, 0, false);
  }
  idle(1);
  check(seen[0] != 0x12345 && seen[1] != 0x12345 && seen[2] == 0x12345 && bfm.sense_reads == 1,
        "read data %llx %llx %llx", static_cast<unsigned long long>(seen[0]),
        static_cast<unsigned long long>(seen[1]), static_cast<unsigned long long>(seen[2]));
  check(bfm.rdata(5, false) != 0x12345, "read data outside the strobe");
  expect(0, "legal read");

  // Strobe too short, too long, moving address
  edge(5, true, false, 0, false);
  edge(5, true, false, 0, false);
  idle(1);
  expect(1, "short strobe");
  for (int k = 0; k < 4; ++k) edge(5, true, false, 0, false);
  idle(1);
  expect(2, "long strobe");
  edge(5, true, false, 0, false);
  edge(6, true, false, 0, false);
  edge(6, true, false, 0, false);
  idle(1);
  expect(3, "address change");

  // Sense and program together, and without a low cycle between
  edge(5, true, true, 0, false);
  idle(2);
  check(bfm.violations >= 4, "sense and program together not flagged");
  const uint64_t after_overlap = bfm.violations;
  for (int k = 0; k < 3; ++k) edge(5, true, false, 0, false);
  edge(5, false, true, 1, false);
  edge(5, false, true, 1, false);
  idle(1);
  expect(after_overlap + 1, "no low cycle");

  // Pulses: a full one blows, a second one is redundant, a long one is flagged
  const uint64_t base = bfm.violations;
  bfm.array[7] = 0;
  edge(7, false, true, 3, false);
  edge(7, false, true, 3, false);
  idle(1);
  check(bfm.array[7] == 0x8 && bfm.pulses == 2, "full pulse: word %llx",
        static_cast<unsigned long long>(bfm.array[7]));
  edge(7, false, true, 3, false);
  edge(7, false, true, 3, false);
  idle(1);
  check(bfm.redundant_pulses == 1, "redundant pulse not counted");
  for (int k = 0; k < 3; ++k) edge(7, false, true, 4, false);
  idle(1);
  expect(base + 1, "long pulse");
  edge(7, false, true, 5, false);
  edge(7, false, true, 6, false);
  idle(1);
  expect(base + 2, "bit change during a pulse");

  // A pulse cut by a reset blows nothing and is no breach, one inside it is
  bfm.array[8] = 0;
  edge(8, false, true, 2, true);
  edge(8, false, false, 0, true);
  idle(3);
  check(bfm.cut_pulses == 1 && bfm.array[8] == 0, "cut pulse");
  expect(base + 2, "cut pulse");
  edge(0, false, false, 0, true);
  edge(8, false, true, 2, true);
  edge(8, false, true, 2, false);
  idle(3);
  check(bfm.violations > base + 2, "pulse in reset not flagged");
  const uint64_t after_reset = bfm.violations;
  edge(0, false, false, 0, true);
  edge(0, false, false, 0, false);
  edge(0, false, false, 0, false);
  edge(9, true, false, 0, false);
  idle(3);
  check(bfm.violations > after_reset, "sense in the second cycle after release not flagged");

  // Weak bit, stray bit and read error
  bfm.violations = 0;
  bfm.weak[{10, 0}] = 2;
  bfm.stray[{10, 1}] = 30;
  for (int pulse = 0; pulse < 2; ++pulse) {
    edge(10, false, true, 0, false);
    edge(10, false, true, 0, false);
    idle(1);
    check(((bfm.array[10] & 1u) != 0) == (pulse == 1), "weak bit after pulse %d", pulse + 1);
  }
  edge(10, false, true, 1, false);
  edge(10, false, true, 1, false);
  idle(1);
  check(bfm.array[10] == ((uint64_t(1) << 30) | 3), "stray bit: word %llx",
        static_cast<unsigned long long>(bfm.array[10]));
  bfm.read_errors[10] = {0x100, 1};
  for (int read = 0; read < 2; ++read) {
    uint64_t value = 0;
    for (int k = 0; k < 3; ++k) {
      value = bfm.rdata(10, true);
      edge(10, true, false, 0, false);
    }
    idle(1);
    check(value == (bfm.array[10] ^ (read == 0 ? 0x100 : 0)), "read error on read %d", read + 1);
  }
  expect(0, "weak, stray and read error");

  // Stuck bit
  bfm.stuck.insert({11, 4});
  const uint64_t pulses = bfm.pulses;
  for (int pulse = 0; pulse < 3; ++pulse) {
    edge(11, false, true, 4, false);
    edge(11, false, true, 4, false);
    idle(1);
  }
  check(bfm.array[11] == 0 && bfm.pulses == pulses + 3 && bfm.redundant_pulses == 1,
        "stuck bit: word %llx after three pulses", static_cast<unsigned long long>(bfm.array[11]));
  expect(0, "stuck bit");
}

void test_por_blank() {
  Bench bench(1, 200000);
  const fuse::Array blank{};
  bench.check_load(fuse::load(blank, bench.spares), {}, false, true, 0, "power-on, blank array");
  check(bench.fuse().sense_reads >= fuse::kWords, "power-on load sensed %llu words",
        static_cast<unsigned long long>(bench.fuse().sense_reads));

  // While the power-on load runs, FUSE_STATUS shows busy and pending and the
  // load results that only i_por_n clears are still 0
  bench.h->set_por_n(false);
  bench.h->clock(4);
  bench.h->set_por_n(true);
  bench.h->clock(20);
  const uint32_t during = bench.rd(kFuseStatus);
  check((during & 0x3u) == 0x3u && (during & 0xFFCu) == 0,
        "FUSE_STATUS 0x%08x during the power-on load", during);
  bench.wait_idle();

  // Blank words keep their class with one bit set
  fuse::Array single{};
  for (int w = 0; w < fuse::kWords; ++w) single[w] = uint64_t(1) << ((w * 7) % fuse::kWordBits);
  bench.power_on_and_check(single, "power-on, one bit in every word");
  bench.timing(1, 2, 0);
  bench.load_and_check(single, "LOAD, one bit in every word");
  bench.load_and_check(blank, "LOAD, blank array");
  check(result_of(bench.rd(kFuseStatus)) == kResOk, "LOAD result %u",
        result_of(bench.rd(kFuseStatus)));
}

void test_all_ones() {
  Bench bench(2, 400000);
  fuse::Array ones;
  ones.fill(fuse::kWordMask);
  bench.power_on_and_check(ones, "power-on, all-one array");
  check(!bench.h->repair_valid(), "o_repair_valid after a corrupt power-on load");
  bench.timing(2, 2, 1);
  bench.load_and_check(ones, "LOAD, all-one array");
  check(result_of(bench.rd(kFuseStatus)) == kResCorrupt,
        "FUSE_STATUS.result after LOAD of a corrupt image: %u", result_of(bench.rd(kFuseStatus)));

  // Void words with a single bit clear are still void
  fuse::Array almost = ones;
  for (int w = 0; w < fuse::kWords; ++w) almost[w] ^= uint64_t(1) << (w % fuse::kWordBits);
  bench.load_and_check(almost, "LOAD, one bit clear in every word");

  // A good image after the corrupt ones raises o_repair_valid
  const TestImage good = random_image(*bench.h, 2, 77);
  bench.load_and_check(good.image.raw, "LOAD, good image after corrupt ones");
  check(bench.h->repair_valid(), "o_repair_valid after a good LOAD");
}

// Every word of each image, blank tail included, with one bit flipped
void test_single_flips() {
  Bench bench(3, 6000000);
  const std::vector<TestImage> images = sweep_images(*bench.h);
  bench.timing(1, 2, 0);
  int tried = 0;
  for (int variant = 0; variant < fuse::kWordBits; ++variant) {
    for (size_t n = 0; n < images.size(); ++n) {
      fuse::Array array = images[n].image.raw;
      for (int w = 0; w < fuse::kWords; ++w)
        array[w] ^= uint64_t(1) << ((variant + 5 * w) % fuse::kWordBits);
      const fuse::LoadResult clean = fuse::load(images[n].image.raw, bench.spares);
      const fuse::LoadResult model = fuse::load(array, bench.spares);
      check(model.image == fuse::LoadResult::Class::kGood && model.applied == clean.applied &&
                model.fuse_image_reg() == clean.fuse_image_reg(),
            "model: image %zu variant %d does not read back exactly: %s", n + 1, variant,
            model.reason.c_str());
      const std::vector<RepairWord> merged = fuse::merge(images[n].segments, bench.spares.size());
      check(model.applied == merged, "model: image %zu applied words differ from the merge", n + 1);
      char label[80];
      std::snprintf(label, sizeof(label), "image of %zu segments, flip variant %d", n + 1, variant);
      bench.load_and_check(array, label);
      ++tried;
      if (current->failures > 20) return;
    }
  }

  // Power-on loads of one variant per image
  for (size_t n = 0; n < images.size(); ++n) {
    fuse::Array array = images[n].image.raw;
    for (int w = 0; w < fuse::kWords; ++w)
      array[w] ^= uint64_t(1) << ((11 * w + 3) % fuse::kWordBits);
    char label[80];
    std::snprintf(label, sizeof(label), "power-on, image of %zu segments", n + 1);
    bench.power_on_and_check(array, label);
    ++tried;
  }
  note("%d images tried", tried);
}

// Two, three or four flips in one word, at every word position
void test_multi_flips_word() {
  Bench bench(4, 8000000);
  const std::vector<TestImage> images = sweep_images(*bench.h);
  bench.timing(1, 2, 0);
  uint64_t rng = 0xF11F;
  int tried = 0;
  int model_misses = 0;
  for (size_t n = 0; n < images.size(); ++n) {
    // A different image is applied first, so an image applied by mistake shows
    const TestImage& other = images[(n + 1) % images.size()];
    bench.load_and_check(other.image.raw, "reference image");
    for (const uint32_t w : sweep_positions(images[n].image)) {
      std::vector<std::vector<int>> choices;
      for (int k = 2; k <= 4; ++k) choices.push_back(distinct_bits(rng, k));
      choices.push_back(codeword_flips(static_cast<int>(splitmix(rng) % fuse::kDataBits)));
      for (const auto& bits : choices) {
        const fuse::Array array = flipped(images[n].image.raw, w, bits);
        const fuse::LoadResult model = fuse::load(array, bench.spares);
        if (!model.corrupt()) {
          ++model_misses;
          check(false, "model: image %zu word %u with %zu flips not flagged", n + 1, w,
                bits.size());
        }
        char label[96];
        std::snprintf(label, sizeof(label), "image of %zu segments, %zu flips in word %u", n + 1,
                      bits.size(), w);
        bench.load_and_check(array, label);
        ++tried;
        if (current->failures > 20) return;
      }
    }

    // Power-on load of two flips in the header of the last segment
    const uint32_t header = images[n].image.starts.back();
    char label[96];
    std::snprintf(label, sizeof(label), "power-on, image of %zu segments, two flips in word %u",
                  n + 1, header);
    bench.power_on_and_check(flipped(images[n].image.raw, header, distinct_bits(rng, 2)), label);
    bench.timing(1, 2, 0);
    ++tried;
  }
  note("%d images tried, %d not flagged by the model", tried, model_misses);
}

// Two to four flips over several words, at least two of them in one word
void test_multi_flips_spread() {
  Bench bench(5, 6000000);
  const std::vector<TestImage> images = sweep_images(*bench.h);
  bench.timing(1, 2, 0);
  uint64_t rng = 0x5B4EAD;
  const std::vector<std::vector<int>> layouts = {{2, 1}, {2, 2}, {3, 1}, {2, 1, 1}};
  int tried = 0;
  for (size_t n = 0; n < images.size(); ++n) {
    bench.load_and_check(images[(n + 3) % images.size()].image.raw, "reference image");
    const std::vector<uint32_t> positions = sweep_positions(images[n].image);
    for (int k = 0; k < 24; ++k) {
      const std::vector<int>& layout = layouts[k % layouts.size()];
      std::set<uint32_t> words;
      while (words.size() < layout.size()) {
        words.insert(positions[splitmix(rng) % positions.size()]);
      }
      std::vector<uint32_t> order(words.begin(), words.end());
      std::rotate(order.begin(), order.begin() + (splitmix(rng) % order.size()), order.end());
      fuse::Array array = images[n].image.raw;
      std::string where;
      for (size_t m = 0; m < layout.size(); ++m) {
        array = flipped(array, order[m], distinct_bits(rng, layout[m]));
        where += " " + std::to_string(layout[m]) + "@" + std::to_string(order[m]);
      }
      const fuse::LoadResult model = fuse::load(array, bench.spares);
      check(model.corrupt(), "model: image %zu flips%s not flagged", n + 1, where.c_str());
      bench.load_and_check(array, "image of " + std::to_string(n + 1) + " segments, flips" + where);
      ++tried;
      if (current->failures > 20) return;
    }
  }
  note("%d images tried", tried);
}

// Headers that decode to a different length (SR-4) or turn blank (DR-10)
void test_header_cases() {
  Bench bench(6, 3000000);
  bench.timing(2, 2, 2);
  int tried = 0;

  // SR-4: two segments of length 7, the second with the codeword of length 15,
  // whose length check does not match
  TestImage sr4;
  sr4.segments = {{{3, RepairWord()}}, {{3, RepairWord()}}};
  sr4.segments[0][0].repair.cols[0] = {true, 1};
  sr4.segments[1][0].repair.cols[0] = {true, 2};
  sr4.image.append(sr4.segments[0]);
  sr4.image.append(sr4.segments[1]);
  bench.load_and_check(sr4.image.raw, "SR-4 image unflipped");
  const std::vector<int> four = codeword_flips(3);
  const fuse::Array length15 = flipped(sr4.image.raw, 7, four);
  check(fuse::decode(length15[7]).kind == fuse::Decoded::Kind::kClean &&
            (fuse::decode(length15[7]).data & 0xFF) == 15,
        "SR-4 flips do not form the header of length 15");
  check(fuse::load(length15, bench.spares).corrupt(), "model: SR-4 image not corrupt");
  bench.load_and_check(length15, "SR-4, four flips");
  bench.power_on_and_check(length15, "SR-4, four flips, power-on");
  bench.timing(2, 2, 2);
  tried += 3;
  for (size_t skip = 0; skip < four.size(); ++skip) {
    std::vector<int> three = four;
    three.erase(three.begin() + static_cast<long>(skip));
    bench.load_and_check(flipped(sr4.image.raw, 7, three), "SR-4, three of the four flips");
    ++tried;
  }

  // Length flips that would run past the array or land on another commit word
  uint64_t rng = 0x5A4;
  const TestImage five = random_image(*bench.h, 5, 0xF1FE);
  for (int bit = 0; bit < 8; ++bit) {
    for (const uint32_t start : five.image.starts) {
      const fuse::Array array = flipped(five.image.raw, start, codeword_flips(bit));
      const std::string label =
          "length bit " + std::to_string(bit) + " of the header at " + std::to_string(start);
      check(fuse::load(array, bench.spares).corrupt(), "model: %s not corrupt", label.c_str());
      bench.load_and_check(array, label);
      ++tried;
    }
  }
  TestImage wide;
  for (int s = 0; s < 4; ++s) wide.image.append({{1, random_repair(bench.h->shape(1), rng)}});
  wide.image.append(random_segment(*bench.h, rng));
  for (int bit = 0; bit < 8; ++bit) {
    bench.load_and_check(
        flipped(wide.image.raw, 0, codeword_flips(bit)),
        "five segments, length bit " + std::to_string(bit) + " of the first header");
    ++tried;
  }

  // DR-10: the header of the second segment turned blank
  fuse::Array dr10 = sr4.image.raw;
  dr10[7] = 0;
  bench.load_and_check(dr10, "DR-10, second header blank");
  dr10[7] = uint64_t(1) << 30;
  bench.load_and_check(dr10, "DR-10, second header left with one bit");
  dr10 = sr4.image.raw;
  dr10[0] = 0;
  bench.load_and_check(dr10, "DR-10, first header blank");
  bench.power_on_and_check(dr10, "DR-10, first header blank, power-on");
  tried += 4;
  note("%d images tried", tried);
}

// Records that CRC and code accept but the build does not
void test_illegal_records() {
  Bench bench(7, 2000000);
  bench.timing(1, 2, 0);
  struct Case {
    const char* what;
    fuse::Record record;
  };
  std::vector<Case> cases;
  for (const uint32_t inst : {8u, 9u, 31u})
    cases.push_back({"instance past the build", {inst, {}}});
  for (int i = 0; i < bench.h->num_inst(); ++i) {
    const InstShape& shape = bench.h->shape(i);
    for (uint32_t k = shape.spare_rows; k < 4; ++k) {
      fuse::Record record{static_cast<uint32_t>(i), {}};
      record.repair.rows[k] = {true, 1};
      cases.push_back({"spare row the instance lacks", record});
    }
    for (uint32_t k = shape.spare_cols; k < 2; ++k) {
      fuse::Record record{static_cast<uint32_t>(i), {}};
      record.repair.cols[k] = {true, 0};
      cases.push_back({"spare column the instance lacks", record});
    }
  }
  uint64_t rng = 0x111E;
  const TestImage reference = random_image(*bench.h, 1, 0x2EF);
  int tried = 0;
  for (const Case& c : cases) {
    bench.load_and_check(reference.image.raw, "reference image");
    TestImage test;
    test.image.append(random_segment(*bench.h, rng));
    test.image.append({c.record});
    check(fuse::load(test.image.raw, bench.spares).corrupt(), "model accepts %s", c.what);
    bench.load_and_check(test.image.raw, std::string(c.what) + " " + std::to_string(c.record.inst));
    ++tried;
  }
  note("%d images tried", tried);
}

// Void words and interrupted segments are skipped and flagged
void test_void_interrupted() {
  Bench bench(8, 4000000);
  bench.timing(1, 2, 0);
  uint64_t rng = 0x701D;
  int tried = 0;

  TestImage test;
  test.segments.push_back(random_segment(*bench.h, rng));
  test.image.append(test.segments.back());
  test.image.append_void();
  test.segments.push_back(random_segment(*bench.h, rng));
  test.image.append_interrupted(test.segments.back(), 3);
  test.segments.push_back(random_segment(*bench.h, rng));
  test.image.append(test.segments.back());
  test.image.append_void();
  test.image.append_void();
  const fuse::LoadResult model =
      bench.load_and_check(test.image.raw, "void words and an interrupted segment");
  check(model.void_word && model.interrupted && model.segments == 2, "model flags");
  ++tried;

  // One flip per word keeps every class
  for (int variant = 0; variant < fuse::kWordBits; variant += 2) {
    fuse::Array array = test.image.raw;
    for (int w = 0; w < fuse::kWords; ++w)
      array[w] ^= uint64_t(1) << ((variant + 3 * w) % fuse::kWordBits);
    check(fuse::load(array, bench.spares).applied == model.applied, "model: variant %d", variant);
    bench.load_and_check(array, "void and interrupted, flip variant " + std::to_string(variant));
    ++tried;
  }

  // Words inside an interrupted segment are not decoded
  const uint32_t skipped = test.image.starts[1];
  for (uint32_t w = skipped + 1; w < skipped + 3; ++w) {
    bench.load_and_check(flipped(test.image.raw, w, distinct_bits(rng, 2)),
                         "two flips in word " + std::to_string(w) + " of the interrupted segment");
    ++tried;
  }

  // A commit constant inside an interrupted span is not read either
  fuse::Array commit_inside = test.image.raw;
  commit_inside[skipped + 2] = fuse::encode(fuse::kCommit);
  const fuse::LoadResult inside =
      bench.load_and_check(commit_inside, "commit constant inside the interrupted segment");
  check(!inside.corrupt() && inside.interrupted && inside.applied == model.applied,
        "model: commit constant inside the interrupted segment");
  ++tried;

  // Void words only, and void words ahead of a blank tail
  fuse::Array voids{};
  for (int w = 0; w < 3; ++w) voids[w] = fuse::kWordMask;
  bench.load_and_check(voids, "three void words, then blank");
  bench.power_on_and_check(voids, "three void words, then blank, power-on");
  bench.timing(1, 2, 0);
  tried += 2;
  note("%d images tried", tried);
}

// Read errors that clear after some attempts
void test_retry_attempts() {
  Bench bench(9, 4000000);
  const TestImage test = random_image(*bench.h, 3, 0x2E72);
  const TestImage other = random_image(*bench.h, 2, 0x2E73);
  const fuse::LoadResult model = fuse::load(test.image.raw, bench.spares);
  struct Case {
    uint32_t retry;
    uint32_t bad_reads;
  };
  for (const Case c : {Case{0, 1}, Case{1, 1}, Case{2, 2}, Case{2, 3}, Case{5, 5}, Case{14, 14},
                       Case{15, 15}, Case{15, 16}}) {
    bench.timing(1, 2, c.retry);
    bench.load_and_check(other.image.raw, "reference image");
    const std::vector<RepairWord> before = bench.applied();
    bench.fuse().array = test.image.raw;
    bench.fuse().read_errors[test.image.starts[1] + 1] = {0x3, c.bad_reads};
    const size_t changes = bench.repair_changes.size();
    check(bench.command(kCmdLoad), "LOAD refused");
    const uint32_t status = bench.rd(kFuseStatus);
    const bool good = c.bad_reads <= c.retry;
    const uint32_t attempts = std::min(c.bad_reads, c.retry) + 1;
    char label[80];
    std::snprintf(label, sizeof(label), "FUSE_RETRY %u, %u bad reads", c.retry, c.bad_reads);
    if (attempts <= 15) {
      check(attempts_of(status) == attempts, "%s: %u attempts, expected %u", label,
            attempts_of(status), attempts);
    } else {
      note("%s: 16 attempts read back as %u", label, attempts_of(status));
    }
    check(((status & kFsApplied) != 0) == good && ((status & kFsCorrupt) != 0) == !good,
          "%s: FUSE_STATUS 0x%04x", label, status);
    const std::vector<RepairWord> now = bench.applied();
    check(now == (good ? model.applied : before), "%s: applied repair", label);
    check(bench.repair_changes.size() - changes <= 1, "%s: repair changed over several cycles",
          label);
    bench.check_irq(label);
    bench.check_port(label);
    bench.fuse().read_errors.clear();
  }

  // Power-on load with the reset retry count
  const TestImage third = random_image(*bench.h, 4, 0x2E74);
  bench.fuse().array = third.image.raw;
  bench.fuse().read_errors[0] = {0x18, 3};
  bench.power_cycle();
  const uint32_t status = bench.rd(kFuseStatus);
  check(attempts_of(status) == 4 && (status & kFsApplied), "power-on with 3 bad reads: 0x%04x",
        status);
  check(bench.applied() == fuse::load(third.image.raw, bench.spares).applied,
        "power-on applied repair");
  bench.fuse().read_errors[0] = {0x18, 4};
  bench.power_cycle();
  const uint32_t corrupt = bench.rd(kFuseStatus);
  check(attempts_of(corrupt) == 4 && (corrupt & kFsCorrupt) && !bench.h->repair_valid(),
        "power-on with 4 bad reads: 0x%04x, o_repair_valid %d", corrupt, bench.h->repair_valid());
  bench.check_port("power-on retries");
}

// READ of single words, sense widths 1 to 255
void test_read_command() {
  Bench bench(10, 2000000);
  bench.timing(3, 2, 0);
  const uint32_t data = 0x12345678;
  const uint64_t code = fuse::encode(data);
  const std::vector<uint64_t> words = {
      0,
      uint64_t(1) << 38,
      uint64_t(1) << 5,
      code,
      code ^ (uint64_t(1) << 17),
      code ^ (uint64_t(1) << 35),
      code ^ 0x3,
      code ^ 0x7,
      fuse::encode(fuse::kCommit),
      fuse::kWordMask,
      fuse::kWordMask ^ (uint64_t(1) << 20),
      fuse::kWordMask ^ 0x3,
      0x3,
  };
  const uint32_t status_before = bench.rd(kFuseStatus);
  const uint32_t image_before = bench.rd(kFuseImage);
  int index = 0;
  for (const uint32_t sense : {3u, 0u, 1u, 2u, 255u}) {
    bench.timing(sense, 2, 0);
    for (const uint64_t raw : words) {
      const uint32_t addr = static_cast<uint32_t>((index * 37 + 11) % fuse::kWords);
      ++index;
      bench.fuse().array = fuse::Array{};
      bench.fuse().array[addr] = raw;
      bench.wr(kFuseAddr, addr);
      const uint64_t reads = bench.fuse().sense_reads;
      uint32_t status = 0;
      check(bench.command(kCmdRead, &status), "READ refused");
      const uint32_t rdata = bench.rd(kFuseRdata);
      const uint32_t rcheck = bench.rd(kFuseRcheck);
      const fuse::Decoded decoded = fuse::decode(raw);
      const bool blank = fuse::is_blank(raw);
      const bool is_void = fuse::is_void(raw);
      check(bench.fuse().sense_reads - reads == 1, "READ of word %u sensed %llu times", addr,
            static_cast<unsigned long long>(bench.fuse().sense_reads - reads));
      check(rdata == static_cast<uint32_t>(raw) && (rcheck & 0x7F) == (raw >> 32),
            "READ %s at sense %u: FUSE_RDATA 0x%08x FUSE_RCHECK 0x%03x",
            fuse::hex_word(raw).c_str(), sense, rdata, rcheck);
      check(((rcheck >> 10) & 1u) == blank && ((rcheck >> 11) & 1u) == is_void,
            "READ %s: FUSE_RCHECK 0x%03x blank %d void %d", fuse::hex_word(raw).c_str(), rcheck,
            blank, is_void);
      if (!blank && !is_void) {
        const bool corrected = decoded.kind == fuse::Decoded::Kind::kCorrected;
        const bool uncorrectable = !decoded.ok();
        check(((rcheck >> 8) & 1u) == corrected && ((rcheck >> 9) & 1u) == uncorrectable,
              "READ %s: FUSE_RCHECK 0x%03x, expected corrected %d uncorrectable %d",
              fuse::hex_word(raw).c_str(), rcheck, corrected, uncorrectable);
      }
      check(result_of(status) == kResOk, "READ result %u", result_of(status));
      bench.check_irq("READ");
    }
  }
  const uint32_t status_after = bench.rd(kFuseStatus);
  check((status_after & 0xFFC) == (status_before & 0xFFC) && bench.rd(kFuseImage) == image_before,
        "READ changed the load result: FUSE_STATUS 0x%04x to 0x%04x", status_before, status_after);
  bench.check_port("READ");
}

// SR-1: core resets and power-on resets in mid-load restart the load
void test_resets_during_load() {
  Bench bench(11, 3000000);
  const TestImage test = random_image(*bench.h, 3, 0x5E1);
  const fuse::LoadResult model = fuse::load(test.image.raw, bench.spares);
  bench.fuse().array = test.image.raw;

  const std::vector<std::string> sequences = {"r", "p", "rp", "pr", "rprp", "rr"};
  for (const std::string& sequence : sequences) {
    bench.power_cycle(false);
    const size_t changes = bench.release_changes;
    size_t last_restart = 0;
    for (const char reset : sequence) {
      const size_t first = bench.fuse().read_log.size();
      bench.h->run_until([&] { return bench.fuse().read_log.size() >= first + 40; }, 200000);
      if (reset == 'r') {
        bench.h->set_rst_n(false);
        bench.h->clock(4);
        bench.h->set_rst_n(true);
      } else {
        bench.h->set_por_n(false);
        bench.h->clock(4);
        bench.h->set_por_n(true);
      }
      const size_t restart = bench.fuse().read_log.size();
      last_restart = restart;
      const uint32_t status = bench.rd(kFuseStatus);
      check((status & kFsBusy) && (status & kFsPending),
            "%s: FUSE_STATUS 0x%04x after reset %c in mid-load", sequence.c_str(), status, reset);
      bench.h->run_until([&] { return bench.fuse().read_log.size() > restart; }, 2000);
      check(bench.fuse().read_log.size() > restart && bench.fuse().read_log[restart].second == 0,
            "%s: load did not restart at word 0 after reset %c", sequence.c_str(), reset);
    }
    bench.wait_idle();
    std::set<uint32_t> read;
    for (size_t k = last_restart; k < bench.fuse().read_log.size(); ++k)
      read.insert(bench.fuse().read_log[k].second);
    check(read.size() == fuse::kWords, "%s: last load read %zu distinct words", sequence.c_str(),
          read.size());
    bench.read_from = last_restart;
    bench.check_load(model, {}, false, true, changes, "power-on with resets " + sequence);
  }
}

// DR-8: i_rst_n alone keeps the applied repair under functional traffic
void test_core_reset_keeps_repair() {
  Bench bench(12, 2000000);
  Harness& h = *bench.h;
  const InstShape& shape = h.shape(1);
  const uint32_t row = 100;
  const uint32_t addr = shape.pack(0, row, 2);
  h.mem(1).add_fault("<x/1> " + std::to_string(addr) + ":17");
  TestImage test;
  fuse::Record record{1, {}};
  record.repair.rows[0] = {true, row};
  test.image.append({record});
  bench.timing(2, 2, 0);
  bench.load_and_check(test.image.raw, "spare row for row 100");

  Bits zeros;
  functional_write(h, 1, addr, zeros);
  check(functional_read(h, 1, addr) == zeros, "repaired row reads wrong before the reset");
  const uint32_t fuse_status = bench.rd(kFuseStatus);
  const uint32_t fuse_image = bench.rd(kFuseImage);
  const uint64_t reads = bench.fuse().sense_reads;
  const size_t changes = bench.repair_changes.size();

  // Reset in the middle of write and read traffic
  FnDrive& fn = h.fn(1);
  fn.ce = true;
  fn.we = true;
  fn.addr = addr;
  fn.wdata = zeros;
  fn.wmask = Bits::ones(static_cast<int>(shape.width));
  h.clock(3);
  h.set_rst_n(false);
  fn.we = false;
  h.clock(6);
  check(h.repair_valid(), "o_repair_valid dropped in core reset");
  h.set_rst_n(true);
  const size_t first = h.apb().post({false, kStatus});
  h.apb().wait_idle();
  const uint32_t status = h.apb().results()[first].rdata;
  check(!(status & kStFuseBusy) && (status & kStRepairValid),
        "first STATUS after core reset 0x%08x: fuse_busy set or repair_valid clear", status);
  fn.ce = false;
  h.clock(1);
  check(functional_read(h, 1, addr) == zeros, "repaired row reads wrong after the reset");
  check(bench.repair_changes.size() == changes, "o_mem_repair changed across i_rst_n");
  check(bench.applied()[1] == record.repair, "applied repair lost");
  h.clock(3000);
  check(bench.fuse().sense_reads == reads, "core reset alone started a load");
  const uint32_t status_after = bench.rd(kFuseStatus);
  check((status_after & 0xFFC) == (fuse_status & 0xFFC) && bench.rd(kFuseImage) == fuse_image,
        "load result not kept through i_rst_n: FUSE_STATUS 0x%04x to 0x%04x", fuse_status,
        status_after);
  bench.check_port("core reset");
}

// Accesses in the first cycle after i_por_n and i_rst_n end
void test_first_access_after_reset() {
  Bench bench(13, 2000000);
  Harness& h = *bench.h;
  const TestImage test = random_image(h, 2, 0xF125);
  bench.fuse().array = test.image.raw;
  const fuse::LoadResult model = fuse::load(test.image.raw, bench.spares);

  // i_por_n
  h.set_por_n(false);
  h.clock(4);
  bench.fuse().sense_cycles = kFuseSenseReset;
  h.set_por_n(true);
  const size_t status_index = h.apb().post({false, kStatus});
  const size_t start_index = h.apb().post({true, kCtrl, kStart});
  const size_t chain_index = h.apb().post({true, kChainCtrl, kCapture});
  const size_t load_index = h.apb().post({true, kFuseCmd, kCmdLoad});
  const size_t read_index = h.apb().post({true, kFuseCmd, kCmdRead});
  h.apb().wait_idle();
  const auto& results = h.apb().results();
  check(results[status_index].rdata & kStFuseBusy,
        "first STATUS after i_por_n 0x%08x, fuse_busy clear", results[status_index].rdata);
  check(results[start_index].slverr, "START accepted during the power-on load");
  check(results[chain_index].slverr, "CAPTURE accepted during the power-on load");
  check(results[load_index].slverr && results[read_index].slverr,
        "fuse command accepted during the power-on load");
  check(!h.busy(), "a run started during the power-on load");
  bench.wait_idle();
  bench.check_load(model, {}, false, true, 0, "power-on after the first access");
  check(!bench.refused(kFuseCmd, kCmdRead), "READ refused after the load");
  bench.wait_idle();
  bench.check_irq("READ after the load");

  // i_rst_n: no load, START accepted at once
  h.set_rst_n(false);
  h.clock(4);
  h.set_rst_n(true);
  const size_t after_rst = h.apb().post({false, kStatus});
  h.apb().wait_idle();
  check(!(h.apb().results()[after_rst].rdata & kStFuseBusy), "first STATUS after i_rst_n 0x%08x",
        h.apb().results()[after_rst].rdata);
  RunSpec spec;
  spec.mode = kMarchCm;
  spec.inst_sel = 1u << 6;
  const RunResult run = h.run(spec);
  check(!run.start_refused && !run.timeout, "run after i_rst_n refused %d timeout %d",
        run.start_refused, run.timeout);
  bench.check_port("first access");
}

// Refusals and the fuse interrupt
void test_refusals_irq() {
  Bench bench(14, 2000000);
  Harness& h = *bench.h;
  bench.timing(4, 2, 0);
  bench.check_irq("power-on load");
  bench.wr(kIrqEn, kIrqFuse);
  check(!h.irq(), "o_irq with IRQ_STATUS.fuse clear");
  bench.fuse().array = random_image(h, 2, 0x12E).image.raw;
  check(!bench.refused(kFuseCmd, kCmdLoad), "LOAD refused");
  check(bench.refused(kFuseCmd, kCmdLoad), "LOAD accepted while a LOAD runs");
  check(bench.refused(kFuseCmd, kCmdRead), "READ accepted while a LOAD runs");
  check(bench.refused(kCtrl, kStart), "START accepted while a LOAD runs");
  check(bench.refused(kChainCtrl, kCapture), "CAPTURE accepted while a LOAD runs");
  check(bench.rd(kStatus) & kStFuseBusy, "STATUS.fuse_busy clear while a LOAD runs");
  bench.wait_idle();
  check(h.irq(), "o_irq not raised by the end of LOAD");
  bench.wr(kIrqStatus, kIrqFuse);
  check(!h.irq() && !(bench.rd(kIrqStatus) & kIrqFuse), "IRQ_STATUS.fuse not cleared");

  // Fuse commands while a run is busy
  RunSpec spec;
  spec.mode = kMarchCm;
  spec.inst_sel = 1u << 0;
  check(!h.start(spec), "START refused");
  h.clock(50);
  check(h.busy(), "run not busy");
  for (const uint32_t command : {kCmdLoad, kCmdProgram, kCmdRecover, kCmdRead}) {
    check(bench.refused(kFuseCmd, command), "fuse command 0x%x accepted while a run is busy",
          command);
  }
  const RunResult result = h.wait_done(400000, h.cycle());
  check(!result.timeout, "run timed out");
  check(!(bench.rd(kIrqStatus) & kIrqFuse), "refused commands set IRQ_STATUS.fuse");
  bench.check_port("refusals");
}

// PROGRAM CASES

// Analysis of one stuck cell, by the rules of the specification
struct Expected {
  uint32_t verdict = 3;
  RepairWord word;
};

Expected analyze_cell(const InstShape& shape, const RepairWord& applied, uint32_t addr,
                      uint32_t bit) {
  Expected result;
  RepairWord seeded = applied;
  for (uint32_t k = shape.spare_rows; k < 4; ++k) seeded.rows[k] = {};
  for (uint32_t k = shape.spare_cols; k < 2; ++k) seeded.cols[k] = {};
  result.word = seeded;
  if (addr == ~0u) {
    result.verdict = 0;
    return result;
  }
  uint32_t bank = 0;
  uint32_t row = 0;
  uint32_t col = 0;
  shape.unpack(addr, bank, row, col);
  const uint32_t row_addr = (bank << 16) | row;

  // Reads of a covered cell go to the spare and pass
  int free_rows = 0;
  int free_cols = 0;
  for (uint32_t k = 0; k < shape.spare_rows; ++k) {
    if (seeded.rows[k].en && seeded.rows[k].addr == row_addr) {
      result.verdict = 0;
      return result;
    }
    free_rows += !seeded.rows[k].en;
  }
  for (uint32_t k = 0; k < shape.spare_cols; ++k) {
    if (seeded.cols[k].en && seeded.cols[k].bit == bit) {
      result.verdict = 0;
      return result;
    }
    free_cols += !seeded.cols[k].en;
  }

  // No free column: the row is promoted. No free row: the column rule promotes
  // the column. Otherwise the cell is stored and the search covers it with a row.
  const bool use_row = free_cols == 0 || free_rows > 0;
  if (use_row && free_rows == 0) {
    result.verdict = 2;
    return result;
  }
  result.verdict = 1;
  if (use_row) {
    for (uint32_t k = 0; k < shape.spare_rows; ++k) {
      if (!seeded.rows[k].en) {
        result.word.rows[k] = {true, row_addr};
        break;
      }
    }
  } else {
    for (uint32_t k = 0; k < shape.spare_cols; ++k) {
      if (!seeded.cols[k].en) {
        result.word.cols[k] = {true, bit};
        break;
      }
    }
  }
  return result;
}

struct Fault {
  int inst;
  uint32_t bank;
  uint32_t row;
  uint32_t col;
  uint32_t bit;
};

uint32_t fault_addr(Harness& h, const Fault& fault) {
  return h.shape(fault.inst).pack(fault.bank, fault.row, fault.col);
}

void add_fault(Harness& h, const Fault& fault) {
  h.mem(fault.inst)
      .add_fault("<x/1> " + std::to_string(fault_addr(h, fault)) + ":" + std::to_string(fault.bit));
}

// Runs the analysis over the faulted instances and checks verdicts and words
// against the rules. Faults that the applied repair covers read clean, and at
// most one other fault per instance is supported. Returns the records that
// PROGRAM should write.
std::vector<fuse::Record> analyze_and_check(Bench& bench, const std::vector<Fault>& faults,
                                            uint32_t inst_sel, const std::string& label) {
  Harness& h = *bench.h;
  const std::vector<RepairWord> applied = bench.applied();
  bench.run_analysis(inst_sel);
  std::vector<fuse::Record> records;
  const std::vector<RepairWord> words = bench.chain_words(inst_sel);
  for (int i = 0; i < h.num_inst(); ++i) {
    Expected expected;
    if ((inst_sel >> i) & 1u) {
      expected = analyze_cell(h.shape(i), applied[i], ~0u, ~0u);
      int uncovered = 0;
      for (const Fault& fault : faults) {
        if (fault.inst != i) continue;
        const Expected one = analyze_cell(h.shape(i), applied[i], fault_addr(h, fault), fault.bit);
        if (one.verdict == 0) continue;
        expected = one;
        ++uncovered;
      }
      if (uncovered > 1) throw std::logic_error("two uncovered faults in one instance");
    }
    const uint32_t verdict = bench.verdict(i);
    check(verdict == expected.verdict, "%s: verdict of instance %d is %u, expected %u",
          label.c_str(), i, verdict, expected.verdict);
    if (expected.verdict != 3) {
      check(words[i] == expected.word, "%s: captured word of instance %d %s, expected %s",
            label.c_str(), i, repair_text(words[i]).c_str(), repair_text(expected.word).c_str());
    }
    if (expected.verdict == 1) records.push_back({static_cast<uint32_t>(i), expected.word});
  }
  return records;
}

// Checks that the words from start hold exactly the segment of the records
void check_segment(Bench& bench, uint32_t start, const std::vector<fuse::Record>& records,
                   const std::string& label) {
  const std::vector<uint32_t> data = fuse::segment_data(records);
  for (size_t k = 0; k < data.size(); ++k) {
    const uint64_t raw = bench.fuse().array[start + k];
    check(raw == fuse::encode(data[k]), "%s: word %zu is %s, expected %s", label.c_str(), start + k,
          fuse::hex_word(raw).c_str(), fuse::hex_word(fuse::encode(data[k])).c_str());
  }
}

uint32_t ones_in(const std::vector<uint32_t>& data) {
  uint32_t count = 0;
  for (const uint32_t word : data) count += __builtin_popcountll(fuse::encode(word));
  return count;
}

void test_program_refused() {
  Bench bench(20, 1000000);
  bench.timing(2, 2, 0);
  bench.check_irq("power-on load");
  check(!(bench.rd(kRaStatus) & 1u), "RA_STATUS.valid set after reset");
  check(bench.refused(kFuseCmd, kCmdProgram), "PROGRAM accepted with RA_STATUS.valid clear");
  bench.h->clock(200);
  check(bench.fuse().pulses == 0 && bench.fuse().array == fuse::Array{}, "refused PROGRAM pulsed");
  check(!(bench.rd(kIrqStatus) & kIrqFuse), "refused PROGRAM set IRQ_STATUS.fuse");
  bench.check_port("PROGRAM refused");
}

// Wafer sort, then final test that keeps the first repair and adds to it
void test_program_sessions() {
  Bench bench(21, 4000000);
  Harness& h = *bench.h;
  bench.timing(2, 3, 0x0300);
  const std::vector<Fault> sort_faults = {{1, 0, 100, 2, 17}, {3, 0, 4, 1, 4}, {6, 1, 5, 3, 9}};
  for (const Fault& fault : sort_faults) add_fault(h, fault);
  const uint32_t selected = 0x4F;  // instances 0 to 3 and 6

  // Wafer sort
  const std::vector<fuse::Record> sort =
      analyze_and_check(bench, sort_faults, selected, "wafer sort");
  uint32_t status = 0;
  const size_t changes = bench.repair_changes.size();
  check(bench.command(kCmdProgram, &status), "wafer sort PROGRAM refused");
  check(result_of(status) == kResOk, "wafer sort PROGRAM result %u", result_of(status));

  // PROGRAM captures of its own and applies nothing
  check(bench.repair_changes.size() == changes, "wafer sort PROGRAM changed o_mem_repair");
  check(bench.rd(kChainStatus) == (kChainValid | kChainCaptured),
        "CHAIN_STATUS 0x%x after PROGRAM, expected valid and captured", bench.rd(kChainStatus));
  check((bench.rd(kFuseImage) & 0x1FF) == 0, "FUSE_IMAGE end after the first scan");
  bench.check_irq("wafer sort PROGRAM");
  check_segment(bench, 0, sort, "wafer sort segment");
  const uint32_t bits = ones_in(fuse::segment_data(sort));
  check(bench.fuse().pulses == bits, "wafer sort PROGRAM gave %llu pulses for %u bits",
        static_cast<unsigned long long>(bench.fuse().pulses), bits);
  bench.check_port("wafer sort PROGRAM");

  // Power on
  fuse::LoadResult model =
      bench.power_on_and_check(bench.fuse().array, "power-on after wafer sort");
  check(model.applied == fuse::merge({sort}, bench.spares.size()), "model of the wafer sort image");
  bench.timing(2, 3, 0x0300);

  // Final test: a new fault on a repaired instance and one on a new instance
  const std::vector<Fault> final_faults = {{1, 0, 200, 5, 40}, {5, 0, 17, 1, 99}};
  for (const Fault& fault : final_faults) add_fault(h, fault);
  std::vector<Fault> all = sort_faults;
  all.insert(all.end(), final_faults.begin(), final_faults.end());
  const std::vector<fuse::Record> final = analyze_and_check(bench, all, 0xFF, "final test");
  check(final.size() == 2 && final[0].inst == 1 && final[0].repair.rows[0].en &&
            final[0].repair.rows[0].addr == sort[0].repair.rows[0].addr,
        "final test records do not keep the wafer sort spare of instance 1");
  check(bench.command(kCmdProgram, &status), "final test PROGRAM refused");
  check(result_of(status) == kResOk, "final test PROGRAM result %u", result_of(status));
  const uint32_t start = fuse::segment_length(sort.size());
  check((bench.rd(kFuseImage) & 0x1FF) == start, "FUSE_IMAGE end after the second scan");
  bench.check_irq("final test PROGRAM");
  check_segment(bench, start, final, "final test segment");

  // Power on: the applied repair equals the merged analysis
  model = bench.power_on_and_check(bench.fuse().array, "power-on after final test");
  const std::vector<RepairWord> merged = fuse::merge({sort, final}, bench.spares.size());
  check(model.applied == merged && bench.applied() == merged,
        "applied repair differs from the analysis");

  // The repaired memories pass
  bench.run_analysis(0xFF);
  for (int i = 0; i < h.num_inst(); ++i) {
    check(bench.verdict(i) == 0, "instance %d not clean after repair (verdict %u)", i,
          bench.verdict(i));
  }
  check(bench.command(kCmdProgram, &status) && result_of(status) == kResNothing,
        "PROGRAM after a clean run: result %u", result_of(status));
  bench.check_irq("PROGRAM with nothing to do");
  bench.check_port("sessions");
}

// Nothing to do, no room and a corrupt image
void test_program_results() {
  Bench bench(22, 4000000);
  Harness& h = *bench.h;
  bench.timing(2, 2, 0);
  uint32_t status = 0;

  // Nothing to do, and the chain is left as it was
  bench.run_analysis(1u << 6);
  const uint32_t chain = bench.rd(kChainStatus);
  check(bench.command(kCmdProgram, &status) && result_of(status) == kResNothing,
        "clean run: PROGRAM result %u", result_of(status));
  check(bench.rd(kChainStatus) == chain, "PROGRAM with nothing to do changed CHAIN_STATUS 0x%x to 0x%x",
        chain, bench.rd(kChainStatus));
  check(bench.fuse().pulses == 0, "PROGRAM with nothing to do pulsed");
  bench.check_irq("nothing to do");

  // No room: an image that ends at word 250, and one that ends at 249
  const Fault fault{6, 0, 9, 0, 3};
  add_fault(h, fault);
  uint64_t rng = 0x200;
  // Records of a segment ascend, so a segment holds at most one per instance
  const std::vector<std::vector<uint32_t>> layouts = {{27, 27, 27, 27, 27, 23, 23, 23, 23, 23},
                                                      {23, 23, 23, 23, 23, 23, 23, 23, 23, 23, 19}};
  for (const auto& lengths : layouts) {
    TestImage full;
    for (const uint32_t length : lengths) {
      std::set<uint32_t> instances;
      while (instances.size() < (length - 3) / 4) {
        instances.insert(static_cast<uint32_t>(splitmix(rng) % h.num_inst()));
      }
      std::vector<fuse::Record> records;
      for (const uint32_t inst : instances) {
        records.push_back({inst, random_repair(h.shape(static_cast<int>(inst)), rng)});
      }
      full.image.append(records);
    }
    const uint32_t end = full.image.end;
    bench.fuse().array = full.image.raw;
    bench.timing(2, end == 250 ? 2 : 300, 0);
    const uint64_t pulses = bench.fuse().pulses;
    const std::vector<fuse::Record> expected =
        analyze_and_check(bench, {fault}, 1u << 6, "no room");
    check(bench.command(kCmdProgram, &status), "PROGRAM refused");
    const uint32_t result = end == 250 ? kResNoRoom : kResOk;
    check(result_of(status) == result, "image end %u: PROGRAM result %u, expected %u", end,
          result_of(status), result);
    if (result == kResNoRoom) {
      check(bench.fuse().pulses == pulses && bench.fuse().array == full.image.raw,
            "PROGRAM without room wrote");
    } else {
      check_segment(bench, end, expected, "segment in the last words");
    }
    bench.check_irq("no room");
  }

  // Corrupt image: nothing written by PROGRAM or RECOVER
  TestImage test = random_image(h, 2, 0xC0);
  const fuse::Array corrupt = flipped(test.image.raw, 3, {4, 9});
  bench.fuse().array = corrupt;
  const uint64_t pulses = bench.fuse().pulses;
  analyze_and_check(bench, {fault}, 1u << 6, "corrupt image");
  check(bench.command(kCmdProgram, &status) && result_of(status) == kResCorrupt,
        "PROGRAM on a corrupt image: result %u", result_of(status));
  bench.check_irq("PROGRAM on a corrupt image");
  check(bench.recover(&status), "RECOVER refused");
  check(result_of(status) == kResCorrupt,
        "RECOVER on a corrupt image without a partial header: result %u", result_of(status));
  check(bench.fuse().pulses == pulses && bench.fuse().array == corrupt, "corrupt image written");
  bench.check_irq("RECOVER on a corrupt image");
  bench.check_port("results");
}

// Weak bits that need more pulses, and stray bits
void test_program_weak_stray() {
  Bench bench(23, 6000000);
  Harness& h = *bench.h;
  uint32_t status = 0;
  uint32_t start = 0;
  const auto set_bits = [](uint32_t data) {
    std::vector<int> bits;
    for (int b = 0; b < fuse::kWordBits; ++b) {
      if ((fuse::encode(data) >> b) & 1u) bits.push_back(b);
    }
    return bits;
  };
  const auto clear_bit = [](uint32_t data) {
    int b = 0;
    while ((fuse::encode(data) >> b) & 1u) ++b;
    return b;
  };

  // Weak bits within the re-pulse budget
  bench.timing(2, 2, 0x0300);
  const Fault first{6, 1, 5, 3, 9};
  add_fault(h, first);
  const std::vector<fuse::Record> records = analyze_and_check(bench, {first}, 1u << 6, "weak bits");
  const std::vector<uint32_t> data = fuse::segment_data(records);
  bench.fuse().weak[{start, static_cast<uint32_t>(set_bits(data[0])[0])}] = 4;
  bench.fuse().weak[{start + 6, static_cast<uint32_t>(set_bits(data[6])[1])}] = 2;
  check(bench.command(kCmdProgram, &status) && result_of(status) == kResOk,
        "weak bits within FUSE_RETRY: result %u", result_of(status));
  check(bench.fuse().pulses == ones_in(data) + 4, "weak bits: %llu pulses, expected %u",
        static_cast<unsigned long long>(bench.fuse().pulses), ones_in(data) + 4);
  check_segment(bench, start, records, "weak bits");
  bench.check_irq("weak bits");
  start += static_cast<uint32_t>(data.size());

  // DR-9: a weak bit beyond the budget fails verify, the next PROGRAM appends
  bench.timing(2, 2, 0x0100);
  h.mem(6).clear_faults();
  const Fault second{6, 0, 12, 1, 30};
  add_fault(h, second);
  const std::vector<fuse::Record> failing =
      analyze_and_check(bench, {second}, 1u << 6, "weak bit beyond the budget");
  const std::vector<uint32_t> failing_data = fuse::segment_data(failing);
  bench.fuse().weak[{start + 2, static_cast<uint32_t>(set_bits(failing_data[2])[0])}] = 5;
  const uint64_t pulses_before = bench.fuse().pulses;
  check(bench.command(kCmdProgram, &status) && result_of(status) == kResVerify,
        "weak bit beyond FUSE_RETRY: result %u", result_of(status));
  const uint64_t expected_pulses = ones_in({failing_data[0], failing_data[1], failing_data[2]}) + 1;
  check(bench.fuse().pulses - pulses_before == expected_pulses,
        "verify failed after %llu pulses, expected %llu",
        static_cast<unsigned long long>(bench.fuse().pulses - pulses_before),
        static_cast<unsigned long long>(expected_pulses));
  bench.check_irq("verify failed");
  for (uint32_t w = start + 3; w < start + failing_data.size(); ++w) {
    check(bench.fuse().array[w] == 0, "word %u written after the failed word", w);
  }
  bench.fuse().weak.clear();
  fuse::LoadResult model = bench.load_and_check(bench.fuse().array, "load after verify failed");
  check(model.interrupted && model.segments == 1, "model: failed segment not skipped");
  start += static_cast<uint32_t>(failing_data.size());
  const std::vector<fuse::Record> retried =
      analyze_and_check(bench, {second}, 1u << 6, "after verify failed");
  check(bench.command(kCmdProgram, &status) && result_of(status) == kResOk,
        "PROGRAM after verify failed: result %u", result_of(status));
  check_segment(bench, start, retried, "segment after the failed one");
  bench.check_irq("PROGRAM after verify failed");
  model = bench.load_and_check(bench.fuse().array, "load after the appended segment");
  check(model.segments == 2 && model.interrupted && !retried.empty() &&
            model.applied[6] == retried[0].repair,
        "model after the appended segment");
  start += static_cast<uint32_t>(fuse::segment_length(retried.size()));

  // A stray bit blown with a target bit while another target bit is weak
  bench.timing(2, 2, 0x0300);
  const Fault third{3, 0, 30, 2, 4};
  add_fault(h, third);
  const std::vector<fuse::Record> stray = analyze_and_check(bench, {third}, 1u << 3, "stray bit");
  const std::vector<uint32_t> stray_data = fuse::segment_data(stray);
  const std::vector<int> header_bits = set_bits(stray_data[0]);
  bench.fuse().stray[{start, static_cast<uint32_t>(header_bits[0])}] =
      static_cast<uint32_t>(clear_bit(stray_data[0]));
  bench.fuse().weak[{start, static_cast<uint32_t>(header_bits.back())}] = 2;
  const uint64_t pulses = bench.fuse().pulses;
  check(bench.command(kCmdProgram, &status) && result_of(status) == kResVerify,
        "stray bit with a weak bit: result %u", result_of(status));
  check(bench.fuse().pulses - pulses == header_bits.size(),
        "stray bit: %llu pulses on the header, expected %zu and no re-pulse",
        static_cast<unsigned long long>(bench.fuse().pulses - pulses), header_bits.size());
  bench.check_irq("stray bit");
  bench.fuse().weak.clear();
  bench.fuse().stray.clear();

  // The partial header is voided by RECOVER and PROGRAM appends after it
  model = fuse::load(bench.fuse().array, bench.spares);
  check(model.corrupt(), "model: header with a stray and a weak bit reads %s",
        model.corrupt() ? "corrupt" : "good");
  check(bench.recover(&status), "RECOVER refused");
  bench.check_irq("RECOVER");
  check(bench.fuse().array[start] == fuse::kWordMask && result_of(status) == kResOk,
        "RECOVER of the partial header: word %s, result %u",
        fuse::hex_word(bench.fuse().array[start]).c_str(), result_of(status));
  ++start;
  const std::vector<fuse::Record> recovered =
      analyze_and_check(bench, {third}, 1u << 3, "after RECOVER");
  check(bench.command(kCmdProgram, &status) && result_of(status) == kResOk,
        "PROGRAM after RECOVER: result %u", result_of(status));
  check_segment(bench, start, recovered, "segment after RECOVER");
  bench.check_irq("PROGRAM after RECOVER");
  model = bench.load_and_check(bench.fuse().array, "load after RECOVER");
  check(model.void_word && !recovered.empty() && model.applied[3] == recovered[0].repair,
        "model after RECOVER");
  start += static_cast<uint32_t>(fuse::segment_length(recovered.size()));

  // A stray bit the blank word already had is tolerated, and re-pulses go on
  h.mem(3).clear_faults();
  const Fault fourth{3, 0, 2, 2, 6};
  add_fault(h, fourth);
  const std::vector<fuse::Record> tolerated =
      analyze_and_check(bench, {fourth}, 1u << 3, "stray bit already there");
  const std::vector<uint32_t> tolerated_data = fuse::segment_data(tolerated);
  const uint32_t crc = tolerated_data[tolerated_data.size() - 2];
  const uint32_t crc_word = start + static_cast<uint32_t>(tolerated_data.size()) - 2;
  const int stray_bit = clear_bit(crc);
  bench.fuse().array[crc_word] = uint64_t(1) << stray_bit;
  bench.fuse().weak[{crc_word, static_cast<uint32_t>(set_bits(crc)[0])}] = 3;
  check(bench.command(kCmdProgram, &status) && result_of(status) == kResOk,
        "stray bit already in the CRC word: result %u", result_of(status));
  check(bench.fuse().array[crc_word] == (fuse::encode(crc) | (uint64_t(1) << stray_bit)),
        "CRC word %s", fuse::hex_word(bench.fuse().array[crc_word]).c_str());
  bench.check_irq("stray bit already there");
  bench.fuse().weak.clear();
  model = bench.load_and_check(bench.fuse().array, "load with a stray bit in the CRC word");
  check(!tolerated.empty() && model.applied[3] == tolerated[0].repair,
        "model with a stray bit in the CRC word");
  bench.check_port("weak and stray bits");
}

// LOAD accepted while the analysis of the last run still searches
void test_load_during_search() {
  Bench bench(27, 2000000);
  Harness& h = *bench.h;
  bench.timing(2, 2, 0);
  const TestImage image = random_image(h, 2, 0x5EA);
  const fuse::LoadResult model = fuse::load(image.image.raw, bench.spares);
  bench.fuse().array = image.image.raw;
  const std::vector<Fault> faults = {{1, 0, 3, 0, 5}, {1, 0, 9, 1, 6}, {1, 0, 20, 2, 7}};
  for (const Fault& fault : faults) add_fault(h, fault);
  RunSpec spec;
  spec.mode = kMarchCm;
  spec.inst_sel = 1u << 1;
  check(!h.start(spec), "START refused");
  check(h.run_until([&] { return h.busy(); }, 1000), "run did not start");
  check(h.run_until([&] { return h.done() && !h.busy(); }, 400000), "run did not end");
  const size_t load_index = h.apb().post({true, kFuseCmd, kCmdLoad});
  const size_t ra_index = h.apb().post({false, kRaStatus});
  h.apb().wait_idle();
  const bool searching = (h.apb().results()[ra_index].rdata >> 1) & 1u;
  note("LOAD %s the search", searching ? "met" : "did not meet");
  check(!h.apb().results()[load_index].slverr, "LOAD refused after the run");
  const size_t changes = bench.repair_changes.size();
  bench.wait_idle();
  bench.check_load(model, std::vector<RepairWord>(h.num_inst()), true, false, changes,
                   "LOAD at the end of a run");

  // Three rows with one fail each: rows 3 and 9 and 20 on spare rows 0 to 2
  const uint64_t end = h.cycle() + 20000;
  while (!(bench.rd(kRaStatus) & 1u) && h.cycle() < end) h.clock(16);
  check(bench.verdict(1) == 1, "verdict of instance 1 is %u", bench.verdict(1));
  RepairWord expected;
  for (size_t k = 0; k < faults.size(); ++k) expected.rows[k] = {true, faults[k].row};
  const RepairWord word = bench.chain_words(1u << 1)[1];
  check(word == expected, "captured word of instance 1 %s, expected %s", repair_text(word).c_str(),
        repair_text(expected).c_str());
}

// A set bit outside the header value at the append position is burnt to void
void test_program_void_append() {
  Bench bench(24, 2000000);
  Harness& h = *bench.h;
  const Fault fault{6, 0, 7, 1, 20};
  add_fault(h, fault);
  bench.timing(2, 0, 0);
  const TestImage base = random_image(h, 1, 0x7010);
  const std::vector<fuse::Record> records =
      analyze_and_check(bench, {fault}, 1u << 6, "void append");
  const uint64_t header = fuse::encode(fuse::segment_data(records)[0]);
  int outside = 0;
  while ((header >> outside) & 1u) ++outside;
  bench.fuse().array = base.image.raw;
  bench.fuse().array[base.image.end] = uint64_t(1) << outside;
  uint32_t status = 0;
  check(bench.command(kCmdProgram, &status) && result_of(status) == kResOk, "PROGRAM result %u",
        result_of(status));
  check(bench.fuse().array[base.image.end] == fuse::kWordMask, "append position %u not voided: %s",
        base.image.end, fuse::hex_word(bench.fuse().array[base.image.end]).c_str());
  check_segment(bench, base.image.end + 1, records, "segment after the void word");
  bench.check_irq("void append");
  const fuse::LoadResult model =
      bench.load_and_check(bench.fuse().array, "load after the void word");
  check(model.void_word && model.segments == 2, "model after the void word");
  bench.check_port("void append");
}

// CUT SEGMENTS THAT HOLD THE COMMIT CONSTANT
// Spare rows 0 and 1 of instance 0 at {bank 3, row 0x3CF3} and {bank 0, row
// 0x1E79} give repair word bits 31:0 of 0xF3CF3CF3, the commit constant. The
// chain keeps the bank and row bits above the instance's own.
RepairWord commit_seed() {
  RepairWord word;
  word.rows[0] = {true, (3u << 16) | 0x3CF3};
  word.rows[1] = {true, 0x1E79};
  return word;
}

const Fault kCommitCell{0, 0, 100, 1, 7};  // word 401, stuck at 1 in bit 7

// The seed plus the spare column on bit 7, what March C- finds
RepairWord commit_record_word() {
  RepairWord word = commit_seed();
  word.cols[0] = {true, 7};
  return word;
}

// FUSE_STATUS after a load that skips an interrupted segment: result ok, one
// attempt, applied and interrupted
constexpr uint32_t kCutLoadStatus = (kResOk << 12) | (1u << 8) | kFsApplied | kFsInterrupted;

uint32_t image_reg(uint32_t end, uint32_t segments, uint32_t records) {
  return end | (segments << 16) | (records << 24);
}

// CAPTURE, the seed through the window into instance 0, REPLACE and UPDATE
void seed_commit_rows(Bench& bench, const std::string& label) {
  Harness& h = *bench.h;
  check(words_of(commit_seed())[0] == fuse::kCommit, "seed bits 31:0 0x%08x",
        words_of(commit_seed())[0]);
  chain_run(h, kCapture, label + ", CAPTURE");
  chain_replace(h, 0, commit_seed());
  chain_run(h, kChainUpdate, label + ", UPDATE");
  check(bench.applied()[0] == commit_seed(), "%s: applied word of instance 0 %s", label.c_str(),
        repair_text(bench.applied()[0]).c_str());
}

// March C- on instance 0 alone: the seeded rows are taken, so the spare column
// takes the cell and the merged word keeps bits 31:0
std::vector<fuse::Record> analyze_commit_cell(Bench& bench, const std::string& label) {
  const std::vector<fuse::Record> records =
      analyze_and_check(bench, {kCommitCell}, 1u << 0, label);
  check(bench.verdict(0) == 1, "%s: verdict of instance 0 is %u, expected repairable",
        label.c_str(), bench.verdict(0));
  const bool one = records.size() == 1 && records[0].inst == 0;
  check(one && records[0].repair == commit_record_word() &&
            words_of(records[0].repair)[0] == fuse::kCommit,
        "%s: record of instance 0 is not the seed plus spare column 0 on bit 7", label.c_str());
  return records;
}

// PROGRAM at p with the lowest set bit of the CRC word stuck at 0 and no
// re-pulse: header and record written, the CRC word short of that bit, the
// commit position blank
void program_stuck_crc(Bench& bench, uint32_t p, const std::vector<fuse::Record>& records,
                       const std::string& label) {
  const std::vector<uint32_t> data = fuse::segment_data(records);
  const uint32_t crc_word = p + static_cast<uint32_t>(data.size()) - 2;
  const uint64_t crc_code = fuse::encode(data[data.size() - 2]);
  const uint32_t stuck = static_cast<uint32_t>(__builtin_ctzll(crc_code));
  bench.fuse().stuck.insert({crc_word, stuck});
  const uint32_t load_fields = bench.rd(kFuseStatus) & 0xFFCu;
  const uint64_t pulses = bench.fuse().pulses;
  uint32_t status = 0;
  check(bench.command(kCmdProgram, &status), "%s: PROGRAM refused", label.c_str());
  const uint32_t expected = load_fields | (kResVerify << 12);
  check(status == expected, "%s: FUSE_STATUS 0x%04x after PROGRAM, expected 0x%04x (verify failed)",
        label.c_str(), status, expected);
  const uint32_t bits = ones_in(std::vector<uint32_t>(data.begin(), data.end() - 1));
  check(bench.fuse().pulses - pulses == bits, "%s: %llu pulses, expected %u", label.c_str(),
        static_cast<unsigned long long>(bench.fuse().pulses - pulses), bits);
  for (size_t k = 0; k + 2 < data.size(); ++k) {
    const uint64_t raw = bench.fuse().array[p + k];
    check(raw == fuse::encode(data[k]), "%s: word %zu is %s, expected %s", label.c_str(), p + k,
          fuse::hex_word(raw).c_str(), fuse::hex_word(fuse::encode(data[k])).c_str());
  }
  const fuse::Decoded record_word = fuse::decode(bench.fuse().array[p + 2]);
  check(record_word.ok() && record_word.data == fuse::kCommit,
        "%s: record word 1 at %u does not decode to the commit constant", label.c_str(), p + 2);
  const uint64_t short_code = crc_code & ~(uint64_t(1) << stuck);
  check(bench.fuse().array[crc_word] == short_code, "%s: CRC word %s, expected %s", label.c_str(),
        fuse::hex_word(bench.fuse().array[crc_word]).c_str(), fuse::hex_word(short_code).c_str());
  check(bench.fuse().array[crc_word + 1] == 0, "%s: commit position %u is %s", label.c_str(),
        crc_word + 1, fuse::hex_word(bench.fuse().array[crc_word + 1]).c_str());
  check(bench.rd(kChainStatus) == (kChainValid | kChainCaptured),
        "%s: CHAIN_STATUS 0x%x after PROGRAM", label.c_str(), bench.rd(kChainStatus));
  bench.check_irq(label);
  bench.check_port(label);
}

// LOAD that skips the cut segment: the model's outcome and the figures the
// specification gives for it
fuse::LoadResult load_past_cut(Bench& bench, uint32_t image,
                               const std::vector<RepairWord>& applied, const std::string& label) {
  const fuse::LoadResult model = bench.load_and_check(bench.fuse().array, label);
  check(!model.corrupt() && model.interrupted && model.applied == applied &&
            model.fuse_image_reg() == image,
        "%s: model %s", label.c_str(), model.corrupt() ? model.reason.c_str() : "differs");
  const uint32_t status = bench.rd(kFuseStatus);
  check(status == kCutLoadStatus, "%s: FUSE_STATUS 0x%04x, expected 0x%04x", label.c_str(), status,
        kCutLoadStatus);
  check(bench.rd(kFuseImage) == image, "%s: FUSE_IMAGE 0x%08x, expected 0x%08x", label.c_str(),
        bench.rd(kFuseImage), image);
  check(bench.applied() == applied && bench.h->repair_valid(),
        "%s: applied repair differs or o_repair_valid low", label.c_str());
  return model;
}

// Power-on load of the same image: as LOAD, and the result field reads 0
void power_on_past_cut(Bench& bench, uint32_t image, const std::vector<RepairWord>& applied,
                       const std::string& label) {
  bench.power_on_and_check(bench.fuse().array, label);
  const uint32_t status = bench.rd(kFuseStatus);
  const uint32_t expected = kCutLoadStatus & ~(0x7u << 12);
  check(status == expected, "%s: FUSE_STATUS 0x%04x, expected 0x%04x", label.c_str(), status,
        expected);
  check(bench.rd(kFuseImage) == image, "%s: FUSE_IMAGE 0x%08x, expected 0x%08x", label.c_str(),
        bench.rd(kFuseImage), image);
  check(bench.applied() == applied && bench.h->repair_valid(),
        "%s: applied repair differs or o_repair_valid low", label.c_str());
}

// RECOVER on a good image writes nothing
void recover_nothing(Bench& bench, uint32_t image, const std::string& label) {
  const fuse::Array before = bench.fuse().array;
  const uint64_t pulses = bench.fuse().pulses;
  const uint32_t load_fields = bench.rd(kFuseStatus) & 0xFFCu;
  uint32_t status = 0;
  check(bench.recover(&status), "%s: RECOVER refused", label.c_str());
  const uint32_t expected = load_fields | (kResNothing << 12);
  check(status == expected, "%s: FUSE_STATUS 0x%04x after RECOVER, expected 0x%04x", label.c_str(),
        status, expected);
  check(bench.fuse().array == before && bench.fuse().pulses == pulses, "%s: RECOVER wrote",
        label.c_str());
  check(bench.rd(kFuseImage) == image, "%s: FUSE_IMAGE 0x%08x after RECOVER, expected 0x%08x",
        label.c_str(), bench.rd(kFuseImage), image);
  bench.check_irq(label);
}

// PROGRAM with nothing in the way, checked word by word
void program_ok(Bench& bench, uint32_t start, const std::vector<fuse::Record>& records,
                uint32_t scanned_image, const std::string& label) {
  const uint32_t load_fields = bench.rd(kFuseStatus) & 0xFFCu;
  uint32_t status = 0;
  check(bench.command(kCmdProgram, &status), "%s: PROGRAM refused", label.c_str());
  check(status == (load_fields | (kResOk << 12)), "%s: FUSE_STATUS 0x%04x after PROGRAM",
        label.c_str(), status);
  check(bench.rd(kFuseImage) == scanned_image, "%s: FUSE_IMAGE 0x%08x, expected 0x%08x",
        label.c_str(), bench.rd(kFuseImage), scanned_image);
  check_segment(bench, start, records, label);
  bench.check_irq(label);
  bench.check_port(label);
}

// The CRC word fails verify after a record word equal to the commit constant
void test_failed_append_commit_record() {
  Bench bench(30, 4000000);
  Harness& h = *bench.h;
  bench.timing(2, 2, 0);
  bench.check_irq("power-on load");
  seed_commit_rows(bench, "seed");
  add_fault(h, kCommitCell);
  const std::vector<fuse::Record> records = analyze_commit_cell(bench, "stuck cell");
  program_stuck_crc(bench, 0, records, "PROGRAM with a stuck CRC bit");
  check(bench.rd(kFuseImage) == 0, "FUSE_IMAGE 0x%08x after the scan of a blank array",
        bench.rd(kFuseImage));

  const std::vector<RepairWord> zero(h.num_inst());
  load_past_cut(bench, image_reg(7, 0, 0), zero, "LOAD after the failed PROGRAM");
  power_on_past_cut(bench, image_reg(7, 0, 0), zero, "power-on after the failed PROGRAM");
  bench.timing(2, 2, 0);
  recover_nothing(bench, image_reg(7, 0, 0), "RECOVER after the failed PROGRAM");
  bench.check_port("failed PROGRAM");
}

// A good segment at word 0, ahead of a failed append
std::vector<fuse::Record> program_earlier_segment(Bench& bench) {
  const Fault other{6, 1, 5, 3, 9};
  add_fault(*bench.h, other);
  const std::vector<fuse::Record> earlier =
      analyze_and_check(bench, {other}, 1u << 6, "earlier segment");
  program_ok(bench, 0, earlier, image_reg(0, 0, 0), "PROGRAM of the earlier segment");
  return earlier;
}

// The same failure appended to a good segment: the earlier segment stays
// applied, RECOVER has nothing to do and a later PROGRAM appends after the cut
void test_failed_append_after_good() {
  Bench bench(31, 6000000);
  Harness& h = *bench.h;
  bench.timing(2, 2, 0);
  bench.check_irq("power-on load");
  const std::vector<fuse::Record> earlier = program_earlier_segment(bench);
  const uint32_t p = fuse::segment_length(earlier.size());

  seed_commit_rows(bench, "seed");
  add_fault(h, kCommitCell);
  const std::vector<fuse::Record> records = analyze_commit_cell(bench, "stuck cell");
  program_stuck_crc(bench, p, records, "PROGRAM with a stuck CRC bit");
  const uint32_t count = static_cast<uint32_t>(earlier.size());
  check(bench.rd(kFuseImage) == image_reg(p, 1, count), "FUSE_IMAGE 0x%08x after the scan",
        bench.rd(kFuseImage));

  const uint32_t cut_image = image_reg(p + 7, 1, count);
  const std::vector<RepairWord> kept = fuse::merge({earlier}, bench.spares);
  load_past_cut(bench, cut_image, kept, "LOAD after the failed append");
  power_on_past_cut(bench, cut_image, kept, "power-on after the failed append");
  bench.timing(2, 2, 0);
  recover_nothing(bench, cut_image, "RECOVER after the failed append");

  seed_commit_rows(bench, "seed again");
  const std::vector<fuse::Record> later = analyze_commit_cell(bench, "stuck cell again");
  program_ok(bench, p + 7, later, cut_image, "PROGRAM after the cut segment");
  const std::vector<RepairWord> both = fuse::merge({earlier, later}, bench.spares);
  load_past_cut(bench, image_reg(p + 14, 2, count + 1), both, "LOAD after the later PROGRAM");
  power_on_past_cut(bench, image_reg(p + 14, 2, count + 1), both,
                    "power-on after the later PROGRAM");
  bench.check_port("failed append after a good segment");
}

// Two failed appends in a row: the scan of the second PROGRAM skips the first
// cut segment, both are skipped by the loads, and the next PROGRAM appends
// after the second
void test_failed_append_twice() {
  Bench bench(33, 8000000);
  Harness& h = *bench.h;
  bench.timing(2, 2, 0);
  bench.check_irq("power-on load");
  const std::vector<fuse::Record> earlier = program_earlier_segment(bench);
  const uint32_t p = fuse::segment_length(earlier.size());
  const uint32_t count = static_cast<uint32_t>(earlier.size());

  seed_commit_rows(bench, "seed");
  add_fault(h, kCommitCell);
  const std::vector<fuse::Record> first = analyze_commit_cell(bench, "stuck cell");
  program_stuck_crc(bench, p, first, "first failed PROGRAM");
  check(bench.rd(kFuseImage) == image_reg(p, 1, count), "FUSE_IMAGE 0x%08x after the first scan",
        bench.rd(kFuseImage));

  // Second failure with no load between
  const std::vector<fuse::Record> second = analyze_commit_cell(bench, "stuck cell, second run");
  program_stuck_crc(bench, p + 7, second, "second failed PROGRAM");
  check(bench.rd(kFuseImage) == image_reg(p + 7, 1, count),
        "FUSE_IMAGE 0x%08x after the scan past the first cut segment", bench.rd(kFuseImage));

  const uint32_t cut_image = image_reg(p + 14, 1, count);
  const std::vector<RepairWord> kept = fuse::merge({earlier}, bench.spares);
  load_past_cut(bench, cut_image, kept, "LOAD after two failed appends");
  recover_nothing(bench, cut_image, "RECOVER after two failed appends");
  load_past_cut(bench, cut_image, kept, "LOAD after RECOVER");
  power_on_past_cut(bench, cut_image, kept, "power-on after two failed appends");
  bench.timing(2, 2, 0);

  seed_commit_rows(bench, "seed again");
  const std::vector<fuse::Record> later = analyze_commit_cell(bench, "stuck cell again");
  program_ok(bench, p + 14, later, cut_image, "PROGRAM after two cut segments");
  const std::vector<RepairWord> both = fuse::merge({earlier, later}, bench.spares);
  const uint32_t final_image = image_reg(p + 21, 2, count + 1);
  load_past_cut(bench, final_image, both, "LOAD after the later PROGRAM");
  power_on_past_cut(bench, final_image, both, "power-on after the later PROGRAM");
  bench.check_port("two failed appends");
}

// Record word 1, equal to the commit constant, fails verify on a stuck data
// bit. The word it leaves still decodes to the commit constant, the words after
// it stay blank, and the segment is skipped as interrupted.
void test_failed_commit_record_word() {
  Bench bench(34, 6000000);
  Harness& h = *bench.h;
  bench.timing(2, 2, 0x0200);
  bench.check_irq("power-on load");
  const std::vector<fuse::Record> earlier = program_earlier_segment(bench);
  const uint32_t p = fuse::segment_length(earlier.size());
  const uint32_t count = static_cast<uint32_t>(earlier.size());

  seed_commit_rows(bench, "seed");
  add_fault(h, kCommitCell);
  const std::vector<fuse::Record> records = analyze_commit_cell(bench, "stuck cell");
  const std::vector<uint32_t> data = fuse::segment_data(records);
  const uint64_t code = fuse::encode(data[2]);
  const uint32_t stuck = static_cast<uint32_t>(__builtin_ctzll(code));
  check(data[2] == fuse::kCommit && stuck < fuse::kDataBits,
        "record word 1 0x%08x or its lowest set bit %u", data[2], stuck);
  bench.fuse().stuck.insert({p + 2, stuck});

  // Two extra pulses on the stuck bit, then verify failed
  const uint32_t load_fields = bench.rd(kFuseStatus) & 0xFFCu;
  const uint64_t pulses = bench.fuse().pulses;
  uint32_t status = 0;
  check(bench.command(kCmdProgram, &status), "PROGRAM refused");
  check(status == (load_fields | (kResVerify << 12)),
        "FUSE_STATUS 0x%04x after PROGRAM, expected 0x%04x (verify failed)", status,
        load_fields | (kResVerify << 12));
  const uint32_t bits = ones_in({data[0], data[1], data[2]}) + 2;
  check(bench.fuse().pulses - pulses == bits, "%llu pulses, expected %u",
        static_cast<unsigned long long>(bench.fuse().pulses - pulses), bits);
  const uint64_t left = code & ~(uint64_t(1) << stuck);
  check(bench.fuse().array[p + 2] == left, "record word 1 is %s, expected %s",
        fuse::hex_word(bench.fuse().array[p + 2]).c_str(), fuse::hex_word(left).c_str());
  const fuse::Decoded decoded = fuse::decode(left);
  check(decoded.kind == fuse::Decoded::Kind::kCorrected && decoded.data == fuse::kCommit,
        "model: record word 1 short of bit %u does not correct to the commit constant", stuck);
  for (uint32_t w = p + 3; w < p + 7; ++w) {
    check(bench.fuse().array[w] == 0, "word %u written after the failed word", w);
  }
  check(bench.rd(kChainStatus) == (kChainValid | kChainCaptured),
        "CHAIN_STATUS 0x%x after PROGRAM, expected valid and captured", bench.rd(kChainStatus));
  bench.check_irq("PROGRAM with a stuck bit in record word 1");
  bench.check_port("PROGRAM with a stuck bit in record word 1");

  const uint32_t cut_image = image_reg(p + 7, 1, count);
  const std::vector<RepairWord> kept = fuse::merge({earlier}, bench.spares);
  load_past_cut(bench, cut_image, kept, "LOAD after the failed record word");
  recover_nothing(bench, cut_image, "RECOVER after the failed record word");
  load_past_cut(bench, cut_image, kept, "LOAD after RECOVER");
  power_on_past_cut(bench, cut_image, kept, "power-on after the failed record word");
  bench.timing(2, 2, 0x0200);

  seed_commit_rows(bench, "seed again");
  const std::vector<fuse::Record> later = analyze_commit_cell(bench, "stuck cell again");
  program_ok(bench, p + 7, later, cut_image, "PROGRAM after the cut segment");
  const std::vector<RepairWord> both = fuse::merge({earlier, later}, bench.spares);
  load_past_cut(bench, image_reg(p + 14, 2, count + 1), both, "LOAD after the later PROGRAM");
  bench.check_port("failed record word");
}

// A failed append that fills words 249 to 255 leaves the image end at 256, so
// the next PROGRAM has no room and writes nothing
void test_failed_append_last_words() {
  Bench bench(35, 6000000);
  Harness& h = *bench.h;
  bench.timing(2, 2, 0);
  bench.check_irq("power-on load");
  uint64_t rng = 0x2F9;
  TestImage base;
  for (const uint32_t length : {23u, 23u, 23u, 23u, 23u, 23u, 23u, 23u, 23u, 23u, 19u}) {
    std::set<uint32_t> instances;
    while (instances.size() < (length - 3) / 4) {
      instances.insert(static_cast<uint32_t>(splitmix(rng) % h.num_inst()));
    }
    std::vector<fuse::Record> records;
    for (const uint32_t inst : instances) {
      records.push_back({inst, random_repair(h.shape(static_cast<int>(inst)), rng)});
    }
    base.segments.push_back(records);
    base.image.append(records);
  }
  check(base.image.end == 249, "base image ends at %u", base.image.end);
  uint32_t count = 0;
  for (const auto& segment : base.segments) count += static_cast<uint32_t>(segment.size());
  const uint32_t segments = static_cast<uint32_t>(base.segments.size());
  bench.fuse().array = base.image.raw;

  seed_commit_rows(bench, "seed");
  add_fault(h, kCommitCell);
  const std::vector<fuse::Record> records = analyze_commit_cell(bench, "stuck cell");
  program_stuck_crc(bench, 249, records, "PROGRAM into the last words");
  check(bench.rd(kFuseImage) == image_reg(249, segments, count), "FUSE_IMAGE 0x%08x after the scan",
        bench.rd(kFuseImage));

  const uint32_t full_image = image_reg(256, segments, count);
  const std::vector<RepairWord> kept = fuse::merge(base.segments, bench.spares);
  load_past_cut(bench, full_image, kept, "LOAD with the cut segment in the last words");
  recover_nothing(bench, full_image, "RECOVER with the cut segment in the last words");

  // No room, nothing written and the chain left as it was
  seed_commit_rows(bench, "seed again");
  analyze_commit_cell(bench, "stuck cell again");
  const fuse::Array before = bench.fuse().array;
  const uint64_t pulses = bench.fuse().pulses;
  const uint32_t chain = bench.rd(kChainStatus);
  const uint32_t load_fields = bench.rd(kFuseStatus) & 0xFFCu;
  uint32_t status = 0;
  check(bench.command(kCmdProgram, &status), "PROGRAM refused");
  check(status == (load_fields | (kResNoRoom << 12)),
        "FUSE_STATUS 0x%04x after PROGRAM, expected 0x%04x (no room)", status,
        load_fields | (kResNoRoom << 12));
  check(bench.fuse().array == before && bench.fuse().pulses == pulses,
        "PROGRAM without room wrote");
  check(bench.rd(kFuseImage) == full_image, "FUSE_IMAGE 0x%08x after the scan, expected 0x%08x",
        bench.rd(kFuseImage), full_image);
  check(bench.rd(kChainStatus) == chain, "PROGRAM without room changed CHAIN_STATUS 0x%x to 0x%x",
        chain, bench.rd(kChainStatus));
  bench.check_irq("PROGRAM without room");
  power_on_past_cut(bench, full_image, kept, "power-on with the cut segment in the last words");
  bench.check_port("cut segment in the last words");
}

// Raw images with a cut segment whose body holds the commit constant, void,
// uncorrectable or blank words. The body is never sensed.
void test_cut_segment_body() {
  Bench bench(16, 6000000);
  Harness& h = *bench.h;
  bench.timing(1, 2, 0);
  uint64_t rng = 0xC0B0;
  const std::vector<fuse::Record> first = random_segment(h, rng);
  const std::vector<fuse::Record> last = random_segment(h, rng);
  const std::vector<uint32_t> cut_data = fuse::segment_data({{0, commit_record_word()}});
  const uint64_t commit_code = fuse::encode(fuse::kCommit);

  struct Variant {
    std::string name;
    bool cut_first;  // the cut segment at word 0, the good segment after it
    bool void_after;  // a void word between the cut segment and the last segment
    uint32_t records;
    std::function<uint64_t(uint32_t, uint32_t)> body;  // word k of L
  };
  const auto written = [&](uint32_t k, uint32_t length) {
    return k + 2 == length ? commit_code : fuse::encode(cut_data[k]);
  };
  const std::vector<Variant> variants = {
      {"CRC word decodes to the commit constant", false, false, 1, written},
      {"CRC word decodes to the commit constant, cut segment first", true, false, 1, written},
      {"CRC word decodes to the commit constant, void word after", false, true, 1, written},
      {"every body word the commit constant", false, false, 1,
       [&](uint32_t, uint32_t) { return commit_code; }},
      {"commit constant with one flip", false, false, 2,
       [&](uint32_t k, uint32_t) { return commit_code ^ (uint64_t(1) << (k % 39)); }},
      {"uncorrectable body", false, false, 2,
       [&](uint32_t k, uint32_t) { return commit_code ^ (uint64_t(3) << (k % 30)); }},
      {"void body", false, false, 1, [&](uint32_t, uint32_t) { return fuse::kWordMask; }},
      {"blank body", false, false, 3, [&](uint32_t, uint32_t) { return uint64_t(0); }},
      {"valid headers in the body", false, false, 2,
       [&](uint32_t, uint32_t) { return fuse::encode(fuse::header_data(7)); }},
  };

  int tried = 0;
  for (const Variant& v : variants) {
    const uint32_t length = fuse::segment_length(v.records);
    fuse::Image image;
    if (!v.cut_first) image.append(first);
    const uint32_t p = image.end;
    image.raw[p] = fuse::encode(fuse::header_data(length));
    for (uint32_t k = 1; k + 1 < length; ++k) image.raw[p + k] = v.body(k, length);
    image.end += length;
    if (v.void_after) image.append_void();
    image.append(v.cut_first ? first : last);

    std::vector<std::vector<fuse::Record>> good = {first};
    if (!v.cut_first) good.push_back(last);
    uint32_t records = 0;
    for (const auto& segment : good) records += static_cast<uint32_t>(segment.size());
    const uint32_t expected_image =
        image_reg(image.end, static_cast<uint32_t>(good.size()), records);
    const std::vector<RepairWord> applied = fuse::merge(good, bench.spares);
    const size_t mark = bench.fuse().read_log.size();
    bench.fuse().array = image.raw;
    const fuse::LoadResult model = bench.load_and_check(image.raw, v.name);
    check(!model.corrupt() && model.interrupted && model.applied == applied &&
              model.void_word == v.void_after,
          "%s: model %s", v.name.c_str(), model.reason.c_str());
    const uint32_t status = bench.rd(kFuseStatus);
    const uint32_t expected = kCutLoadStatus | (v.void_after ? kFsVoid : 0u);
    check(status == expected, "%s: FUSE_STATUS 0x%04x, expected 0x%04x", v.name.c_str(), status,
          expected);
    check(bench.rd(kFuseImage) == expected_image, "%s: FUSE_IMAGE 0x%08x, expected 0x%08x",
          v.name.c_str(), bench.rd(kFuseImage), expected_image);
    check(bench.applied() == applied, "%s: applied repair", v.name.c_str());
    uint32_t body_reads = 0;
    for (size_t k = mark; k < bench.fuse().read_log.size(); ++k) {
      const uint32_t w = bench.fuse().read_log[k].second;
      body_reads += w > p && w + 1 < p + length;
    }
    check(body_reads == 0, "%s: %u words of the cut segment body sensed", v.name.c_str(),
          body_reads);
    ++tried;
    if (current->failures > 20) return;
  }

  // Power-on of the first image, then PROGRAM appends after its last segment
  fuse::Image image;
  image.append(first);
  const uint32_t p = image.end;
  for (uint32_t k = 0; k < 7; ++k) image.raw[p + k] = k == 6 ? 0 : written(k, 7);
  image.end += 7;
  bench.fuse().array = image.raw;
  const std::vector<RepairWord> kept = fuse::merge({first}, bench.spares);
  power_on_past_cut(bench, image_reg(p + 7, 1, static_cast<uint32_t>(first.size())), kept,
                    "power-on, CRC word decodes to the commit constant");
  bench.timing(1, 2, 0);
  const Fault other{6, 1, 5, 3, 9};
  add_fault(h, other);
  const std::vector<fuse::Record> appended =
      analyze_and_check(bench, {other}, 1u << 6, "append after the cut segment");
  program_ok(bench, p + 7, appended, image_reg(p + 7, 1, static_cast<uint32_t>(first.size())),
             "PROGRAM after the cut segment");
  const uint32_t total = static_cast<uint32_t>(first.size() + appended.size());
  load_past_cut(bench, image_reg(p + 7 + fuse::segment_length(appended.size()), 2, total),
                fuse::merge({first, appended}, bench.spares), "LOAD of the appended image");
  tried += 2;
  note("%d images tried", tried);
}

// A core reset or power cut in mid-PROGRAM once record word 1, equal to the
// commit constant, has been written: the next load skips the segment
void test_program_cut_after_commit_record() {
  Bench bench(32, 8000000);
  Harness& h = *bench.h;
  add_fault(h, kCommitCell);
  const std::vector<uint32_t> data = fuse::segment_data({{0, commit_record_word()}});
  std::vector<uint32_t> written(data.size() + 1, 0);  // pulses once words 0 to k - 1 are done
  for (size_t k = 0; k < data.size(); ++k) written[k + 1] = written[k] + ones_in({data[k]});
  const uint32_t crc_half = written[5] + (written[6] - written[5]) / 2;
  struct Cut {
    const char* where;
    uint32_t pulses;
    bool power;
  };
  const std::vector<Cut> cuts = {
      {"core reset after record word 1", written[3], false},
      {"core reset after record word 2", written[4], false},
      {"core reset after record word 3", written[5], false},
      {"core reset in the CRC word", crc_half, false},
      {"core reset after the CRC word", written[6], false},
      {"power cut after record word 1", written[3], true},
      {"power cut after the CRC word", written[6], true},
  };
  const std::vector<RepairWord> zero(h.num_inst());

  for (size_t n = 0; n < cuts.size(); ++n) {
    const Cut& cut = cuts[n];
    const std::string label = cut.where;
    bench.fuse().array = fuse::Array{};
    bench.timing(2, 2, 0);
    seed_commit_rows(bench, label + ", seed");
    const std::vector<fuse::Record> records = analyze_commit_cell(bench, label + ", stuck cell");
    const uint32_t load_fields = bench.rd(kFuseStatus) & 0xFFCu;
    bench.fuse().pulses = 0;
    check(!bench.refused(kFuseCmd, kCmdProgram), "%s: PROGRAM refused", label.c_str());
    check(h.run_until([&] { return bench.fuse().pulses >= cut.pulses; }, 400000),
          "%s: %u pulses not reached", label.c_str(), cut.pulses);
    if (cut.power) {
      h.set_por_n(false);
    } else {
      h.set_rst_n(false);
    }
    h.clock(3);
    const fuse::Array left = bench.fuse().array;
    for (size_t k = 0; k < 3; ++k) {
      check(left[k] == fuse::encode(data[k]), "%s: word %zu is %s", label.c_str(), k,
            fuse::hex_word(left[k]).c_str());
    }
    check(left[6] == 0, "%s: commit position written", label.c_str());

    if (cut.power) {
      bench.reset_timing();
      h.clock(2);
      bench.read_from = bench.fuse().read_log.size();
      h.set_por_n(true);
      const size_t changes = bench.repair_changes.size();
      bench.wait_idle();
      bench.check_load(fuse::load(left, bench.spares), {}, false, true, changes, label);
      const uint32_t status = bench.rd(kFuseStatus);
      const uint32_t expected = kCutLoadStatus & ~(0x7u << 12);
      check(status == expected, "%s: FUSE_STATUS 0x%04x after the power-on load, expected 0x%04x",
            label.c_str(), status, expected);
      check(bench.rd(kFuseImage) == image_reg(7, 0, 0) && bench.applied() == zero &&
                h.repair_valid(),
            "%s: FUSE_IMAGE 0x%08x, applied repair or o_repair_valid after the power-on load",
            label.c_str(), bench.rd(kFuseImage));
      bench.timing(2, 2, 0);
    } else {
      h.clock(2);
      h.set_rst_n(true);
      h.clock(4);
      const uint32_t status = bench.rd(kFuseStatus);
      check(status == load_fields && bench.rd(kFuseImage) == 0,
            "%s: FUSE_STATUS 0x%04x, expected 0x%04x, and FUSE_IMAGE 0x%08x, expected the scan of "
            "the blank array, after the core reset",
            label.c_str(), status, load_fields, bench.rd(kFuseImage));
      check(bench.rd(kIrqStatus) == 0, "%s: IRQ_STATUS 0x%x after the core reset", label.c_str(),
            bench.rd(kIrqStatus));
      check(bench.applied()[0] == commit_seed() && h.repair_valid(),
            "%s: applied repair or o_repair_valid changed by the core reset", label.c_str());
      bench.timing(2, 2, 0);
      load_past_cut(bench, image_reg(7, 0, 0), zero, label + ", LOAD");
    }
    recover_nothing(bench, image_reg(7, 0, 0), label + ", RECOVER");

    // A later PROGRAM appends after the cut segment
    if (n == 0 || cut.power) {
      seed_commit_rows(bench, label + ", seed again");
      const std::vector<fuse::Record> later =
          analyze_commit_cell(bench, label + ", stuck cell again");
      program_ok(bench, 7, later, image_reg(7, 0, 0), label + ", later PROGRAM");
      load_past_cut(bench, image_reg(14, 1, 1), fuse::merge({later}, bench.spares),
                    label + ", LOAD after the later PROGRAM");
    }
    bench.check_port(label);
    if (current->failures > 20) return;
  }
}

// A failed append, then a later PROGRAM cut by a core reset in its header or in
// its commit word. RECOVER walks past the cut segment, repairs the partial word
// behind it, and the loads after it keep the earlier segment.
void test_recover_after_failed_append() {
  Bench bench(36, 8000000);
  Harness& h = *bench.h;
  add_fault(h, kCommitCell);
  uint64_t rng = 0xC09;
  const std::vector<fuse::Record> earlier = {{1, random_repair(h.shape(1), rng)},
                                             {5, random_repair(h.shape(5), rng)}};
  fuse::Image base;
  base.append(earlier);
  const uint32_t p = base.end;
  const uint32_t q = p + 7;  // header position of the later segment
  const uint32_t count = static_cast<uint32_t>(earlier.size());
  const std::vector<uint32_t> data = fuse::segment_data({{0, commit_record_word()}});
  uint32_t body = 0;  // pulses of the later segment up to its commit word
  for (size_t k = 0; k + 1 < data.size(); ++k) body += ones_in({data[k]});
  const uint64_t commit_code = fuse::encode(fuse::kCommit);

  // Bits 0 and 1 are the first two pulses of both the header and the commit word
  const uint64_t two_pulses = 0x3;
  check((fuse::encode(data[0]) & two_pulses) == two_pulses &&
            (commit_code & two_pulses) == two_pulses,
        "bits 0 and 1 not set in the header or commit codeword");

  struct Cut {
    const char* where;
    uint32_t pulses;
    uint32_t word;  // the partial word
    uint64_t left;  // its contents after the cut
  };
  const std::vector<Cut> cuts = {
      {"later header cut", 2, q, two_pulses},
      {"later commit word cut", body + 2, q + 6, two_pulses},
  };
  const std::vector<RepairWord> kept = fuse::merge({earlier}, bench.spares);

  for (const Cut& cut : cuts) {
    const std::string label = cut.where;
    const bool header = cut.word == q;
    bench.timing(2, 2, 0);
    bench.fuse().stuck.clear();
    bench.fuse().array = base.raw;
    bench.load_and_check(base.raw, label + ", base image");
    seed_commit_rows(bench, label + ", seed");
    const std::vector<fuse::Record> records = analyze_commit_cell(bench, label + ", stuck cell");
    program_stuck_crc(bench, p, records, label + ", failed PROGRAM");

    // Later PROGRAM, cut after the pulses given
    analyze_commit_cell(bench, label + ", stuck cell again");
    bench.fuse().pulses = 0;
    check(!bench.refused(kFuseCmd, kCmdProgram), "%s: PROGRAM refused", label.c_str());
    check(h.run_until([&] { return bench.fuse().pulses >= cut.pulses; }, 400000),
          "%s: %u pulses not reached", label.c_str(), cut.pulses);
    h.set_rst_n(false);
    h.clock(3);
    h.set_rst_n(true);
    h.clock(4);
    const fuse::Array left = bench.fuse().array;
    check(left[cut.word] == cut.left, "%s: partial word %u is %s, expected %s", label.c_str(),
          cut.word, fuse::hex_word(left[cut.word]).c_str(), fuse::hex_word(cut.left).c_str());
    for (uint32_t w = q; w < cut.word; ++w) {
      check(left[w] == fuse::encode(data[w - q]), "%s: word %u is %s", label.c_str(), w,
            fuse::hex_word(left[w]).c_str());
    }
    for (uint32_t w = cut.word + 1; w < fuse::kWords; ++w) {
      check(left[w] == 0, "%s: word %u past the partial word written", label.c_str(), w);
    }
    check(bench.applied()[0] == commit_seed() && h.repair_valid(),
          "%s: applied repair or o_repair_valid changed by the core reset", label.c_str());

    // LOAD flags the partial word
    bench.timing(2, 2, 0);
    const fuse::LoadResult cut_model = bench.load_and_check(left, label + ", LOAD");
    check(cut_model.corrupt(), "%s: model reads the cut image as good", label.c_str());

    // RECOVER voids the header or completes the commit word, nothing else
    const uint32_t load_fields = bench.rd(kFuseStatus) & 0xFFCu;
    const uint64_t pulses = bench.fuse().pulses;
    uint32_t status = 0;
    check(bench.recover(&status), "%s: RECOVER refused", label.c_str());
    check(status == (load_fields | (kResOk << 12)),
          "%s: FUSE_STATUS 0x%04x after RECOVER, expected 0x%04x", label.c_str(), status,
          load_fields | (kResOk << 12));
    fuse::Array repaired = left;
    repaired[cut.word] = header ? fuse::kWordMask : (commit_code | cut.left);
    check(bench.fuse().array == repaired, "%s: RECOVER left word %u as %s, expected %s",
          label.c_str(), cut.word, fuse::hex_word(bench.fuse().array[cut.word]).c_str(),
          fuse::hex_word(repaired[cut.word]).c_str());
    const uint32_t missing = static_cast<uint32_t>(__builtin_popcountll(repaired[cut.word]) -
                                                   __builtin_popcountll(cut.left));
    check(bench.fuse().pulses - pulses == missing, "%s: RECOVER gave %llu pulses, expected %u",
          label.c_str(), static_cast<unsigned long long>(bench.fuse().pulses - pulses), missing);
    bench.check_irq(label + ", RECOVER");

    // LOAD and power-on after RECOVER
    const std::vector<RepairWord> applied =
        header ? kept : fuse::merge({earlier, {{0, commit_record_word()}}}, bench.spares);
    const uint32_t image = header ? image_reg(q + 1, 1, count) : image_reg(q + 7, 2, count + 1);
    const uint32_t expected = kCutLoadStatus | (header ? kFsVoid : 0u);
    const fuse::LoadResult model = bench.load_and_check(repaired, label + ", LOAD after RECOVER");
    check(!model.corrupt() && model.interrupted && model.void_word == header &&
              model.applied == applied && model.fuse_image_reg() == image,
          "%s: model after RECOVER %s", label.c_str(),
          model.corrupt() ? model.reason.c_str() : "differs");
    check(bench.rd(kFuseStatus) == expected && bench.rd(kFuseImage) == image,
          "%s: FUSE_STATUS 0x%04x, expected 0x%04x, FUSE_IMAGE 0x%08x, expected 0x%08x after "
          "RECOVER",
          label.c_str(), bench.rd(kFuseStatus), expected, bench.rd(kFuseImage), image);
    check(bench.applied() == applied && h.repair_valid(),
          "%s: applied repair or o_repair_valid after RECOVER", label.c_str());
    bench.power_on_and_check(repaired, label + ", power-on after RECOVER");
    check(bench.rd(kFuseStatus) == (expected & ~(0x7u << 12)) && bench.applied() == applied,
          "%s: FUSE_STATUS 0x%04x or applied repair after the power-on load", label.c_str(),
          bench.rd(kFuseStatus));

    // After a voided header the next PROGRAM appends behind the void word
    if (header) {
      bench.timing(2, 2, 0);
      seed_commit_rows(bench, label + ", seed after RECOVER");
      const std::vector<fuse::Record> later =
          analyze_commit_cell(bench, label + ", stuck cell after RECOVER");
      program_ok(bench, q + 1, later, image, label + ", PROGRAM after RECOVER");
      const std::vector<RepairWord> both = fuse::merge({earlier, later}, bench.spares);
      const fuse::LoadResult last =
          bench.load_and_check(bench.fuse().array, label + ", LOAD of the appended image");
      check(!last.corrupt() && last.interrupted && last.void_word && last.applied == both &&
                last.fuse_image_reg() == image_reg(q + 8, 2, count + 1),
            "%s: model of the appended image", label.c_str());
      check(bench.rd(kFuseStatus) == expected && bench.applied() == both,
            "%s: FUSE_STATUS 0x%04x or applied repair after the appended image", label.c_str(),
            bench.rd(kFuseStatus));
    }
    bench.check_port(label);
    if (current->failures > 20) return;
  }
}

// Pulses after which the block could not append again, per kind of cut
struct CutSummary {
  bool ran = false;
  uint32_t pulses = 0;
  std::vector<uint32_t> lost;
};
CutSummary cut_summary[2];

// A power cut or core reset after every pulse of a PROGRAM (DR-9, SR-3)
void test_program_cut(bool power) {
  CutSummary& summary = cut_summary[power ? 1 : 0];
  summary = CutSummary();
  Bench bench(power ? 25 : 26, 8000000);
  Harness& h = *bench.h;
  const Fault fault{6, 1, 5, 3, 9};
  add_fault(h, fault);
  uint64_t rng = 0xC07;
  TestImage base;
  base.segments = {{{1, random_repair(h.shape(1), rng)}, {5, random_repair(h.shape(5), rng)}}};
  base.image.append(base.segments[0]);
  const std::vector<RepairWord> earlier = fuse::merge(base.segments, bench.spares.size());
  const std::vector<fuse::Record> records = {
      {6, analyze_cell(h.shape(6), RepairWord(), fault_addr(h, fault), 9).word}};
  const uint32_t total = ones_in(fuse::segment_data(records));
  const uint32_t p = base.image.end;
  int interrupted = 0;
  int partial_header = 0;
  int partial_commit_word = 0;
  int commit_cut = 0;
  int complete = 0;

  for (uint32_t k = 1; k <= total; ++k) {
    bench.timing(2, 2, 0x0000);
    bench.load_and_check(base.image.raw, "base image");
    analyze_and_check(bench, {fault}, 1u << 6, "before the cut");
    bench.fuse().pulses = 0;
    check(!bench.refused(kFuseCmd, kCmdProgram), "PROGRAM refused");
    h.run_until([&] { return bench.fuse().pulses >= k; }, 200000);
    if (power) {
      h.set_por_n(false);
    } else {
      h.set_rst_n(false);
    }
    h.clock(3);
    const fuse::Array cut = bench.fuse().array;
    const fuse::LoadResult model = fuse::load(cut, bench.spares);
    const std::string label =
        (power ? "power cut after pulse " : "core reset after pulse ") + std::to_string(k);

    // Power on, or LOAD after the core reset
    if (power) {
      bench.reset_timing();
      h.clock(2);
      h.set_por_n(true);
      const size_t changes = bench.repair_changes.size();
      bench.wait_idle();
      bench.check_load(model, {}, false, true, changes, label);
    } else {
      h.clock(2);
      h.set_rst_n(true);
      h.clock(4);
      check(bench.applied() == earlier && h.repair_valid(), "%s: applied repair changed",
            label.c_str());
      bench.timing(2, 2, 0x0000);
      bench.load_and_check(cut, label);
    }

    // What the cut left, by the rules
    const uint64_t head = cut[p];
    const fuse::Decoded decoded = fuse::decode(head);
    const uint32_t head_length = decoded.data & 0xFF;
    const bool header_valid = decoded.ok() && fuse::valid_header(decoded.data);
    bool tail_blank = true;
    for (uint32_t w = p + 1; w < fuse::kWords; ++w) tail_blank &= fuse::is_blank(cut[w]);
    const bool partial =
        !fuse::is_blank(head) && !fuse::is_void(head) && !header_valid && tail_blank;

    // A partial commit word: the rest of the segment passes the load checks, the
    // commit position is neither blank nor the commit word, it has at most one
    // set bit outside the commit codeword, and only blank words follow it.
    bool partial_commit = false;
    uint64_t commit_target = 0;
    if (header_valid && p + head_length <= static_cast<uint32_t>(fuse::kWords)) {
      const uint32_t c = p + head_length - 1;
      const uint64_t codeword = fuse::encode(fuse::kCommit);
      bool after_blank = true;
      for (uint32_t w = c + 1; w < fuse::kWords; ++w) after_blank &= fuse::is_blank(cut[w]);
      const fuse::Decoded commit = fuse::decode(cut[c]);
      const bool exact = commit.ok() && commit.data == fuse::kCommit;
      fuse::Array completed = cut;
      completed[c] = codeword | cut[c];
      const fuse::LoadResult completed_load = fuse::load(completed, bench.spares);
      partial_commit = after_blank && !fuse::is_blank(cut[c]) && !exact &&
                       __builtin_popcountll(cut[c] & ~codeword) <= 1 && !completed_load.corrupt();
      commit_target = completed[c];
    }
    if (!model.corrupt()) {
      check(model.applied == earlier || model.applied[6] == records[0].repair,
            "%s: model applies neither the earlier segments nor the new one", label.c_str());
      if (model.interrupted)
        ++interrupted;
      else
        ++complete;
    } else if (partial) {
      ++partial_header;
    } else if (partial_commit) {
      ++partial_commit_word;
    } else {
      ++commit_cut;
      note("%s: image corrupt and not recoverable by RECOVER (%s)", label.c_str(),
           model.reason.c_str());
    }

    // RECOVER, then a later PROGRAM
    bench.timing(2, 2, 0x0000);
    uint32_t status = 0;
    const uint64_t pulses = bench.fuse().pulses;
    check(bench.recover(&status), "%s: RECOVER refused", label.c_str());
    if (partial) {
      check(bench.fuse().array[p] == fuse::kWordMask && result_of(status) == kResOk,
            "%s: RECOVER did not void the partial header (%s, result %u)", label.c_str(),
            fuse::hex_word(bench.fuse().array[p]).c_str(), result_of(status));
    } else if (partial_commit) {
      const uint32_t c = p + head_length - 1;
      check(bench.fuse().array[c] == commit_target && result_of(status) == kResOk,
            "%s: RECOVER did not complete the partial commit word (%s, result %u)", label.c_str(),
            fuse::hex_word(bench.fuse().array[c]).c_str(), result_of(status));
    } else {
      check(bench.fuse().pulses == pulses && bench.fuse().array == cut, "%s: RECOVER wrote",
            label.c_str());
    }
    bench.check_irq(label + " RECOVER");
    const fuse::Array recovered = bench.fuse().array;
    const fuse::LoadResult after = bench.load_and_check(recovered, label + ", after RECOVER");
    analyze_and_check(bench, {fault}, 1u << 6, label + ", next run");
    const bool covered = !after.corrupt() && after.applied[6] == records[0].repair;
    check(bench.command(kCmdProgram, &status), "%s: later PROGRAM refused", label.c_str());
    const uint32_t expected = after.corrupt() ? kResCorrupt : (covered ? kResNothing : kResOk);
    check(result_of(status) == expected, "%s: later PROGRAM result %u, expected %u", label.c_str(),
          result_of(status), expected);
    bench.check_irq(label + " later PROGRAM");
    const fuse::LoadResult last = bench.load_and_check(bench.fuse().array, label + ", final load");
    const std::vector<RepairWord> now = bench.applied();
    const bool both = (result_of(status) == kResOk || result_of(status) == kResNothing) &&
                      now[1] == earlier[1] && now[5] == earlier[5] && now[6] == records[0].repair;
    if (!both) summary.lost.push_back(k);
    if (!after.corrupt()) {
      check(!last.corrupt() && last.applied[1] == earlier[1] && last.applied[5] == earlier[5] &&
                last.applied[6] == records[0].repair,
            "%s: final image does not hold both segments", label.c_str());
    }
    if (current->failures > 30) return;
  }
  summary.ran = true;
  summary.pulses = total;
  note(
      "%u pulses: %d left an interrupted segment, %d a partial header, %d a partial commit word, "
      "%d another corrupt image, %d a complete segment",
      total, interrupted, partial_header, partial_commit_word, commit_cut, complete);
}

// A core reset in the middle of a program pulse: the pulse drops in the cycle
// the reset arrives, the bit is not blown, and the port stays at 0 in reset.
void test_program_cut_in_pulse() {
  Bench bench(27, 4000000);
  Harness& h = *bench.h;
  const Fault fault{6, 1, 5, 3, 9};
  add_fault(h, fault);
  uint64_t rng = 0xC08;
  TestImage base;
  base.segments = {{{1, random_repair(h.shape(1), rng)}}};
  base.image.append(base.segments[0]);
  bench.timing(2, 40, 0x0000);
  bench.load_and_check(base.image.raw, "base image");
  analyze_and_check(bench, {fault}, 1u << 6, "before the cut");
  bench.fuse().pulses = 0;
  bench.fuse().cut_pulses = 0;
  const fuse::Array before = bench.fuse().array;
  check(!bench.refused(kFuseCmd, kCmdProgram), "PROGRAM refused");

  // Into the middle of the first pulse
  bool high = h.run_until([&] { return h.dut().o_fuse_pgm != 0; }, 200000);
  check(high, "no program pulse");
  if (!high) return;
  h.clock(20);
  check(h.dut().o_fuse_pgm != 0, "program pulse shorter than FUSE_PULSE");
  h.set_rst_n(false);
  h.clock(1);
  check(h.dut().o_fuse_pgm == 0, "program pulse still high in the cycle the core reset arrived");
  bool quiet = true;
  for (int c = 0; c < 6; ++c) {
    h.clock(1);
    quiet &= h.dut().o_fuse_pgm == 0 && h.dut().o_fuse_sense == 0;
  }
  check(quiet, "fuse port active in core reset");
  h.set_rst_n(true);
  h.clock(4);
  check(bench.fuse().cut_pulses == 1 && bench.fuse().pulses == 0,
        "cut pulse not seen as cut: %llu cut, %llu full",
        static_cast<unsigned long long>(bench.fuse().cut_pulses),
        static_cast<unsigned long long>(bench.fuse().pulses));
  check(bench.fuse().array == before, "a cut pulse blew a bit");
}

// DR-9: after a cut at any pulse the block appends again
void test_program_cut_recoverable() {
  for (const bool power : {true, false}) {
    const CutSummary& summary = cut_summary[power ? 1 : 0];
    const char* kind = power ? "power cut" : "core reset";
    check(summary.ran, "the %s sweep did not run to its end", kind);
    if (!summary.ran || summary.lost.empty()) continue;
    check(false,
          "%s after %zu of %u pulses (pulse %u to %u) leaves an image that neither RECOVER nor "
          "a later PROGRAM brings back to both segments",
          kind, summary.lost.size(), summary.pulses, summary.lost.front(), summary.lost.back());
  }
}

}  // namespace

// SUITE

int main(int argc, char** argv) {
  const std::vector<Case> load_tests = {
      {"macro_model", test_macro_model},
      {"por_blank", test_por_blank},
      {"all_ones", test_all_ones},
      {"single_flips", test_single_flips},
      {"multi_flips_word", test_multi_flips_word},
      {"multi_flips_spread", test_multi_flips_spread},
      {"header_cases", test_header_cases},
      {"illegal_records", test_illegal_records},
      {"void_interrupted", test_void_interrupted},
      {"retry_attempts", test_retry_attempts},
      {"read_command", test_read_command},
      {"resets_during_load", test_resets_during_load},
      {"core_reset_keeps_repair", test_core_reset_keeps_repair},
      {"first_access_after_reset", test_first_access_after_reset},
      {"refusals_irq", test_refusals_irq},
      {"cut_segment_body", test_cut_segment_body},
  };
  const std::vector<Case> program_tests = {
      {"program_refused", test_program_refused},
      {"program_sessions", test_program_sessions},
      {"program_results", test_program_results},
      {"program_weak_stray", test_program_weak_stray},
      {"program_void_append", test_program_void_append},
      {"load_during_search", test_load_during_search},
      {"failed_append_commit_record", test_failed_append_commit_record},
      {"failed_append_after_good", test_failed_append_after_good},
      {"failed_append_twice", test_failed_append_twice},
      {"failed_commit_record_word", test_failed_commit_record_word},
      {"failed_append_last_words", test_failed_append_last_words},
  };
  const std::vector<Case> cut_tests = {
      {"program_cut_power", [] { test_program_cut(true); }},
      {"program_cut_core_reset", [] { test_program_cut(false); }},
      {"program_cut_in_pulse", test_program_cut_in_pulse},
      {"program_cut_after_commit_record", test_program_cut_after_commit_record},
      {"recover_after_failed_append", test_recover_after_failed_append},
      {"program_cut_recoverable", test_program_cut_recoverable},
  };
  const std::vector<CaseGroup> groups = {
      {"load", load_tests}, {"program", program_tests}, {"cut", cut_tests}};
  return run_selected(Arguments(argc, argv).names(), cases_of(groups), groups);
}

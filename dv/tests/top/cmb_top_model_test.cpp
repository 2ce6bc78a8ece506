#include <algorithm>
#include <chrono>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "cmb_harness.h"
#include "cmb_ref_model.h"
#include "cmb_test_common.h"

using namespace cmb;
using namespace cmb::test;

namespace {

const char* const kAlgNames[4] = {"March C-", "March RAW", "checkerboard", "address decoder"};

// FAULT MAPS
// Kinds whose effect depends only on the access sequence of the instance. Retention
// faults are left out because the model does not reproduce the RTL's idle cycles.
struct FaultPicker {
  const InstShape& shape;
  uint64_t state;

  uint32_t below(uint32_t limit) { return static_cast<uint32_t>(splitmix(state) % limit); }
  uint32_t word() { return shape.pack(below(shape.banks), below(shape.rows), below(shape.colmux)); }
  uint32_t bit() { return below(std::min<uint32_t>(shape.width, 144)); }
  std::string cell() { return std::to_string(word()) + ":" + std::to_string(bit()); }

  std::string make(int kind) {
    switch (kind % 13) {
      case 0: return std::string(below(2) ? "<x/1> " : "<x/0> ") + cell();
      case 1: return std::string(below(2) ? "<^/0> " : "<v/1> ") + cell();
      case 2: return std::string(below(2) ? "<^/~> " : "<v/~> ") + cell() + " " + cell();
      case 3: return std::string(below(2) ? "<^/0> " : "<v/1> ") + cell() + " " + cell();
      case 4: return std::string(below(2) ? "<1/0> " : "<0/1> ") + cell() + " " + cell();
      case 5: return "<r/~> " + cell();
      case 6: return "<rr/~> " + cell();
      case 7: return std::string(below(2) ? "<00/1> " : "<11/0> ") + cell();
      case 8: return "<x/L> " + cell();
      case 9: return "AF alias " + two_words();
      case 10: return "AF multi " + two_words();
      case 11: return "AF none " + std::to_string(word());
      default: return "ADOF " + std::to_string(word()) + " " + std::to_string(below(shape.aw()));
    }
  }

  std::string two_words() {
    const uint32_t a = word();
    uint32_t b = word();
    while (b == a) b = word();
    return std::to_string(a) + " " + std::to_string(b);
  }
};

// A few faults of different kinds in every selected instance, the same map for a seed
void inject(Harness& h, uint32_t sel, uint64_t seed, int per_instance) {
  for (int i = 0; i < h.num_inst(); ++i) {
    h.mem(i).clear_faults();
    if (!((sel >> i) & 1u)) continue;
    FaultPicker picker{h.shape(i), seed * 1000003u + static_cast<uint64_t>(i)};
    for (int j = 0; j < per_instance; ++j) {
      const int kind = (i * 5 + j * 3 + static_cast<int>(seed)) % 13;
      const std::string fault = picker.make(kind);
      try {
        h.mem(i).add_fault(fault);
      } catch (const std::exception& error) {
        check(false, "fault '%s' on instance %d: %s", fault.c_str(), i, error.what());
      }
    }
  }
}

// MODEL AND RTL RUN
// STATUS after done as the specification gives it. ra_valid is left out because it
// follows the repair search, which the model does not predict. The fuse array of the
// harness is blank, so the power-on load ends with repair_valid set.
constexpr uint32_t kStatusCompared = ~kStRaValid;

uint32_t expected_status(const RunOutcome& want) {
  uint32_t status = kStReady | kStDone | kStRepairValid;
  if (want.inst_fail != 0) status |= kStFail;
  if (want.err_code != 0) status |= kStError | (want.err_code << 8);
  if (want.overweight != 0) status |= kStOverweight;
  return status;
}

void compare(Harness& h, const RunOutcome& want, const RunResult& seen, const char* label) {
  compare_fail_counts(h, seen, want, label);
  const uint32_t status = expected_status(want);
  check((seen.status & kStatusCompared) == status, "%s: STATUS 0x%08x expected 0x%08x", label, seen.status,
        status);
  check(seen.steps == want.steps, "%s: STEPS %u model %u", label, seen.steps, want.steps);
  check(h.fail() == (want.inst_fail != 0), "%s: o_fail %d", label, h.fail());
}

RunResult run_compared(Harness& h, const RunConfig& config, const char* label, RunOutcome* outcome = nullptr,
                       const std::function<void()>& while_busy = nullptr) {
  check(!load_run_program(h, config), "%s: microcode load refused", label);
  check(!h.reg_write(kByteMask, config.byte_mask), "%s: BYTE_MASK write refused", label);
  const auto model_begin = std::chrono::steady_clock::now();
  const RunOutcome want = predict(h, config);
  arm(h, case_bound(run_bound(want)));
  const auto rtl_begin = std::chrono::steady_clock::now();

  const RunSpec spec = spec_of(config, want.slots + want.pause_cycles + 8 * uint64_t(want.steps) + 20000);
  const uint64_t asserts_before = h.assertion_errors();
  RunResult seen;
  if (while_busy) {
    const bool refused = h.start(spec);
    const uint64_t start_cycle = h.cycle();
    while_busy();
    seen = h.wait_done(spec.timeout_cycles, start_cycle);
    seen.start_refused = refused;
  } else {
    seen = h.run(spec);
  }
  const auto rtl_end = std::chrono::steady_clock::now();
  compare(h, want, seen, label);
  if ((seen.status ^ expected_status(want)) & kStRepairValid) {
    note("%s: o_repair_valid %d", label, h.repair_valid());
  }
  check(h.assertion_errors() == asserts_before, "%s: %llu assertion errors", label,
        static_cast<unsigned long long>(h.assertion_errors() - asserts_before));
  const double model_seconds = std::chrono::duration<double>(rtl_begin - model_begin).count();
  const double rtl_seconds = std::chrono::duration<double>(rtl_end - rtl_begin).count();
  note("%s: RUN_CYCLES %u, model slots %llu, STEPS %u, INST_FAIL 0x%02x (model %.1f s, RTL %.1f s)",
       label, seen.run_cycles, static_cast<unsigned long long>(want.slots), seen.steps, seen.inst_fail,
       model_seconds, rtl_seconds);
  if (outcome) *outcome = want;
  return seen;
}

// BUILT-IN SET ON EVERY INSTANCE

void test_builtin_all_default() {
  auto h = make_harness(201, case_bound(0));
  const uint32_t sel = h->all_inst_mask();
  inject(*h, sel, 1, 4);
  RunOutcome want;
  const RunResult seen = run_compared(*h, make_config(*h, mode_of(kSrcSet), sel), "built-in set", &want);
  check(want.groups.size() == 1 && want.groups[0] == sel, "model did not form one group of all instances");
  check(want.inst_fail == sel, "model INST_FAIL 0x%02x, the faults should show in every instance",
        want.inst_fail);
  std::string counts;
  for (const uint32_t count : seen.fail_count) counts += " " + std::to_string(count);
  note("built-in set on all instances: RUN_CYCLES %u, FAIL_COUNT%s", seen.run_cycles, counts.c_str());
}

// ONE BUILT-IN ALGORITHM AT A TIME

// Instances 1 to 6 only, so that elements are 2,048 long. The set test above runs the
// four algorithms over instances 0 and 7 as well.
void test_builtin_each_alg() {
  auto h = make_harness(202, case_bound(0));
  const uint32_t sel = 0x7E;
  for (uint32_t alg = 0; alg < 4; ++alg) {
    inject(*h, sel, 10 + alg, 3);
    run_compared(*h, make_config(*h, mode_of(kSrcOne, alg), sel), kAlgNames[alg]);
  }
}

// LOADED PROGRAM OVER EVERY INSTANCE

std::vector<uint64_t> every_mode_program() {
  return {bg_begin(0xFF, 1),
          element(false, false, kLinear, 0, {kW0}),
          element(true, true, kComplement, 0, {kR0, kW1}),
          bg_end(),
          rep_begin(1),
          element(false, true, kPow2, 1, {kW0, kR0}, 1),
          pause(15),
          element(true, false, kPow2, 7, {kR0, kIdleOp, kW1}),
          rep_end(),
          element(true, true, kLinear, 0, {kR1, kSkip1, kW0}),
          element(true, true, kPow2, 12, {kR0, kW1}),
          element(false, false, kComplement, 0, {kR1, kSkip0}),
          element(false, false, kPow2, 3, {kR1}),
          end()};
}

void test_ucode_all_default() {
  auto h = make_harness(203, case_bound(0));
  const uint32_t sel = h->all_inst_mask();
  inject(*h, sel, 3, 4);
  RunOutcome want;
  const RunConfig config = make_config(*h, mode_of(kSrcUcode), sel, every_mode_program());
  run_compared(*h, config, "every-mode program", &want);
  // BG_BEGIN, 10 background iterations of 3, REP_BEGIN, 2 repeats of 4, 5 after them
  check(want.steps == 1 + 10 * 3 + 1 + 2 * 4 + 5, "model STEPS %u", want.steps);
}

// GROUPS FROM THE TOGGLE BUDGET

void test_groups_by_budget() {
  auto h = make_harness(204, case_bound(0));
  const uint32_t sel = h->all_inst_mask();

  // Weights 8, 12, 3, 1, 10, 24, 4, 5. Budget 16 worked through by hand: {0, 2, 3, 6}
  // (8 + 3 + 1 + 4), then {1}, then {4, 7} (10 + 5), and instance 5 alone.
  // Budget 20 is the example of the specification.
  struct Case {
    uint32_t budget;
    uint32_t alg;
    std::vector<uint32_t> groups;
    uint32_t overweight;
  };
  const std::vector<Case> cases = {{16, 2, {0x4D, 0x02, 0x90, 0x20}, 0x20},
                                   {20, 2, {0x03, 0x5C, 0x20, 0x80}, 0x20}};
  for (const Case& c : cases) {
    inject(*h, sel, 40 + c.budget, 3);
    RunConfig config = make_config(*h, mode_of(kSrcOne, c.alg), sel);
    config.toggle_budget = c.budget;
    char label[64];
    std::snprintf(label, sizeof label, "budget %u, %s", c.budget, kAlgNames[c.alg]);

    // GROUP sampled while busy
    std::vector<uint32_t> seen_groups;
    int off_list = 0;
    auto sample = [&] {
      for (;;) {
        const uint32_t group = h->reg_read(kGroup);
        if (!h->busy()) break;
        if (std::find(c.groups.begin(), c.groups.end(), group) == c.groups.end()) ++off_list;
        else if (seen_groups.empty() || seen_groups.back() != group) seen_groups.push_back(group);
        h->clock(200);
      }
    };
    RunOutcome want;
    run_compared(*h, config, label, &want, sample);
    check(want.groups == c.groups && want.overweight == c.overweight,
          "%s: model groups differ from the hand list", label);
    check(seen_groups == c.groups, "%s: GROUP while busy showed %zu groups in order, expected %zu", label,
          seen_groups.size(), c.groups.size());
    check(off_list == 0, "%s: %d GROUP reads outside the group list", label, off_list);
    const uint32_t overweight = h->reg_read(kOverweight);
    check(overweight == c.overweight, "%s: OVERWEIGHT 0x%02x expected 0x%02x", label, overweight,
          c.overweight);
    const uint32_t status = h->reg_read(kStatus);
    check((status & kStOverweight) != 0, "%s: STATUS.overweight clear", label);
    std::string order;
    char text[32];
    for (const uint32_t group : seen_groups) {
      std::snprintf(text, sizeof text, " 0x%02x", group);
      order += text;
    }
    note("%s: GROUP while busy%s, OVERWEIGHT 0x%02x", label, order.c_str(), overweight);
  }
}

// DOWN PASSES OVER MIXED DEPTHS

uint32_t last_word(const InstShape& shape) {
  return shape.pack(shape.banks - 1, shape.rows - 1, shape.colmux - 1);
}

void test_mixed_shapes_down() {
  auto h = make_harness(205, case_bound(0));

  // Six compare reads per word, each element visits every in-range word once
  const std::vector<uint64_t> program = {element(true, false, kComplement, 0, {kW0}),
                                         element(true, true, kComplement, 0, {kR0, kW1}),
                                         element(true, false, kPow2, 1, {kR1, kW0}),
                                         element(true, true, kPow2, 4, {kR0, kW1, kR1}),
                                         element(true, false, kPow2, 9, {kR1}),
                                         element(true, true, kComplement, 0, {kR1, kW0}),
                                         end()};
  constexpr uint32_t kReads = 6;

  // Instances 2 to 6 (1024, 512, 640, 1536 and 256 words, two banks), then all eight
  for (const uint32_t sel : {0x7Cu, h->all_inst_mask()}) {
    for (int i = 0; i < h->num_inst(); ++i) {
      h->mem(i).clear_faults();
      if (!((sel >> i) & 1u)) continue;
      const InstShape& shape = h->shape(i);
      const uint32_t width = std::min<uint32_t>(shape.width, 144);
      h->mem(i).add_fault("<x/1> " + std::to_string(last_word(shape)) + ":" + std::to_string(width - 1));
      h->mem(i).add_fault("<x/0> " + std::to_string(last_word(shape)) + ":0");
      h->mem(i).add_fault("<x/1> 0:" + std::to_string(width / 2));
    }
    char label[64];
    std::snprintf(label, sizeof label, "sel 0x%02x", sel);
    const RunResult seen = run_compared(*h, make_config(*h, mode_of(kSrcUcode), sel, program), label);

    // From first principles: the last word fails every read, word 0 the reads of 0
    for (int i = 0; i < h->num_inst(); ++i) {
      const uint32_t expected = ((sel >> i) & 1u) ? kReads + 2 : 0;
      const uint32_t count = i < static_cast<int>(seen.fail_count.size()) ? seen.fail_count[i] : 0;
      check(count == expected, "%s: FAIL_COUNT[%d] %u expected %u (last word %u)", label, i, count, expected,
            last_word(h->shape(i)));
    }
  }
}

// BYTE MASK

void test_byte_mask() {
  auto h = make_harness(206, case_bound(0));
  const int wide = 5;   // 1536 x 144
  const int bytes = 6;  // 256 x 40, byte write
  const uint32_t sel = (1u << wide) | (1u << bytes);
  const uint32_t mask = 0x2A5A5;  // bytes 0, 2, 5, 7, 8, 10, 13, 15 and 17
  uint32_t active_mask = mask;

  // Write mask at the port: all ones within the width, BYTE_MASK bytes on byte write instances
  int wmask_wrong = 0;
  int writes_seen = 0;
  h->add_monitor([&](Harness& harness) {
    for (const int i : {wide, bytes}) {
      const MemPort& port = harness.mem_port(i);
      if (!port.test_mode || !port.ce || !port.we) continue;
      const InstShape& shape = harness.shape(i);
      Bits expected;
      for (uint32_t b = 0; b < shape.width; ++b)
        expected.set(static_cast<int>(b), !shape.byte_write || ((active_mask >> (b / 8)) & 1u));
      ++writes_seen;
      if (port.wmask != expected && wmask_wrong++ == 0) {
        note("instance %d write at 0x%x: wmask %s expected %s", i, port.addr,
             port.wmask.hex(static_cast<int>(shape.width)).c_str(),
             expected.hex(static_cast<int>(shape.width)).c_str());
      }
    }
  });

  // Stuck-at cells only, counted from March C- by hand: a cell stuck at 1 fails the
  // three r0 reads and a cell stuck at 0 the two r1 reads, in an active byte, and
  // nothing in an inactive byte. Byte 2 is active and byte 1 is inactive in both.
  for (const int i : {wide, bytes}) {
    h->mem(i).add_fault("<x/1> 17:20");
    h->mem(i).add_fault("<x/0> 18:17");
    h->mem(i).add_fault("<x/1> 19:9");
    h->mem(i).add_fault("<x/0> 20:14");
  }
  h->mem(wide).add_fault("<x/1> 21:140");  // byte 17, active
  h->mem(wide).add_fault("<x/0> 22:133");  // byte 16, inactive
  h->mem(bytes).add_fault("<x/1> 21:37");  // byte 4, inactive
  RunConfig config = make_config(*h, mode_of(kSrcOne, 0), sel);
  config.byte_mask = mask;
  const RunResult saf = run_compared(*h, config, "March C-, stuck-at");
  check(saf.fail_count[wide] == 3 + 2 + 3, "wide instance FAIL_COUNT %u expected 8", saf.fail_count[wide]);
  check(saf.fail_count[bytes] == 3 + 2, "byte write instance FAIL_COUNT %u expected 5",
        saf.fail_count[bytes]);

  // Coupling and transition faults across active and inactive bytes. Inactive bytes of
  // the byte write instance are never written, so their random contents stay. Expected
  // counts come from the reference model, which applies BYTE_MASK to writes and compares.
  for (const int i : {wide, bytes}) {
    h->mem(i).clear_faults();
    h->mem(i).add_fault("<^/~> 30:10 31:3");   // inactive aggressor, active victim
    h->mem(i).add_fault("<v/1> 32:4 33:12");   // active aggressor, inactive victim
    h->mem(i).add_fault("<1/0> 34:15 35:22");  // inactive aggressor, active victim
    h->mem(i).add_fault("<0/1> 36:23 36:16");  // active aggressor, active victim
    h->mem(i).add_fault("<^/0> 37:11");        // inactive
    h->mem(i).add_fault("<v/1> 38:1");         // active
    h->mem(i).add_fault("<r/~> 39:13");        // inactive
  }
  h->mem(bytes).add_fault("<^/~> 40:33 41:0");  // byte 4 inactive, byte 0 active
  h->mem(wide).add_fault("<^/~> 40:128 41:136");
  for (const uint32_t alg : {0u, 1u, 2u}) {
    config = make_config(*h, mode_of(kSrcOne, alg), sel);
    config.byte_mask = mask;
    char label[64];
    std::snprintf(label, sizeof label, "%s, coupling", kAlgNames[alg]);
    run_compared(*h, config, label);
  }

  // Backgrounds that differ across bytes, then walking past the 40-bit width on the
  // byte write instance alone to keep the walk short
  active_mask = 0x155AA;
  const std::vector<uint64_t> patterns = {bg_begin(0xCF, 1),
                                          element(false, false, kLinear, 0, {kW0}),
                                          element(true, true, kComplement, 0, {kR0, kW1, kR1}),
                                          bg_end(),
                                          end()};
  config = make_config(*h, mode_of(kSrcUcode), sel, patterns);
  config.byte_mask = active_mask;
  run_compared(*h, config, "background loop, mask 0x155aa");
  const std::vector<uint64_t> walk = {bg_begin((1u << kWalkOnes) | (1u << kWalkZeros), 43),
                                      element(false, false, kLinear, 0, {kW1}),
                                      element(true, false, kLinear, 0, {kR1}),
                                      bg_end(),
                                      end()};
  config = make_config(*h, mode_of(kSrcUcode), 1u << bytes, walk);
  config.byte_mask = active_mask;
  run_compared(*h, config, "walk to 43, mask 0x155aa");
  check(writes_seen > 0, "no test writes seen at the ports");
  check(wmask_wrong == 0, "%d test writes with a write mask other than BYTE_MASK", wmask_wrong);
  check(!h->reg_write(kByteMask, 0x3FFFF), "BYTE_MASK restore refused");
}

}  // namespace

// SUITE

int main(int argc, char** argv) {
  const std::vector<Case> cases = {
      {"builtin_all_default", test_builtin_all_default},
      {"builtin_each_alg", test_builtin_each_alg},
      {"ucode_all_default", test_ucode_all_default},
      {"groups_by_budget", test_groups_by_budget},
      {"mixed_shapes_down", test_mixed_shapes_down},
      {"byte_mask", test_byte_mask},
  };
  return run_selected(Arguments(argc, argv).names(), cases);
}

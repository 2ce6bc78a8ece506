#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "Vcmb_tb_top.h"
#include "cmb_harness.h"
#include "cmb_ref_model.h"
#include "cmb_test_common.h"

using namespace cmb;
using namespace cmb::test;

namespace {

// PNR BUILD
// Instance shapes of the specification's build table, in instance order
const std::vector<std::pair<uint32_t, uint32_t>> kShapes = {
    {256, 32}, {256, 32}, {256, 32}, {64, 21}, {64, 21}, {128, 64}, {128, 64}, {2048, 39}};
constexpr uint32_t kBuildValue = 0x001B0108;  // 8 SRAMs, 1 ROM port, repair, diagnostics, APB, transparent runs

// The analysis and fuse bits of STATUS depend on the repair flow, which these
// runs do not check. repair_valid is compared with its pin instead.
constexpr uint32_t kStatusMask = ~(kStRaValid | kStFuseBusy | kStRepairValid);

// HARNESS WITH PLUSARGS
// The fakeram models read their stuck-at fault from plusargs when the
// simulation starts, so a faulty macro needs a harness of its own.
std::unique_ptr<Harness> make_pnr_harness(uint64_t seed, uint64_t cycles,
                                          const std::vector<std::string>& plusargs) {
  static std::vector<std::string> words;
  static std::vector<char*> argv;
  words = {"cmb_pnr_test"};
  words.insert(words.end(), plusargs.begin(), plusargs.end());
  argv.clear();
  for (std::string& word : words) argv.push_back(word.data());

  auto harness = std::make_unique<Harness>(seed, static_cast<int>(argv.size()), argv.data());
  auto seen = std::make_shared<uint64_t>(UINT64_MAX);
  harness->add_monitor([seen](Harness& edge) {
    if (*seen == UINT64_MAX) return;
    const uint64_t errors = edge.assertion_errors();
    harness_assertions += errors - *seen;
    *seen = errors;
  });
  add_watchdog(*harness, &watchdog_limit);
  arm(*harness, kResetCycles);
  harness->reset_all();
  *seen = note_reset_assertions(*harness);
  arm(*harness, cycles);
  return harness;
}

// RUN AGAINST THE MODEL

void compare(Harness& h, const RunResult& seen, const RunOutcome& want, const char* label) {
  check(!seen.timeout && !seen.start_refused, "%s: timeout %d, START refused %d", label,
        seen.timeout, seen.start_refused);
  uint32_t status = kStReady | kStDone;
  if (want.inst_fail) status |= kStFail;
  if (want.err_code) status |= kStError | (want.err_code << 8);
  check((seen.status & kStatusMask) == status, "%s: STATUS 0x%08x expected 0x%08x", label,
        seen.status, status);
  check(((seen.status & kStRepairValid) != 0) == h.repair_valid(),
        "%s: STATUS.repair_valid %d, pin %d", label, (seen.status & kStRepairValid) != 0,
        h.repair_valid());
  check(h.done() && !h.busy() && h.fail() == (want.inst_fail != 0), "%s: pins done %d busy %d fail %d",
        label, h.done(), h.busy(), h.fail());
  check(seen.err_code == want.err_code, "%s: error code %u model %u", label, seen.err_code,
        want.err_code);
  check(seen.inst_fail == want.inst_fail, "%s: INST_FAIL 0x%02x model 0x%02x", label,
        seen.inst_fail, want.inst_fail);
  check(seen.steps == want.steps, "%s: STEPS %u model %u", label, seen.steps, want.steps);
  for (int i = 0; i < h.num_inst(); ++i) {
    const uint32_t count = i < static_cast<int>(seen.fail_count.size()) ? seen.fail_count[i] : ~0u;
    check(count == want.fail_count[i], "%s: FAIL_COUNT[%d] %u model %u", label, i, count,
          want.fail_count[i]);
  }
}

// The specification's rule for March C-: 10N + 64 cycles, N the depth of the
// deepest selected instance, when the budget forms one group
void check_run_cycles(Harness& h, const RunResult& seen, uint32_t sel, const char* label) {
  uint32_t depth = 0;
  for (int i = 0; i < h.num_inst(); ++i) {
    if ((sel >> i) & 1u) depth = std::max(depth, h.shape(i).depth);
  }
  const uint64_t limit = 10ull * depth + 64;
  check(march_cm_bound(h, sel) == limit, "%s: the selection does not form one group", label);
  note("%s: RUN_CYCLES %u, 10N + 64 = %llu for N = %u", label, seen.run_cycles,
       static_cast<unsigned long long>(limit), depth);
  check(seen.run_cycles <= limit, "%s: RUN_CYCLES %u over %llu", label, seen.run_cycles,
        static_cast<unsigned long long>(limit));
  case_cycles = seen.wall_cycles;
}

// BUILD FACTS

void test_build_facts() {
  auto h = make_pnr_harness(401, case_bound(0), {});
  check(h->num_inst() == static_cast<int>(kShapes.size()), "harness sees %d instances",
        h->num_inst());
  for (int i = 0; i < h->num_inst() && i < static_cast<int>(kShapes.size()); ++i) {
    const InstShape& shape = h->shape(i);
    check(shape.depth == kShapes[i].first && shape.width == kShapes[i].second,
          "instance %d is %u x %u", i, shape.depth, shape.width);
    check(shape.spare_rows == 0 && shape.spare_cols == 0 && shape.read_lat == 1,
          "instance %d has spares or a read latency of %u", i, shape.read_lat);
  }
  check(read_ok(*h, kId) == kIdValue, "ID");
  const uint32_t build = read_ok(*h, kBuild);
  check(build == kBuildValue, "BUILD 0x%08x expected 0x%08x", build, kBuildValue);
  check(h->tap().idcode() == kIdcode, "IDCODE");
  check_assertions(*h);
}

// FUNCTIONAL PORTS
// Each macro model keeps what the functional port writes, and its read data
// changes only on a read.

void test_functional_ports() {
  auto h = make_pnr_harness(411, case_bound(0), {});
  uint64_t state = 0x5EED0411ull;
  for (int i = 0; i < h->num_inst(); ++i) {
    const InstShape& shape = h->shape(i);
    const Bits mask = Bits::ones(static_cast<int>(shape.width));
    const uint32_t first = static_cast<uint32_t>(splitmix(state) % (shape.depth - 1));
    const uint32_t last = shape.depth - 1;
    Bits first_word;
    Bits last_word;
    for (uint64_t& part : first_word.w) part = splitmix(state);
    for (uint64_t& part : last_word.w) part = splitmix(state);
    first_word = first_word & mask;
    last_word = last_word & mask;

    functional_write(*h, i, first, first_word);
    functional_write(*h, i, last, last_word);
    const Bits read_first = functional_read(*h, i, first);
    check(read_first == first_word, "instance %d word %u reads %s, written %s", i, first,
          read_first.hex(static_cast<int>(shape.width)).c_str(),
          first_word.hex(static_cast<int>(shape.width)).c_str());

    // A write and idle cycles leave the read data alone
    functional_write(*h, i, first, ~first_word & mask);
    h->clock(3);
    const Bits held = h->fn_rdata(i) & mask;
    check(held == first_word, "instance %d read data changed without a read", i);

    const Bits read_last = functional_read(*h, i, last);
    check(read_last == last_word, "instance %d last word %u reads %s, written %s", i, last,
          read_last.hex(static_cast<int>(shape.width)).c_str(),
          last_word.hex(static_cast<int>(shape.width)).c_str());
  }
  check_assertions(*h);
}

// MARCH C- ON EVERY MACRO

void test_march_apb() {
  auto h = make_pnr_harness(421, case_bound(0), {});
  RunSpec spec;
  spec.mode = kMarchCm;
  spec.inst_sel = h->all_inst_mask();
  arm(*h, case_bound(march_cm_bound(*h, spec.inst_sel)));
  const RunOutcome want = predict(*h, spec);
  check(want.inst_fail == 0 && want.groups.size() == 1, "model INST_FAIL 0x%02x, %zu groups",
        want.inst_fail, want.groups.size());
  const RunResult seen = h->run(spec);
  compare(*h, seen, want, "March C- over APB");
  check_run_cycles(*h, seen, spec.inst_sel, "March C- over APB");
  check_assertions(*h);
}

// One stuck-at cell in the last word of instance 4. Instance 3 has the same
// shape and must pass.
constexpr int kStuckInst = 4;
constexpr uint32_t kStuckAddr = 63;
constexpr uint32_t kStuckBit = 20;

void test_march_tap_stuck() {
  auto h = make_pnr_harness(431, case_bound(0),
                            {"+fakeram_stuck=g_mem[" + std::to_string(kStuckInst) + "]",
                             "+stuck_addr=" + std::to_string(kStuckAddr),
                             "+stuck_bit=" + std::to_string(kStuckBit), "+stuck_value=1"});
  h->master = Master::kTap;
  h->mem(kStuckInst).add_fault("<x/1> " + std::to_string(kStuckAddr) + ":" +
                               std::to_string(kStuckBit));
  RunSpec spec;
  spec.mode = kMarchCm;
  spec.inst_sel = h->all_inst_mask();
  arm(*h, case_bound(march_cm_bound(*h, spec.inst_sel)));
  const RunOutcome want = predict(*h, spec);
  check(want.inst_fail == (1u << kStuckInst), "model INST_FAIL 0x%02x", want.inst_fail);
  const RunResult seen = h->run(spec);
  compare(*h, seen, want, "March C- over the TAP");
  check(seen.inst_fail == (1u << kStuckInst), "INST_FAIL 0x%02x, only instance %d expected",
        seen.inst_fail, kStuckInst);
  note("stuck-at-1 at instance %d word %u bit %u: FAIL_COUNT %u (model %u)", kStuckInst,
       kStuckAddr, kStuckBit,
       kStuckInst < static_cast<int>(seen.fail_count.size()) ? seen.fail_count[kStuckInst] : 0,
       want.fail_count[kStuckInst]);
  check_run_cycles(*h, seen, spec.inst_sel, "March C- over the TAP");
  check_assertions(*h);
}

}  // namespace

// SUITE

int main(int argc, char** argv) {
  Arguments arguments(argc, argv);
  const std::vector<Case> cases = {
      {"build_facts", test_build_facts},
      {"functional_ports", test_functional_ports},
      {"march_apb", test_march_apb},
      {"march_tap_stuck", test_march_tap_stuck},
  };
  return run_selected(arguments.names(), cases);
}

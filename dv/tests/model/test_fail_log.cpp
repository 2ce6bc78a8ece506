#include <cstdio>
#include <string>
#include <vector>

#include "cmb_mem_model.h"
#include "cmb_ref_model.h"

using namespace cmb;

namespace {

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name) {
  if (ok) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s\n", name.c_str());
  }
}

// The model runs slot by slot, so its watchdog is a slot bound per run
bool watchdog(const RunOutcome& out, uint64_t limit, const std::string& name) {
  if (out.slots <= limit) return true;
  std::printf("WATCHDOG %s: %llu slots, limit %llu\n", name.c_str(),
              static_cast<unsigned long long>(out.slots), static_cast<unsigned long long>(limit));
  check(false, name + " watchdog");
  return false;
}

InstShape make_shape(uint32_t banks, uint32_t rows, uint32_t colmux, uint32_t width, uint32_t weight = 1) {
  InstShape s;
  s.banks = banks;
  s.rows = rows;
  s.colmux = colmux;
  s.depth = banks * rows * colmux;
  s.width = width;
  s.weight = weight;
  for (int c = 0; c < 16; c++) s.col_map[c] = static_cast<uint8_t>(c);
  for (int b = 0; b < 144; b++) s.bit_map[b] = static_cast<uint8_t>(b);
  return s;
}

RunOutcome run_program(const std::vector<InstShape>& shapes, std::vector<MemModel>& mems,
                       const std::vector<uint64_t>& program, uint32_t mode = 2, uint32_t budget = 0xFFFF) {
  RunConfig config;
  config.mode = mode;
  config.toggle_budget = budget;
  for (size_t k = 0; k < program.size(); k++) config.ucode[k] = program[k];
  std::vector<MemModel*> pointers;
  for (auto& m : mems) pointers.push_back(&m);
  RefModel model(shapes);
  return model.run(config, pointers);
}

uint32_t step(uint32_t x) { return (x << 1) ^ ((x >> 31) ? 0x00400007u : 0u); }

uint64_t splitmix(uint64_t& state) {
  uint64_t z = (state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

const Op kW0{kWrite, 0};
const Op kW1{kWrite, 1};
const Op kR0{kRead, 0};
const Op kR1{kRead, 1};

std::vector<uint64_t> write_read() {
  return {element(false, false, kLinear, 0, {kW0}), element(false, false, kLinear, 0, {kR0}), end()};
}

// RECORD LAYOUT

void test_layout() {
  FailRecord r;
  r.inst = 3;
  r.bank = 1;
  r.row = 0x1234;
  r.col = 5;
  r.pc = 17;
  r.op = 6;
  r.iter = 200;
  r.bg.pattern = 4;
  r.bg.walk = 9;
  r.bg.lfsr = 0xDEADBEEF;
  for (int b : {0, 31, 32, 100, 143}) r.bits.set(b, true);
  const LogWords w = r.words();
  // Worked from the LOG_REC table
  const LogWords want = {0x83112345u, 0x08128EC8u, 0xDEADBEEFu, 0x80000001u, 0x1u, 0x0u, 0x10u, 0x8000u};
  check(w == want, "layout words");
  check(FailRecord::from_words(w).same_fields(r), "layout round trip");
  FailRecord other = r;
  other.bits.flip(77);
  check(!other.same_fields(r), "layout failing bit 77 compared");
  other = r;
  other.slot = 99;
  check(other.same_fields(r), "layout slot not compared");
}

// ONE STUCK CELL, WORKED BY HAND

void test_single_fail() {
  const std::vector<InstShape> shapes = {make_shape(1, 4, 2, 8)};
  std::vector<MemModel> mems = {MemModel(shapes[0])};
  mems[0].add_fault("<x/1> 5:3");
  const RunOutcome out = run_program(shapes, mems, write_read());
  if (!watchdog(out, 100, "single")) return;
  check(out.fails.size() == 1, "single one fail");
  if (out.fails.size() != 1) return;
  const FailRecord& r = out.fails[0];
  // Word 5 with column mux 2 is row 2, column 1. Bit 3 reads 1 where 0 is expected.
  check(r.inst == 0 && r.bank == 0 && r.row == 2 && r.col == 1, "single address");
  Bits bit3;
  bit3.set(3, true);
  check(r.bits == bit3, "single failing bits");
  check(r.pc == 1 && r.op == 0 && r.iter == 0, "single tag");
  check(r.bg.pattern == kSolid && r.bg.walk == 0 && r.bg.lfsr == 0xACE12468u, "single background");
  check(r.slot == 8 + 5, "single slot");
  check(out.log.log_count == 1 && out.log.log_total == 1 && out.log.log_overflow == 0,
        "single count mode log");
}

// SLOT ORDER, THEN INSTANCE ORDER

void test_instance_order() {
  const std::vector<InstShape> shapes = {make_shape(1, 8, 1, 8), make_shape(1, 8, 1, 8)};
  std::vector<MemModel> mems = {MemModel(shapes[0]), MemModel(shapes[1])};
  mems[0].add_fault("<x/1> 2:7");
  mems[1].add_fault("<x/1> 1:0");
  mems[1].add_fault("<x/1> 2:0");
  const RunOutcome out = run_program(shapes, mems, write_read());
  if (!watchdog(out, 100, "order")) return;
  check(out.fails.size() == 3, "order three fails");
  if (out.fails.size() != 3) return;
  check(out.fails[0].inst == 1 && out.fails[0].row == 1, "order first is word 1 of instance 1");
  check(out.fails[1].inst == 0 && out.fails[1].row == 2, "order second is word 2 of instance 0");
  check(out.fails[2].inst == 1 && out.fails[2].row == 2, "order third is word 2 of instance 1");
  check(out.fails[1].slot == out.fails[2].slot, "order same slot");
}

// TAG ITERATION WRAPS AT 256, WALK AND LFSR PER ITERATION

void test_walk_iterations() {
  const std::vector<InstShape> shapes = {make_shape(1, 1, 1, 8)};
  std::vector<MemModel> mems = {MemModel(shapes[0])};
  mems[0].add_fault("<x/1> 0:0");
  const RunOutcome out = run_program(shapes, mems,
                                     {bg_begin((1u << kWalkOnes) | (1u << kWalkZeros), 255),
                                      element(false, false, kLinear, 0, {kW0}),
                                      element(false, false, kLinear, 0, {kR0}), bg_end(), end()});
  if (!watchdog(out, 2000, "walk")) return;
  // Walking ones fail for walk 1 to 255 (bit 0 expected 0), walking zeros for walk 0 only
  check(out.fails.size() == 256, "walk 256 fails");
  if (out.fails.size() != 256) return;
  bool tags = true;
  uint32_t lfsr = 0xACE12468u;
  for (uint32_t i = 0; i < 256; i++) {
    const FailRecord& r = out.fails[i];
    const uint32_t iteration = i + 1;
    lfsr = step(lfsr);
    tags &= r.pc == 2 && r.op == 0 && r.bg.lfsr == lfsr;
    if (i < 255) {
      tags &= r.bg.pattern == kWalkOnes && r.bg.walk == iteration && r.iter == iteration;
    } else {
      tags &= r.bg.pattern == kWalkZeros && r.bg.walk == 0 && r.iter == (iteration & 0xFF) && r.iter == 0;
    }
  }
  check(tags, "walk tags, iteration 256 logged as 0");
}

// GROUPS RUN IN ORDER

void test_group_order() {
  const std::vector<InstShape> shapes = {make_shape(1, 16, 1, 8, 5), make_shape(1, 4, 1, 16, 5),
                                         make_shape(1, 8, 2, 8, 3)};
  std::vector<MemModel> mems = {MemModel(shapes[0]), MemModel(shapes[1]), MemModel(shapes[2])};
  mems[0].add_fault("<x/1> 15:1");
  mems[1].add_fault("<x/0> 0:9");
  mems[2].add_fault("<x/1> 0:0");
  // Budget 8 gives {0, 2} then {1}
  const RunOutcome out = run_program(
      shapes, mems,
      {element(false, false, kLinear, 0, {kW0}), element(false, false, kLinear, 0, {kR0, kW1}),
       element(true, false, kLinear, 0, {kR1}), end()},
      2, 8);
  if (!watchdog(out, 200, "groups")) return;
  check(out.groups.size() == 2 && out.groups[0] == 0x5 && out.groups[1] == 0x2, "groups formed");
  std::vector<uint32_t> insts;
  for (const auto& r : out.fails) insts.push_back(r.inst);
  // Group {0, 2}: word 0 of instance 2 in the r0 pass, word 15 of instance 0, then word 0 of
  // instance 2 fails no r1 read (stuck at 1). Group {1}: word 0 of instance 1 in the r1 pass.
  check(insts == std::vector<uint32_t>({2, 0, 1}), "groups record order");
}

// COUNT AND STOP MODE LOG

void test_predict_log() {
  std::vector<FailRecord> fails(40);
  for (uint32_t k = 0; k < fails.size(); k++) {
    fails[k].inst = k % 8;
    fails[k].row = k;
    fails[k].slot = k;
  }
  const LogPrediction count = predict_log(fails, 0);
  check(count.log_count == 16 && count.log_total == 16 && count.log_overflow == 24 && count.stops == 0,
        "log count mode 40 fails");
  check(count.held.size() == 16 && count.held.front().row == 0 && count.held.back().row == 15,
        "log count mode held");

  const uint32_t stop3 = (1u << 11) | (2u << 12);
  const std::vector<FailRecord> ten(fails.begin(), fails.begin() + 10);
  const LogPrediction stopped = predict_log(ten, stop3);
  check(stopped.stops == 3 && stopped.log_count == 1 && stopped.log_total == 10 && stopped.log_overflow == 0,
        "log stop 3 of 10");
  check(stopped.held.size() == 1 && stopped.held[0].row == 9, "log stop 3 held at done");
  const auto second = records_at_stop(ten, stop3, 1);
  check(second.size() == 3 && second[0].row == 3 && second[2].row == 5, "log stop 3 second stop");
  check(records_at_stop(ten, stop3, 3).empty(), "log stop 3 no fourth stop");

  const uint32_t stop5 = (1u << 11) | (4u << 12);
  const LogPrediction even = predict_log(ten, stop5);
  check(even.stops == 2 && even.log_count == 0 && even.log_total == 10,
        "log stop 5 of 10, last stop at the end");

  const uint32_t stop16 = (1u << 11) | (15u << 12);
  const LogPrediction full = predict_log(fails, stop16);
  check(stop_records(stop16) == 16 && full.stops == 2 && full.log_count == 8, "log stop 16");

  const LogPrediction none = predict_log({}, stop3);
  check(none.stops == 0 && none.log_count == 0 && none.log_total == 0, "log no fails");
}

// SATURATION

void test_saturation() {
  const std::vector<InstShape> shapes = {make_shape(1, 64, 1, 8)};
  std::vector<MemModel> mems = {MemModel(shapes[0])};
  mems[0].add_fault("GARBAGE");
  const RunOutcome out = run_program(
      shapes, mems, {rep_begin(1099), element(false, false, kLinear, 0, {kR0}), rep_end(), end()});
  if (!watchdog(out, 80000, "saturation")) return;
  check(out.fail_count[0] == 0xFFFF, "saturation FAIL_COUNT");
  check(out.fails.size() > 0x10000 && out.fails.size() <= 70400, "saturation every fail listed");
  check(out.log.log_overflow == 0xFFFF && out.log.log_count == 16, "saturation LOG_OVERFLOW");
}

// RANDOM MAPS ON THE DEFAULT BUILD: SEQUENCE AGAINST THE COUNTERS

void test_random_maps(const std::string& cfg) {
  std::vector<InstShape> shapes;
  try {
    shapes = load_cfg_pkg(cfg);
  } catch (const std::exception& error) {
    std::printf("cannot read %s: %s\n", cfg.c_str(), error.what());
    check(false, "random maps configuration");
    return;
  }
  uint64_t state = 7;
  bool ordered = true;
  bool counts = true;
  bool fields = true;
  for (int map = 0; map < 30; map++) {
    std::vector<MemModel> mems;
    uint32_t sel = 0;
    for (size_t i = 0; i < shapes.size(); i++) {
      mems.emplace_back(shapes[i]);
      mems.back().fill_random(splitmix(state) | 1);
      if (shapes[i].depth > 2048 || (splitmix(state) & 1)) continue;
      sel |= 1u << i;
      for (int f = 0; f < 3; f++) {
        const InstShape& s = shapes[i];
        const uint32_t bank = splitmix(state) % s.banks;
        const uint32_t row = splitmix(state) % s.rows;
        const uint32_t word = s.pack(bank, row, splitmix(state) % s.colmux);
        const uint32_t bit = splitmix(state) % s.width;
        mems.back().add_fault(std::string(f & 1 ? "<x/1> " : "<v/1> ") + std::to_string(word) + ":" +
                              std::to_string(bit));
      }
    }
    if (sel == 0) sel = 0x4;
    RunConfig config;
    config.mode = 1;
    config.inst_sel = sel;
    std::vector<MemModel*> pointers;
    for (auto& m : mems) pointers.push_back(&m);
    const RunOutcome out = RefModel(shapes).run(config, pointers);
    if (!watchdog(out, 30000, "random maps")) return;
    std::vector<uint32_t> per_inst(shapes.size(), 0);
    for (size_t k = 0; k < out.fails.size(); k++) {
      const FailRecord& r = out.fails[k];
      per_inst[r.inst]++;
      if (k > 0) {
        const FailRecord& p = out.fails[k - 1];
        ordered &= p.slot < r.slot || (p.slot == r.slot && p.inst < r.inst);
      }
      const InstShape& s = shapes[r.inst];
      fields &= r.bank < s.banks && r.row < s.rows && r.col < s.colmux && r.bits.any() &&
                (r.bits & ~Bits::ones(static_cast<int>(s.width))).any() == false && r.pc >= 1 && r.pc <= 5 &&
                ((sel >> r.inst) & 1);
    }
    for (size_t i = 0; i < shapes.size(); i++) counts &= per_inst[i] == out.fail_count[i];
  }
  check(ordered, "random maps slot then instance order");
  check(counts, "random maps records per instance equal FAIL_COUNT");
  check(fields, "random maps record fields in range");
}

}  // namespace

int main(int argc, char** argv) {
  const std::string cfg = argc > 1 ? argv[1] : "rtl/cfg/default/cmb_cfg_pkg.sv";
  test_layout();
  test_single_fail();
  test_instance_order();
  test_walk_iterations();
  test_group_order();
  test_predict_log();
  test_saturation();
  test_random_maps(cfg);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

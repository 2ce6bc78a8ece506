#include <cstdio>
#include <fstream>
#include <sstream>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "cmb_mem_model.h"
#include "cmb_ref_model.h"

using namespace cmb;

static int passed = 0;
static int failed = 0;

static void check(bool ok, const std::string& name) {
  if (ok) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s\n", name.c_str());
  }
}

static InstShape make_shape(uint32_t banks, uint32_t rows, uint32_t colmux, uint32_t width,
                            uint32_t read_lat = 1, bool ecc = false) {
  InstShape s;
  s.banks = banks;
  s.rows = rows;
  s.colmux = colmux;
  s.depth = banks * rows * colmux;
  s.width = width;
  s.read_lat = read_lat;
  s.ecc = ecc;
  s.spare_rows = 2;
  s.spare_cols = 2;
  s.weight = 1;
  for (int c = 0; c < 16; c++) s.col_map[c] = static_cast<uint8_t>(c);
  for (int b = 0; b < 144; b++) s.bit_map[b] = static_cast<uint8_t>(b);
  return s;
}

// Fail count of one instance running one built-in algorithm (or the set) with one fault list
static uint32_t run_one(const InstShape& shape, const std::vector<std::string>& faults, uint32_t mode,
                        const std::array<uint64_t, 64>* ucode = nullptr) {
  MemModel mem(shape);
  for (const auto& f : faults) mem.add_fault(f);
  RefModel ref({shape});
  RunConfig cfg;
  cfg.mode = mode;
  if (ucode) cfg.ucode = *ucode;
  RunOutcome out = ref.run(cfg, {&mem});
  return out.fail_count[0];
}

constexpr uint32_t kModeSet = 0;
constexpr uint32_t kModeMarchC = 1 | (0 << 2);
constexpr uint32_t kModeRaw = 1 | (1 << 2);
constexpr uint32_t kModeChecker = 1 | (2 << 2);
constexpr uint32_t kModeAddrDec = 1 | (3 << 2);
constexpr uint32_t kModeUcode = 2;

// ADDRESS SEQUENCES

static void test_sequences() {
  std::vector<InstShape> shapes = {make_shape(1, 1, 1, 8),   make_shape(1, 13, 1, 8),  make_shape(1, 48, 2, 8),
                                   make_shape(2, 40, 4, 20), make_shape(4, 100, 16, 8), make_shape(1, 64, 8, 8),
                                   make_shape(2, 3, 8, 8),   make_shape(4, 1, 4, 8)};
  for (const auto& s : shapes) {
    std::string name = std::to_string(s.banks) + "x" + std::to_string(s.rows) + "x" + std::to_string(s.colmux);
    std::set<uint32_t> in_range;
    for (uint32_t a = 0; a < (1u << s.aw()); a++)
      if (s.in_range(a)) in_range.insert(a);
    check(in_range.size() == s.depth, name + " in-range count");

    for (uint32_t mode = 0; mode < 3; mode++) {
      uint32_t last_pow = mode == kPow2 ? s.aw() + 1 : 0;
      for (uint32_t pow_bit = 0; pow_bit <= last_pow; pow_bit++) {
        for (int order = 0; order < 2; order++) {
          std::vector<int64_t> up, down;
          uint64_t n = own_length(s, mode);
          for (uint64_t k = 0; k < n + 3; k++) {
            up.push_back(element_address(s, mode, false, order, pow_bit, k));
            down.push_back(element_address(s, mode, true, order, pow_bit, k));
          }
          std::string tag = name + " mode " + std::to_string(mode) + " order " + std::to_string(order) + " i " +
                            std::to_string(pow_bit);
          std::multiset<uint32_t> seen;
          bool tail_idle = true;
          for (uint64_t k = 0; k < up.size(); k++) {
            if (k >= n && up[k] >= 0) tail_idle = false;
            if (up[k] >= 0) seen.insert(static_cast<uint32_t>(up[k]));
          }
          bool once = seen.size() == in_range.size();
          for (uint32_t a : in_range) once = once && seen.count(a) == 1;
          check(once, tag + " every address once");
          check(tail_idle, tag + " idle past own length");
          bool reversed = true;
          for (uint64_t k = 0; k < n; k++) reversed = reversed && down[k] == up[n - 1 - k];
          check(reversed, tag + " down is up reversed");
        }
      }
    }
  }

  // Linear orders on a 2 x 3 x 4 shape
  InstShape s = make_shape(2, 3, 4, 8);
  check(element_address(s, kLinear, false, false, 0, 5) == s.pack(0, 1, 1), "column fast position 5");
  check(element_address(s, kLinear, false, true, 0, 5) == s.pack(0, 2, 1), "row fast position 5");
  check(element_address(s, kLinear, false, true, 0, 12) == s.pack(1, 0, 0), "row fast bank step");
  check(element_address(s, kLinear, true, false, 0, 0) == s.pack(1, 2, 3), "down starts at last word");

  // Complement pairs and 2^i single-bit steps on a power-of-two shape
  InstShape p = make_shape(1, 16, 4, 8);
  bool pairs = true;
  for (uint64_t k = 0; k + 1 < 64; k += 2)
    pairs = pairs && (element_address(p, kComplement, false, false, 0, k) ^
                      element_address(p, kComplement, false, false, 0, k + 1)) == 63;
  check(pairs, "complement pairs");
  for (uint32_t i = 0; i < 6; i++) {
    bool single = true;
    for (uint64_t k = 0; k + 1 < 64; k += 2)
      single = single && (element_address(p, kPow2, false, false, i, k) ^
                          element_address(p, kPow2, false, false, i, k + 1)) == (1 << i);
    check(single, "2^i single-bit step " + std::to_string(i));
  }
}

// FAULT DETECTION

static void test_march_c() {
  InstShape s = make_shape(1, 16, 4, 8);
  std::vector<std::string> single = {"<x/0> 5:3", "<x/1> 5:3", "<^/0> 17:0", "<v/1> 63:7", "<x/0> 0:0"};
  for (const auto& f : single) check(run_one(s, {f}, kModeMarchC) > 0, "March C- finds " + f);

  // Coupling in both address orders and inside one word
  std::vector<std::pair<std::string, std::string>> pairs = {{"9:2", "40:5"}, {"40:5", "9:2"}};
  std::vector<std::string> kinds = {"<^/0>", "<^/1>", "<v/0>", "<v/1>", "<^/~>", "<v/~>",
                                    "<0/0>", "<0/1>", "<1/0>", "<1/1>"};
  for (const auto& k : kinds)
    for (const auto& p : pairs) {
      std::string f = k + " " + p.first + " " + p.second;
      check(run_one(s, {f}, kModeMarchC) > 0, "March C- finds " + f);
    }

  // Inside one word a solid background writes aggressor and victim alike, so only an
  // effect against the written value shows
  for (const auto& k : {"<^/0>", "<v/1>", "<^/~>", "<v/~>", "<0/1>", "<1/0>"}) {
    std::string f = std::string(k) + " 12:1 12:6";
    check(run_one(s, {f}, kModeMarchC) > 0, "March C- finds " + f);
  }
  for (const auto& k : {"<^/1>", "<v/0>", "<0/0>", "<1/1>"}) {
    std::string f = std::string(k) + " 12:1 12:6";
    check(run_one(s, {f}, kModeMarchC) == 0, "March C- misses " + f);
  }

  check(run_one(s, {"AF none 7"}, kModeMarchC) > 0, "March C- finds AF none");
  check(run_one(s, {"AF alias 7 30"}, kModeMarchC) > 0, "March C- finds AF alias");
  check(run_one(s, {"AF multi 7 30"}, kModeMarchC) > 0, "March C- finds AF multi");
  check(run_one(s, {}, kModeMarchC) == 0, "March C- clean memory passes");
  check(run_one(s, {}, kModeSet) == 0, "built-in set clean memory passes");
}

static void test_raw_and_friends() {
  InstShape s = make_shape(1, 16, 4, 8);
  check(run_one(s, {"<rr/~> 21:4"}, kModeMarchC) == 0, "March C- misses DRDF");
  check(run_one(s, {"<rr/~> 21:4"}, kModeRaw) > 0, "March RAW finds DRDF");
  check(run_one(s, {"<r/~> 21:4"}, kModeMarchC) > 0, "March C- finds RDF");
  check(run_one(s, {"<x/L> 21:4"}, kModeRaw) > 0, "March RAW finds SOF");
  check(run_one(s, {"<00/1> 21:4"}, kModeRaw) > 0, "March RAW finds WDF 0");
  check(run_one(s, {"<11/0> 21:4"}, kModeRaw) > 0, "March RAW finds WDF 1");
  check(run_one(s, {"<11/0> 21:4"}, kModeMarchC) == 0, "March C- misses WDF 1");

  // Checkerboard sees a state coupling between physical neighbours
  check(run_one(s, {"<1/1> 20:4 21:4"}, kModeChecker) > 0, "checkerboard finds CFst between neighbours");

  // Hammered write exposes a write disturb without a read in between
  std::array<uint64_t, 64> prog{};
  prog[0] = element(false, false, kLinear, 0, {{kWrite, 1}});
  prog[1] = element(false, false, kLinear, 0, {{kWrite, 0}}, 1);
  prog[2] = element(false, false, kLinear, 0, {{kRead, 0}});
  prog[3] = end();
  check(run_one(s, {"<00/1> 3:3"}, kModeUcode, &prog) == 1, "hammer exposes WDF");
  prog[1] = element(false, false, kLinear, 0, {{kWrite, 0}}, 0);
  check(run_one(s, {"<00/1> 3:3"}, kModeUcode, &prog) == 0, "single write leaves WDF cell");
}

static void test_adof() {
  // Non-power-of-two rows, the pair must be in range
  InstShape s = make_shape(1, 24, 2, 8);
  for (uint32_t bit = 0; bit < s.aw(); bit++) {
    uint32_t a = 0x0C & ~(1u << bit);
    uint32_t b = a | (1u << bit);
    if (!s.in_range(a) || !s.in_range(b)) continue;
    std::string f = "ADOF " + std::to_string(a) + " " + std::to_string(bit);
    check(run_one(s, {f}, kModeAddrDec) > 0, "address decoder pass finds " + f);
    std::string g = "ADOF " + std::to_string(b) + " " + std::to_string(bit);
    check(run_one(s, {g}, kModeAddrDec) > 0, "address decoder pass finds " + g);
    if (bit >= 1) check(run_one(s, {f}, kModeMarchC) == 0, "linear March C- misses " + f);
  }
}

static void test_retention() {
  InstShape s = make_shape(1, 8, 2, 8);
  std::array<uint64_t, 64> prog{};
  prog[0] = element(false, false, kLinear, 0, {{kWrite, 1}});
  prog[1] = pause(999);
  prog[2] = element(false, false, kLinear, 0, {{kRead, 1}});
  prog[3] = end();
  check(run_one(s, {"<1T/0> 4:2 T=500"}, kModeUcode, &prog) == 1, "pause exposes DRF");
  check(run_one(s, {"<1T/0> 4:2 T=5000"}, kModeUcode, &prog) == 0, "short pause keeps DRF cell");
  check(run_one(s, {"<0T/1> 4:2 T=500"}, kModeUcode, &prog) == 0, "DRF of the other value stays quiet");
}

// REPAIR AND ECC

static void test_repair() {
  InstShape s = make_shape(2, 8, 4, 16);
  RepairWord rep;
  uint32_t bank, row, col;
  s.unpack(45, bank, row, col);
  rep.rows[1].en = true;
  rep.rows[1].addr = (bank << 16) | row;

  MemModel mem(s);
  mem.add_fault("<x/1> 45:3");
  RefModel ref({s});
  RunConfig cfg;
  cfg.mode = kModeMarchC;
  check(ref.run(cfg, {&mem}).fail_count[0] > 0, "unrepaired SAF fails");
  mem.set_repair(rep);
  check(ref.run(cfg, {&mem}).fail_count[0] == 0, "spare row hides SAF");

  MemModel spare(s);
  spare.add_fault("<x/1> R1." + std::to_string(col) + ":3");
  check(ref.run(cfg, {&spare}).fail_count[0] == 0, "spare fault invisible while unused");
  spare.set_repair(rep);
  check(ref.run(cfg, {&spare}).fail_count[0] > 0, "fault on used spare row fails");

  MemModel column(s);
  column.add_fault("<x/0> 9:11");
  column.add_fault("<x/0> 50:11");
  RepairWord crep;
  crep.cols[0].en = true;
  crep.cols[0].bit = 11;
  column.set_repair(crep);
  check(ref.run(cfg, {&column}).fail_count[0] == 0, "spare column hides bit 11");
  column.add_fault("<x/1> C0@20");
  check(ref.run(cfg, {&column}).fail_count[0] > 0, "fault on used spare column fails");

  check(RepairWord::from_packed(rep.packed()) == rep, "repair word pack round trip");
  Bits p = rep.packed();
  check(p.get(1 * 19 + 18) && !p.get(18), "spare row 1 enable bit position");
  check(RepairWord::from_packed(crep.packed()).cols[0].bit == 11 && crep.packed().get(76 + 8),
        "spare column field position");
}

static void test_ecc() {
  InstShape s = make_shape(1, 8, 2, 64, 2, true);
  MemModel mem(s);
  mem.add_fault("<x/1> 3:10");
  Bits zero;
  Bits ones = Bits::ones(64);
  mem.write(3, zero, ones);
  check(mem.read(3, false) == zero, "ECC corrects single error");
  check(mem.read(3, true).get(10), "bypass returns raw data");
  mem.add_fault("<x/1> 3:20");
  Bits got = mem.read(3, false);
  check(got.get(10) && got.get(20), "double error passes uncorrected");

  InstShape wide = make_shape(1, 4, 1, 144, 1, true);
  MemModel big(wide);
  big.add_fault("<x/0> 2:143");
  big.write(2, Bits::ones(144), Bits::ones(144));
  check(big.read(2, false) == Bits::ones(144), "ECC corrects bit 143");
}

// CYCLE LEVEL PORT

static void test_edge() {
  for (uint32_t lat = 1; lat <= 3; lat++) {
    InstShape s = make_shape(1, 8, 1, 8, lat);
    MemModel mem(s);
    RepairWord rep;
    Bits ones = Bits::ones(8);
    mem.edge(true, true, 5, Bits::from_hex("a5"), ones, false, rep);
    mem.edge(true, false, 5, Bits(), Bits(), false, rep);  // read in cycle c
    bool timing = true;
    for (uint32_t c = 1; c < lat; c++) {
      timing = timing && !mem.rdata_valid();
      mem.edge(false, false, 0, Bits(), Bits(), false, rep);
    }
    timing = timing && mem.rdata_valid() && mem.rdata() == Bits::from_hex("a5");
    check(timing, "read latency " + std::to_string(lat));
    mem.edge(false, false, 0, Bits(), Bits(), false, rep);
    check(!mem.rdata_valid(), "no data after the read, latency " + std::to_string(lat));
  }

  InstShape s = make_shape(1, 8, 1, 16);
  MemModel mem(s);
  mem.write(2, Bits::from_hex("ffff"), Bits::ones(16));
  mem.write(2, Bits::from_hex("0000"), Bits::from_hex("0f0f"));
  check(mem.read(2, false) == Bits::from_hex("f0f0"), "write mask");

  MemModel junk(s);
  junk.add_fault("GARBAGE");
  int differ = 0;
  for (uint32_t i = 0; i < 8; i++) differ += junk.read(i, false).any();
  check(differ >= 6, "garbage memory returns noise");
}

// ROM image and address example of the interface specification
static void test_rom_image() {
  std::vector<uint64_t> rom;
  for (uint32_t alg = 0; alg < kBuiltinSetSize; alg++)
    rom.insert(rom.end(), builtin_algorithms()[alg].begin(), builtin_algorithms()[alg].end());
  check(rom.size() == 55, "ROM has 55 entries");
  const std::vector<std::pair<int, uint64_t>> words = {
      {0, 0x100000000000ull},  {1, 0x10020000000Aull},  {2, 0x100200000003ull},  {3, 0x18020000000Aull},
      {4, 0x180200000003ull},  {5, 0x100000000002ull},  {6, 0},                   {7, 0x100000000000ull},
      {8, 0x100A00019482ull},  {9, 0x100A000106CBull},  {10, 0x180A00019482ull}, {11, 0x180A000106CBull},
      {12, 0x100000000002ull}, {13, 0},                 {14, 0x202000000000ull}, {15, 0x100000000000ull},
      {16, 0x100000000002ull}, {17, 0x100000000001ull}, {18, 0x100000000003ull}, {19, 0x300000000000ull},
      {20, 0},                 {21, 0x100000000000ull}, {54, 0}};
  for (const auto& [entry, word] : words)
    check(rom.size() == 55 && rom[entry] == word, "ROM entry " + std::to_string(entry));
  for (uint64_t i = 0; i < 16 && rom.size() == 55; i++) {
    check(rom[22 + 2 * i] == (0x12020000000Aull | (i << 36)), "ROM entry up 2^" + std::to_string(i));
    check(rom[23 + 2 * i] == (0x1A0200000003ull | (i << 36)), "ROM entry down 2^" + std::to_string(i));
  }

  // 3 rows, column mux 2, element length 8; -1 is idle
  InstShape s = make_shape(1, 3, 2, 8);
  auto rc = [&](int row, int col) { return static_cast<int64_t>(s.pack(0, row, col)); };
  struct Row {
    uint32_t mode;
    bool down;
    bool row_fast;
    uint32_t pow_bit;
    std::vector<int64_t> want;
  };
  const std::vector<Row> table = {
      {kLinear, false, false, 0, {rc(0, 0), rc(0, 1), rc(1, 0), rc(1, 1), rc(2, 0), rc(2, 1), -1, -1}},
      {kLinear, true, false, 0, {rc(2, 1), rc(2, 0), rc(1, 1), rc(1, 0), rc(0, 1), rc(0, 0), -1, -1}},
      {kLinear, false, true, 0, {rc(0, 0), rc(1, 0), rc(2, 0), rc(0, 1), rc(1, 1), rc(2, 1), -1, -1}},
      {kComplement, false, false, 0, {rc(0, 0), -1, rc(0, 1), -1, rc(1, 0), rc(2, 1), rc(1, 1), rc(2, 0)}},
      {kComplement, true, false, 0, {rc(2, 0), rc(1, 1), rc(2, 1), rc(1, 0), -1, rc(0, 1), -1, rc(0, 0)}},
      {kPow2, false, false, 1, {rc(0, 0), rc(1, 0), rc(2, 0), -1, rc(0, 1), rc(1, 1), rc(2, 1), -1}}};
  for (size_t t = 0; t < table.size(); t++) {
    bool same = true;
    for (uint64_t k = 0; k < 8; k++)
      same = same && element_address(s, table[t].mode, table[t].down, table[t].row_fast, table[t].pow_bit, k) ==
                         table[t].want[k];
    check(same, "address example row " + std::to_string(t));
  }
}

// SEQUENCER SEMANTICS

static void test_sequencer() {
  InstShape s = make_shape(1, 4, 2, 8);
  auto run = [&](const std::array<uint64_t, 64>& prog, uint32_t budget = 0x100000) {
    MemModel mem(s);
    RefModel ref({s});
    RunConfig cfg;
    cfg.mode = kModeUcode;
    cfg.ucode = prog;
    cfg.step_budget = budget;
    return ref.run(cfg, {&mem});
  };

  std::array<uint64_t, 64> prog{};
  prog[0] = uint64_t(7) << 44;
  RunOutcome out = run(prog);
  check(out.err_code == kErrIllegal && out.steps == 0, "illegal opcode");

  prog[0] = element(false, false, 3, 0, {{kWrite, 0}});
  check(run(prog).err_code == kErrIllegal, "element mode 3 illegal");
  prog[0] = bg_begin(0);
  check(run(prog).err_code == kErrIllegal, "empty background mask illegal");

  for (int i = 0; i < 5; i++) prog[i] = rep_begin(0);
  out = run(prog);
  check(out.err_code == kErrOverflow && out.steps == 4, "fifth begin overflows");

  prog = {};
  prog[0] = rep_begin(1);
  prog[1] = bg_end();
  check(run(prog).err_code == kErrUnderflow, "wrong loop kind on top");
  prog[0] = rep_end();
  check(run(prog).err_code == kErrUnderflow, "end with empty stack");

  prog = {};
  for (int i = 0; i < 64; i++) prog[i] = pause(0);
  out = run(prog);
  check(out.err_code == kErrPcRange && out.steps == 64, "fetch past the store");

  prog = {};
  prog[0] = rep_begin(0xFFFF);
  prog[1] = rep_end();
  prog[2] = end();
  out = run(prog, 1000);
  check(out.err_code == kErrStepBudget && out.steps == 1000, "step budget stops a runaway loop");
  out = run(prog);
  check(out.err_code == kErrNone && out.steps == 1 + 0x10000 + 1, "repeat count steps");

  // Nested loops, steps per iteration
  prog = {};
  prog[0] = bg_begin((1u << kSolid) | (1u << kWalkOnes), 2);
  prog[1] = rep_begin(1);
  prog[2] = element(false, false, kLinear, 0, {{kWrite, 0}, {kRead, 0}});
  prog[3] = rep_end();
  prog[4] = bg_end();
  prog[5] = end();
  out = run(prog);
  check(out.err_code == kErrNone && out.steps == 1 + 4 * (1 + 2 + 2 + 1) + 1, "nested loop steps");
  check(out.slots == 4 * 2 * 8 * 2, "nested loop slots");

  // Built-in set steps and length
  MemModel mem(s);
  RefModel ref({s});
  RunConfig cfg;
  cfg.mode = kModeSet;
  out = ref.run(cfg, {&mem});
  check(out.steps == 7 + 7 + 7 + 34, "built-in set steps");
  check(out.slots == 10 * 8 + 26 * 8 + 4 * 8 + 8 + 32 * 2 * 8, "built-in set slots");

  cfg.inst_sel = 0;
  check(ref.run(cfg, {&mem}).err_code == kErrNoInstance, "no instance selected");

  check(lfsr_step(0x80000000u) == 0x00400007u && lfsr_step(1) == 2, "LFSR step");

  // Step budget counts per group, STEPS sums over groups
  std::vector<InstShape> two(2, s);
  MemModel m0(s), m1(s);
  RefModel pair(two);
  RunConfig per_group;
  per_group.mode = kModeMarchC;
  per_group.toggle_budget = 1;
  per_group.step_budget = 7;
  out = pair.run(per_group, {&m0, &m1});
  check(out.groups.size() == 2 && out.err_code == kErrNone && out.steps == 14, "budget per group");
  per_group.step_budget = 6;
  out = pair.run(per_group, {&m0, &m1});
  check(out.err_code == kErrStepBudget && out.steps == 6 && out.groups.size() == 2, "budget error in first group");
}

static void test_groups() {
  std::vector<InstShape> shapes(6, make_shape(1, 4, 1, 8));
  uint32_t weights[6] = {5, 9, 3, 20, 4, 2};
  for (int i = 0; i < 6; i++) shapes[i].weight = weights[i];
  uint32_t heavy = 0;
  auto groups = RefModel::form_groups(shapes, 0x3F, 10, &heavy);
  std::vector<uint32_t> want = {0x01 | 0x04 | 0x20, 0x02, 0x08, 0x10};
  check(groups == want && heavy == 0x08, "greedy groups in instance order");
  groups = RefModel::form_groups(shapes, 0x3F, 0xFFFF, &heavy);
  check(groups.size() == 1 && groups[0] == 0x3F && heavy == 0, "one group under a large budget");
}

// BACKGROUNDS

static void test_backgrounds() {
  InstShape s = make_shape(1, 8, 4, 8);
  for (int c = 0; c < 16; c++) s.col_map[c] = static_cast<uint8_t>(c ^ (c >> 1));
  Background bg;
  bg.pattern = kChecker;
  // Gray columns 0,1,3,2: parities 0,1,1,0; row 1 flips
  check(background(s, bg, s.pack(0, 0, 2)) == Bits::ones(8), "checker gray column 2 row 0");
  check(!background(s, bg, s.pack(0, 1, 2)).any(), "checker gray column 2 row 1");
  bg.pattern = kWalkOnes;
  bg.walk = 3;
  check(background(s, bg, 0) == Bits::from_hex("08"), "walking one");
  bg.walk = 9;
  check(!background(s, bg, 0).any(), "walking one past width");
  bg.pattern = kWalkZeros;
  check(background(s, bg, 0) == Bits::ones(8), "walking zero past width");
  bg.pattern = kAddrUnique;
  check(background(s, bg, 0x15) == Bits::from_hex("b5"), "address unique wraps at aw");
  bg.pattern = kLfsr;
  bg.lfsr = 0x000000C3;
  check(background(s, bg, 7) == Bits::from_hex("c3"), "LFSR background");

  // Odd column mux takes the bit parity
  InstShape one = make_shape(1, 8, 1, 8);
  bg.pattern = kColStripe;
  check(background(one, bg, 0) == Bits::from_hex("aa"), "column stripe without column mux");
}

static void test_syntax() {
  InstShape s = make_shape(1, 12, 2, 8);
  std::vector<std::string> bad = {"<x/2> 1:1",   "<x/0> 24:1", "<x/0> 1:8",  "<^/~> 1:1",       "<1T/0> 1:1",
                                  "<0/0> 1:1 1:1", "AF none 30", "ADOF 1 5",  "<x/0> R2.0:0",    "<q/0> 1:1",
                                  "AF alias 3 3", "<x/0> C2@1", "x/0 1:1",    "<x/0> 1:1 2:2 3:3"};
  for (const auto& f : bad) {
    bool threw = false;
    try {
      MemModel m(s);
      m.add_fault(f);
    } catch (const std::invalid_argument&) {
      threw = true;
    }
    check(threw, "rejects '" + f + "'");
  }
  MemModel m(s);
  bool ok = true;
  try {
    m.add_fault("<x/0> 0x10:7");
    m.add_fault("<1T/0> 3:0 T=0x100");
    m.add_fault("ADOF 4 4");
    m.add_fault("<x/1> R1.1:7");
  } catch (const std::exception& e) {
    ok = false;
    std::printf("%s\n", e.what());
  }
  check(ok && m.faults().size() == 4, "accepts valid faults");
}

// Fault table of the cases folder with hand-derived detection
static void test_case_file(const std::string& path) {
  std::ifstream in(path);
  check(static_cast<bool>(in), "open " + path);
  InstShape s = make_shape(1, 16, 4, 8);
  const uint32_t modes[3] = {kModeMarchC, kModeRaw, kModeAddrDec};
  int rows = 0;
  for (std::string line; std::getline(in, line);) {
    if (line.empty() || line[0] == '#') continue;
    auto bar = line.find('|');
    std::string fault = line.substr(0, bar);
    while (!fault.empty() && fault.back() == ' ') fault.pop_back();
    std::istringstream marks(line.substr(bar + 1));
    rows++;
    for (int m = 0; m < 3; m++) {
      std::string mark;
      marks >> mark;
      if (mark == "?") continue;
      bool hit = run_one(s, {fault}, modes[m]) > 0;
      check(hit == (mark == "+"), "case '" + fault + "' algorithm " + std::to_string(m) + " expected " + mark);
    }
  }
  check(rows > 20, "case file rows");
}

static void test_cfg_reader(const std::string& root) {
  auto shapes = load_cfg_pkg(root + "/rtl/cfg/default/cmb_cfg_pkg.sv");
  check(shapes.size() == 8, "default build has 8 instances");
  if (shapes.size() == 8) {
    check(shapes[4].depth == 640 && shapes[4].rows == 160 && shapes[4].ecc, "instance 4 shape");
    check(shapes[0].col_map[2] == 3 && shapes[1].bit_map[0] == 1 && shapes[2].bit_map[0] == 15,
          "scramble maps");
    bool consistent = true;
    for (const auto& s : shapes) consistent = consistent && s.depth == s.banks * s.rows * s.colmux;
    check(consistent, "depth equals banks x rows x colmux");
  }
  auto campaign = load_cfg_pkg(root + "/dv/cfg/campaign/cmb_cfg_pkg.sv");
  check(campaign.size() == 32, "campaign build has 32 instances");
}

int main(int argc, char** argv) {
  std::string root = argc > 1 ? argv[1] : ".";
  test_sequences();
  test_march_c();
  test_raw_and_friends();
  test_adof();
  test_retention();
  test_repair();
  test_ecc();
  test_edge();
  test_rom_image();
  test_sequencer();
  test_groups();
  test_backgrounds();
  test_syntax();
  test_case_file(root + "/dv/tests/cases/faults.txt");
  try {
    test_cfg_reader(root);
  } catch (const std::exception& e) {
    std::printf("FAIL configuration reader: %s\n", e.what());
    failed++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

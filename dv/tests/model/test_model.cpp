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

// TRANSPARENT RUNS

struct Bench {
  std::vector<InstShape> shapes;
  std::vector<MemModel> mems;
  std::vector<std::vector<Bits>> start;

  explicit Bench(std::vector<InstShape> list, uint64_t seed = 1) : shapes(std::move(list)) {
    for (size_t i = 0; i < shapes.size(); i++) {
      mems.emplace_back(shapes[i]);
      mems.back().fill_random(seed * 131 + i + 1);
    }
    start = contents(true);
  }

  std::vector<std::vector<Bits>> contents(bool corrected) const {
    std::vector<std::vector<Bits>> all;
    for (const auto& m : mems) {
      std::vector<Bits> words;
      for (uint32_t a = 0; a < (1u << m.shape().aw()); a++)
        words.push_back(m.shape().in_range(a) ? (corrected ? m.corrected_word(a) : m.word(a)) : Bits());
      all.push_back(words);
    }
    return all;
  }

  bool restored() const { return contents(true) == start; }

  uint64_t writes() const {
    uint64_t total = 0;
    for (const auto& m : mems) total += m.writes();
    return total;
  }

  RunOutcome run(RunConfig config) {
    std::vector<MemModel*> pointers;
    for (auto& m : mems) pointers.push_back(&m);
    return RefModel(shapes).run(config, pointers);
  }
};

static RunConfig trans_config(uint32_t mode = kModeTransMarchC) {
  RunConfig config;
  config.mode = mode;
  return config;
}

static RunConfig trans_program(const std::vector<uint64_t>& program) {
  RunConfig config = trans_config(kModeSrcStore | kModeTransparentBit);
  for (size_t k = 0; k < program.size(); k++) config.ucode[k] = program[k];
  return config;
}

static bool signatures_equal(const RunOutcome& out, uint32_t inst) {
  return out.sig_pred.size() > inst && out.sig_pred[inst] == out.sig_test[inst];
}

static void test_trans_march(const std::string& root) {
  const auto shapes = load_cfg_pkg(root + "/rtl/cfg/default/cmb_cfg_pkg.sv");
  for (uint64_t seed = 1; seed <= 3; seed++) {
    Bench bench(shapes, seed);
    const RunOutcome out = bench.run(trans_config());
    const std::string name = "transparent March C- seed " + std::to_string(seed);
    check(out.err_code == kErrNone && !out.aborted && out.inst_fail == 0, name + " passes");
    check(bench.restored(), name + " restores every word");
    bool equal = true;
    for (uint32_t i = 0; i < shapes.size(); i++) equal = equal && signatures_equal(out, i);
    check(equal, name + " signatures equal");
    check(out.gap == 4 && out.steps == 12 * out.groups.size() && out.fails.empty(), name + " gap, steps, no log");

    bool slots_ok = out.passes.size() == out.groups.size();
    for (const auto& pass : out.passes) {
      uint64_t depth = 0;
      for (uint32_t i = 0; i < shapes.size(); i++)
        if ((pass.group >> i) & 1) depth = std::max<uint64_t>(depth, shapes[i].depth);
      slots_ok = slots_ok && pass.checked && pass.predict == 5 * depth && pass.test == (9 + 4 * out.gap) * depth;
    }
    check(slots_ok, name + " slots of each pass");
  }

  // Cycle budget of a 4,096-word instance
  Bench big({make_shape(1, 512, 8, 32, 3)});
  const RunOutcome out = big.run(trans_config());
  check(out.inst_fail == 0 && big.restored(), "4,096 words restored");
  check(out.total_slots() + 2 <= trans_march_cycle_bound(4096, 4) && trans_march_cycle_bound(4096, 4) == 123008,
        "4,096 words within the cycle budget");

  // Lanes and seeds
  const InstShape narrow = make_shape(1, 8, 1, 8), wide = make_shape(1, 8, 1, 144);
  check(tsig_lanes(narrow) == 1 && tsig_lanes(wide) == 5 && tsig_lanes(make_shape(1, 8, 1, 33)) == 2, "lane count");
  check(tsig_seed(narrow)[0] == kTsigSeed && tsig_seed(narrow)[1] == 0 && tsig_seed(wide)[4] == kTsigSeed,
        "signature seed within the width");
  Bench plain({narrow});
  const RunOutcome normal = plain.run(trans_config(kModeMarchC));
  check(!normal.transparent && normal.sig_pred[0] == tsig_seed(narrow) && normal.sig_test[0] == tsig_seed(narrow),
        "a run that is not transparent leaves the seed");
  check(trans_gap({narrow, make_shape(1, 8, 1, 8, 3)}) == 4 && trans_gap({narrow}) == 2, "G of a build");
  check(held_abort_bound(640, 4) == 7744, "held ABORT bound");

  // Prediction signature worked out by hand: reads of c, ~c, c, ~c and c
  InstShape odd = make_shape(1, 6, 1, 40);
  Bench hand({odd}, 9);
  RunConfig config = trans_config();
  config.byte_mask = 0x1D;
  const RunOutcome got = hand.run(config);
  Bits keep;
  for (int b = 0; b < 40; b++) keep.set(b, (0x1D >> (b / 8)) & 1);
  TransSignature sig = tsig_seed(odd);
  const bool downs[5] = {false, false, true, true, false};
  for (int e = 0; e < 5; e++) {
    const bool down = downs[e];
    for (uint32_t k = 0; k < 6; k++) {
      Bits value = hand.start[0][down ? 5 - k : k];
      if (e % 2) value = ~value & Bits::ones(40);
      value = value & keep;
      for (int lane = 0; lane < 2; lane++)
        sig[lane] = tsig_step(sig[lane], static_cast<uint32_t>(value.field(32 * lane, 32)));
    }
  }
  check(got.sig_pred[0] == sig && got.sig_test[0] == sig && got.inst_fail == 0, "signature by hand, byte mask 0x1D");
}

// Random programs that keep the rules restore every word and pass
static void test_trans_programs() {
  std::vector<InstShape> shapes = {make_shape(1, 13, 2, 20, 1), make_shape(2, 6, 4, 72, 3, true),
                                   make_shape(1, 16, 1, 144, 2), make_shape(1, 5, 2, 32, 1)};
  shapes[3].byte_write = true;
  shapes[1].col_map[1] = 3;
  shapes[1].col_map[3] = 1;
  for (int b = 0; b < 72; b++) shapes[1].bit_map[b] = static_cast<uint8_t>(b ^ 1);
  uint64_t state = 0x5EED;
  auto random = [&state](uint32_t range) {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return static_cast<uint32_t>(state % range);
  };

  int runs = 0, looped = 0;
  for (int trial = 0; trial < 40; trial++) {
    // Pairs of elements that invert and restore, under optional loops
    std::vector<uint64_t> program;
    uint32_t depth = 0;
    while (program.size() < 50) {
      const uint32_t choice = random(8);
      if (choice == 0 && depth < 2) {
        program.push_back(bg_begin(1u << random(8), random(3)));
        depth++;
        continue;
      }
      if (choice == 1 && depth < 2) {
        program.push_back(rep_begin(random(2)));
        depth++;
        continue;
      }
      if (choice == 2) program.push_back(pause(random(20)));
      const uint32_t mode = random(3);
      const bool down = random(2), row_fast = random(2);
      const uint32_t pow_bit = random(8), hammer = random(3);
      std::vector<Op> first = {{kRead, 0}}, second;
      if (random(2)) first.push_back({kIdle, 0});
      if (random(2)) first.push_back({kReadNoCompare, 0});
      first.push_back({kWrite, 1});
      if (random(2)) first.push_back({kRead, 1});
      second = {{kReadNoCompare, 1}, {kWrite, 0}, {kWrite, 0}, {kRead, 0}};
      program.push_back(element(down, row_fast, mode, pow_bit, first, hammer));
      if (random(2)) program.push_back(pause(random(20)));
      program.push_back(element(random(2), random(2), random(3), random(8), second, random(2)));
    }
    while (depth > 0) {
      // Close loops in reverse order of opening
      uint32_t level = 0;
      for (size_t k = program.size(); k-- > 0;) {
        const uint32_t opcode = (program[k] >> 44) & 15;
        if (opcode == kBgEnd || opcode == kRepEnd) level++;
        if (opcode == kBgBegin || opcode == kRepBegin) {
          if (level == 0) {
            program.push_back(opcode == kBgBegin ? bg_end() : rep_end());
            break;
          }
          level--;
        }
      }
      depth--;
    }
    program.push_back(end());
    if (program.size() > 64) continue;
    runs++;
    for (uint64_t word : program) looped += ((word >> 44) & 15) == kBgBegin || ((word >> 44) & 15) == kRepBegin;

    Bench bench(shapes, trial + 11);
    RunConfig config = trans_program(program);
    config.byte_mask = random(2) ? 0x3FFFF : random(0x40000);
    const RunOutcome out = bench.run(config);
    bool equal = true;
    for (uint32_t i = 0; i < shapes.size(); i++) equal = equal && signatures_equal(out, i);
    const std::string name = "random transparent program " + std::to_string(trial);
    check(out.err_code == kErrNone && out.inst_fail == 0 && equal, name + " passes");
    check(bench.restored(), name + " restores");
  }
  check(runs >= 30 && looped >= 20, "random transparent programs run " + std::to_string(runs) + ", loops " +
                                        std::to_string(looped));
}

static void test_trans_faults() {
  const InstShape s = make_shape(1, 16, 2, 32);
  const std::vector<std::string> faults = {"<x/0> 5:3", "<x/1> 17:31", "<^/0> 9:0", "<v/1> 30:12", "AF alias 4 7"};
  for (const auto& fault : faults) {
    // Stuck-at faults hide in the cells whose start content matches, so try several
    bool caught = false;
    for (uint64_t seed = 1; seed <= 4 && !caught; seed++) {
      Bench bench({s}, seed);
      bench.mems[0].add_fault(fault);
      const RunOutcome out = bench.run(trans_config());
      caught = out.inst_fail == 1 && out.fail_count[0] == 1 && !signatures_equal(out, 0);
    }
    check(caught, "transparent March C- detects " + fault);
  }

  // TR-4: addresses 5 and 6 reach cell 6 of a 64-bit word, inverting both lanes
  const InstShape wide = make_shape(1, 8, 1, 64);
  Bench bench({wide}, 3);
  bench.mems[0].add_fault("AF alias 5 6");
  const RunOutcome out = bench.run(trans_config());
  const uint32_t fold_pred = out.sig_pred[0][0] ^ out.sig_pred[0][1];
  const uint32_t fold_test = out.sig_test[0][0] ^ out.sig_test[0][1];
  check(out.inst_fail == 1 && out.sig_pred[0][0] != out.sig_test[0][0] && out.sig_pred[0][1] != out.sig_test[0][1],
        "TR-4 aliased word caught in both lanes");
  check(fold_pred == fold_test, "TR-4 a folded signature would miss it");

  // TR-5: byte 0 left out of the mask on a byte write instance
  InstShape bytes = make_shape(1, 8, 2, 32);
  bytes.byte_write = true;
  for (bool byte_write : {true, false}) {
    bytes.byte_write = byte_write;
    Bench masked({bytes}, 5);
    RunConfig config = trans_config();
    config.byte_mask = 0x3FFFE;
    const RunOutcome result = masked.run(config);
    const std::string name = byte_write ? "TR-5 byte write" : "TR-5 full write";
    check(result.inst_fail == 0 && signatures_equal(result, 0) && masked.restored(), name + " passes and restores");
  }
  bytes.byte_write = true;
  Bench stuck({bytes}, 5);
  stuck.mems[0].add_fault("<x/1> 3:2");
  stuck.mems[0].add_fault("<x/0> 3:3");
  RunConfig config = trans_config();
  config.byte_mask = 0x3FFFE;
  check(stuck.run(config).inst_fail == 0, "TR-5 faults in a masked byte are not compared");

  // ECC: a single-bit fault is corrected, the corrected word is restored
  const InstShape ecc = make_shape(1, 8, 2, 72, 2, true);
  Bench corrected({ecc}, 7);
  corrected.mems[0].set_word(6, Bits());
  corrected.mems[0].add_fault("<x/1> 6:40");
  corrected.start = corrected.contents(true);
  const RunOutcome ecc_out = corrected.run(trans_config());
  check(ecc_out.inst_fail == 0 && corrected.restored() && !corrected.start[0][6].any(),
        "ECC single-bit fault corrected and not detected");
  check(corrected.mems[0].word(6).get(40), "ECC stuck cell still set in the raw word");

  // Two stuck cells that both differ from c make an uncorrectable word
  Bench double_error({ecc}, 7);
  Bits start;
  start.set(44, true);
  double_error.mems[0].set_word(6, start);
  double_error.mems[0].add_fault("<x/1> 6:40");
  double_error.mems[0].add_fault("<x/0> 6:44");
  const bool caught = double_error.run(trans_config()).inst_fail == 1;
  check(caught, "ECC double-bit fault detected");
}

static void test_trans_rules() {
  const InstShape s = make_shape(1, 8, 2, 16);
  const Op w0{kWrite, 0}, w1{kWrite, 1}, r0{kRead, 0}, r1{kRead, 1}, x0{kReadNoCompare, 0}, idle{kIdle, 0};
  auto up = [](const std::vector<Op>& ops) { return element(false, false, kLinear, 0, ops); };
  struct Case {
    std::string name;
    std::vector<uint64_t> program;
    uint32_t err;
  };
  const std::vector<Case> cases = {
      {"rule 7 write first", {up({w0}), end()}, kErrTransFirstOp},
      {"rule 7 after idle", {up({idle, w1, r1}), end()}, kErrTransFirstOp},
      {"rule 7 in the second element", {up({r0, w1}), up({r1, w0}), up({w1}), end()}, kErrTransFirstOp},
      {"rule 8 read polarity", {up({r1, w0}), end()}, kErrTransPolarity},
      {"rule 8 read after write", {up({r0, w1, r0}), end()}, kErrTransPolarity},
      {"rule 8 ignored read", {up({r0, w1}), up({x0}), end()}, kErrTransPolarity},
      {"rule 9 at END", {up({r0, w1}), end()}, kErrTransState},
      {"rule 9 at REP_BEGIN", {up({r0, w1}), rep_begin(1), up({r1, w0}), rep_end(), end()}, kErrTransState},
      {"rule 9 at BG_END", {bg_begin(1u << kChecker), up({r0, w1}), bg_end(), end()}, kErrTransState},
      {"illegal before rule 9", {up({r0, w1}), bg_begin(0), end()}, kErrIllegal},
      {"underflow before rule 9", {up({r0, w1}), rep_end(), end()}, kErrUnderflow},
      {"illegal mode before rule 7", {element(false, false, 3, 0, {w0}), end()}, kErrIllegal},
      {"idle element passes", {up({idle, idle}), up({r0, w1, r1, w0}), end()}, kErrNone},
      {"pause with s = 1", {up({r0, w1}), pause(10), up({r1, w0}), end()}, kErrNone},
  };
  for (const auto& c : cases) {
    Bench bench({s, make_shape(1, 4, 1, 8)}, 2);
    const RunOutcome out = bench.run(trans_program(c.program));
    check(out.err_code == c.err, c.name + " error code");
    if (c.err != kErrNone)
      check(bench.writes() == 0 && bench.restored() && out.passes.size() == 1 && !out.passes[0].test_started,
            c.name + " leaves the memory untouched");
    else
      check(bench.restored() && out.inst_fail == 0, c.name + " restores");
  }

  // Step budget comes first
  Bench budget({s});
  RunConfig config = trans_program({up({r0, w1}), end()});
  config.step_budget = 1;
  check(budget.run(config).err_code == kErrStepBudget, "step budget before rule 9");
  config.step_budget = 2;
  check(budget.run(trans_program({up({r0, w1, r1, w0}), end()})).steps == 4, "STEPS of both passes");

  // Built-ins other than transparent March C-
  for (uint32_t alg = 0; alg < 4; alg++) {
    Bench bench({s});
    const RunOutcome out = bench.run(trans_config(builtin_mode(alg, true)));
    check(out.err_code == kErrTransFirstOp && bench.writes() == 0, "algorithm " + std::to_string(alg) + " error 7");
  }
  Bench set({s});
  check(set.run(trans_config(kModeSrcSet | kModeTransparentBit)).err_code == kErrTransFirstOp, "built-in set error 7");
  for (uint32_t alg = 5; alg < 8; alg++) {
    Bench bench({s});
    check(bench.run(trans_config(builtin_mode(alg, true))).err_code == kErrPcRange &&
              bench.run(trans_config(builtin_mode(alg))).err_code == kErrPcRange,
          "reserved algorithm " + std::to_string(alg) + " error 4");
  }

  // A reserved algorithm fails at its first fetch, in the first of two groups
  InstShape heavy = s;
  heavy.weight = 4;
  for (uint32_t alg = 5; alg < 8; alg++) {
    for (const bool transparent : {false, true}) {
      Bench bench({heavy, heavy});
      RunConfig config = trans_config(builtin_mode(alg, transparent));
      config.toggle_budget = 4;
      const RunOutcome out = bench.run(config);
      check(out.err_code == kErrPcRange && out.steps == 0 && out.slots == 0 && out.pause_cycles == 0 &&
                out.groups.size() == 2 && out.passes.size() == (transparent ? 1u : 0u) && bench.writes() == 0 &&
                bench.restored(),
            "reserved algorithm " + std::to_string(alg) + (transparent ? " transparent" : "") +
                " issues nothing and executes nothing");
    }
  }
  Bench normal({s});
  const RunOutcome entries = normal.run(trans_config(builtin_mode(kAlgTransMarchC)));
  check(entries.err_code == kErrNone && builtin_entry(kAlgTransMarchC) == 1 && builtin_algorithms()[4].size() == 6,
        "algorithm 4 without the transparent bit runs entries 1 to 6");

  Bench lean({s});
  RunConfig without = trans_config();
  without.has_transparent = false;
  const RunOutcome plain = lean.run(without);
  check(!plain.transparent && plain.passes.empty() && plain.err_code == kErrNone && lean.writes() == 4 * 16,
        "without the option the transparent bit reads 0");

  // Test pass turnaround: G idle slots before a write after a read, after the idle ops
  Bench gap({s, make_shape(1, 8, 1, 8, 3)});
  const RunOutcome timed = gap.run(trans_program({up({r0, idle, w1, w1}), up({r1, w0}), end()}));
  check(timed.gap == 4 && timed.passes.size() == 1 && timed.passes[0].predict == 2 * 16 &&
            timed.passes[0].test == (4 + 4) * 16 + (2 + 4) * 16,
        "turnaround slots of the test pass");

  // START refusals
  check(start_refusal(kModeSrcRom | kModeTransparentBit | kModeStopBit) == kStartErrRom, "ROM run refused first");
  check(start_refusal(kModeTransMarchC | kModeStopBit | kModeRetestBit) == kStartErrStop, "stop mode refused");
  check(start_refusal(kModeTransMarchC | kModeRetestBit) == kStartErrRetest, "retest refused");
  check(start_refusal(kModeTransMarchC | kModeStopBit | kModeRetestBit, false, false) == kStartErrNone,
        "fields that read 0 refuse nothing");
  check(start_refusal(kModeMarchC | kModeStopBit) == kStartErrNone, "normal stop mode accepted");
  Bench refused({s});
  const RunOutcome none = refused.run(trans_config(kModeTransMarchC | kModeStopBit));
  check(none.refused && none.start_err == kStartErrStop && refused.writes() == 0 && none.sig_pred.empty(),
        "refused START runs nothing");
  RunConfig rom = trans_config(kModeSrcRom | kModeTransparentBit);
  rom.has_rom = false;
  const RunOutcome kept = refused.run(rom);
  check(kept.refused && kept.start_err == kStartErrNone, "ROM run without the option keeps START_ERR");
}

static void test_trans_abort() {
  const InstShape a = make_shape(1, 16, 2, 32), b = make_shape(1, 5, 2, 16, 2);
  const uint32_t g = trans_gap({a, b});
  const uint64_t length = 32;
  const uint64_t predict = 5 * length, span = (2 + g) * length;  // slots of one test element

  // In the prediction pass and between the passes, at once
  for (uint64_t point : {uint64_t(0), uint64_t(7), predict - 1, predict}) {
    Bench bench({a, b});
    RunConfig config = trans_config();
    config.abort_after_slot = static_cast<int64_t>(point);
    const RunOutcome out = bench.run(config);
    check(out.aborted && !out.abort_held && out.abort_slot == point && bench.writes() == 0 && out.inst_fail == 0 &&
              out.err_code == kErrNone,
          "ABORT at slot " + std::to_string(point) + " stops at once");
  }

  // In the test pass, held until the element that returns s to 0 ends
  for (uint64_t offset = 1; offset < 4 * span + length; offset += 37) {
    Bench bench({a, b});
    RunConfig config = trans_config();
    config.abort_after_slot = static_cast<int64_t>(predict + offset);
    config.trace_elements = true;
    const RunOutcome out = bench.run(config);
    const uint64_t index = offset / span;  // element in which it arrived
    const uint64_t stop = index < 4 ? (index | 1) + 1 : 5;
    const std::string name = "held ABORT at test slot " + std::to_string(offset);
    check(out.aborted && out.abort_held && out.inst_fail == 0 && bench.restored(), name + " restores");
    check(out.abort_slot == predict + std::min<uint64_t>(stop, 4) * span + (stop == 5 ? length : 0) &&
              out.abort_pc == stop,
          name + " ends after element " + std::to_string(stop));
    check(out.abort_slot - out.abort_seen_slot <= held_abort_bound(length, g), name + " within the bound");
    check(!out.passes.empty() && !out.passes[0].checked, name + " not checked");
  }

  // A PAUSE ends at once while an ABORT is held with s = 1
  const Op r0{kRead, 0}, r1{kRead, 1}, w0{kWrite, 0}, w1{kWrite, 1};
  const std::vector<uint64_t> paused = {element(false, false, kLinear, 0, {r0, w1}), pause(999),
                                        element(false, false, kLinear, 0, {r1, w0}), pause(999), end()};
  const uint64_t predict_two = 2 * length;
  Bench bench({a, b});
  RunConfig config = trans_program(paused);
  config.abort_after_slot = static_cast<int64_t>(predict_two + span + 10);
  RunOutcome out = bench.run(config);
  check(out.aborted && out.abort_held && out.abort_slot == predict_two + 2 * span + 10 && bench.restored() &&
            out.pause_cycles == 10,
        "held ABORT cuts a pause with s = 1");
  Bench second({a, b});
  config.abort_after_slot = static_cast<int64_t>(predict_two + 2 * span + 1010);
  out = second.run(config);
  check(out.aborted && out.abort_slot == predict_two + 2 * span + 1010 && out.pause_cycles == 1010 &&
            second.restored(),
        "ABORT in a pause with s = 0 stops at once");

  // ABORT meets a rule error
  Bench rule({a});
  RunConfig broken = trans_program({element(false, false, kLinear, 0, {w0}), end()});
  broken.abort_after_slot = 0;
  out = rule.run(broken);
  check(out.aborted && out.err_code == kErrNone, "ABORT wins over a rule error");

  // Between groups: the first group is checked, the second never starts its test pass
  InstShape heavy = a;
  heavy.weight = 10;
  Bench groups({heavy, heavy});
  RunConfig split = trans_config();
  split.toggle_budget = 10;
  const RunOutcome full = groups.run(split);
  Bench again({heavy, heavy});
  again.mems[0].add_fault("<x/0> 2:1");
  again.mems[0].add_fault("<x/1> 2:2");
  split.abort_after_slot = static_cast<int64_t>(full.passes[0].predict + full.passes[0].test + 3);
  out = again.run(split);
  check(full.groups.size() == 2 && out.aborted && !out.abort_held && out.passes.size() == 2 &&
            out.passes[0].checked && !out.passes[1].test_started && out.inst_fail == 1,
        "ABORT in the second group keeps the first group's check");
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
    test_trans_march(root);
  } catch (const std::exception& e) {
    std::printf("FAIL transparent March C-: %s\n", e.what());
    failed++;
  }
  test_trans_programs();
  test_trans_faults();
  test_trans_rules();
  test_trans_abort();
  try {
    test_cfg_reader(root);
  } catch (const std::exception& e) {
    std::printf("FAIL configuration reader: %s\n", e.what());
    failed++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

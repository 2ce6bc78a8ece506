#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "cmb_ra_model.h"
#include "cmb_ra_test_common.h"

using namespace cmb;
using namespace cmb::ra_test;

namespace {

RaCell cell(uint32_t row, uint32_t bit, uint32_t col = 0) { return RaCell{row, col, bit}; }

bool repairable(const std::vector<RaCell>& cells, uint32_t r, uint32_t c,
                const RepairWord& seed = RepairWord{}) {
  return ra_exhaustive(cells, r, c, seed).repairable;
}

RaShape shape(uint32_t r, uint32_t c, uint32_t width = 32) {
  RaShape s;
  s.spare_rows = r;
  s.spare_cols = c;
  s.width = width;
  s.bank_w = 1;
  s.row_w = 10;
  return s;
}

RaRead read_of(uint32_t row, std::initializer_list<uint32_t> bits, uint32_t col = 0) {
  RaRead r;
  r.row = row;
  r.col = col;
  for (uint32_t b : bits) r.bits.set(static_cast<int>(b), true);
  return r;
}

std::string word_text(const RepairWord& w) {
  std::string s;
  for (int k = 0; k < 4; k++) {
    if (w.rows[k].en) s += "R" + std::to_string(k) + "=" + std::to_string(w.rows[k].addr) + " ";
  }
  for (int k = 0; k < 2; k++) {
    if (w.cols[k].en) s += "C" + std::to_string(k) + "=" + std::to_string(w.cols[k].bit) + " ";
  }
  return s.empty() ? "empty" : s;
}

// REPAIR WORD LAYOUT
// Row k in bits 19k+18:19k as {en, bank, row}, column k in 76+9k+8:76+9k as {en, bit}
void word_layout() {
  RepairWord w;
  w.rows[1] = {true, (2u << 16) | 0x1234};
  w.rows[3] = {false, 0x3FFFF};
  w.cols[1] = {true, 143};
  Bits p = w.packed();
  Bits expect;
  uint64_t row1 = (uint64_t(1) << 18) | (2u << 16) | 0x1234;
  for (int b = 0; b < 19; b++) expect.set(19 + b, (row1 >> b) & 1);
  for (int b = 0; b < 18; b++) expect.set(57 + b, true);
  uint32_t col1 = (1u << 8) | 143;
  for (int b = 0; b < 9; b++) expect.set(85 + b, (col1 >> b) & 1);
  check(p == expect, "word_layout");
  check(RepairWord::from_packed(p) == w, "word_round_trip");
}

// EXHAUSTIVE CHECK ON HAND MAPS
void exhaustive_hand() {
  check(repairable({}, 0, 0), "exh_empty");
  check(!repairable({cell(3, 1)}, 0, 0), "exh_one_cell_no_spares");
  check(repairable({cell(3, 1)}, 1, 0) && repairable({cell(3, 1)}, 0, 1), "exh_one_cell");

  std::vector<RaCell> row3 = {cell(7, 1), cell(7, 2), cell(7, 9, 3)};
  check(repairable(row3, 1, 2) && !repairable(row3, 0, 2) && repairable(row3, 1, 0),
        "exh_row_cluster");

  std::vector<RaCell> dr5 = {cell(10, 3), cell(10, 7), cell(20, 5), cell(20, 9), cell(30, 11)};
  check(repairable(dr5, 2, 1) && !repairable(dr5, 1, 1) && !repairable(dr5, 2, 0) &&
            repairable(dr5, 3, 0) && !repairable(dr5, 0, 2),
        "exh_dr5");

  std::vector<RaCell> square = {cell(1, 1), cell(1, 2), cell(2, 1), cell(2, 2)};
  check(repairable(square, 2, 0) && repairable(square, 0, 2) && !repairable(square, 1, 1),
        "exh_square");

  // Same row and bit in two column mux columns is one line for both kinds
  std::vector<RaCell> mux = {cell(4, 6, 0), cell(4, 6, 3)};
  check(repairable(mux, 1, 0) && repairable(mux, 0, 1), "exh_col_mux_ignored");

  std::vector<RaCell> diag;
  for (uint32_t i = 0; i < 7; i++) diag.push_back(cell(100 + i, i));
  check(!repairable(diag, 4, 2), "exh_diagonal_7");
  diag.pop_back();
  check(repairable(diag, 4, 2), "exh_diagonal_6");

  // Seeded lines: used, and a fail on one is fatal
  RepairWord seed;
  seed.rows[0] = {true, 3};
  check(!repairable({cell(3, 1)}, 2, 0, seed), "exh_seeded_row_fails");
  check(!repairable({cell(9, 1)}, 1, 0, seed) && repairable({cell(9, 1)}, 2, 0, seed),
        "exh_seed_counts_as_used");
  RepairWord seed_col;
  seed_col.cols[1] = {true, 5};
  check(!repairable({cell(9, 5)}, 4, 2, seed_col), "exh_seeded_col_fails");
  check(repairable({cell(9, 6), cell(10, 6), cell(11, 6), cell(12, 6), cell(13, 6)}, 0, 2,
                   seed_col),
        "exh_seeded_col_other_free");

  // Garbage: every cell of 1024 rows x 32 bits
  std::vector<RaCell> garbage;
  for (uint32_t r = 0; r < 1024; r++)
    for (uint32_t b = 0; b < 32; b++) garbage.push_back(cell(r, b));
  check(!repairable(garbage, 4, 2), "exh_garbage");

  // The cover found is legal and keeps the seed
  RepairWord seed2;
  seed2.rows[1] = {true, 50};
  auto e = ra_exhaustive(dr5, 3, 1, seed2);
  check(e.repairable && ra_word_problem(dr5, 3, 1, seed2, e.word).empty(), "exh_cover_legal",
        word_text(e.word));
}

// WORD CHECK CATCHES BAD WORDS
void word_check() {
  std::vector<RaCell> cells = {cell(10, 3), cell(20, 5), cell(30, 11)};
  RepairWord seed;
  seed.rows[0] = {true, 99};
  RepairWord good = seed;
  good.rows[1] = {true, 10};
  good.rows[2] = {true, 20};
  good.cols[0] = {true, 11};
  check(ra_word_problem(cells, 3, 1, seed, good).empty(), "word_good");

  RepairWord w = good;
  w.rows[2].en = false;
  check(!ra_word_problem(cells, 3, 1, seed, w).empty(), "word_uncovered");
  w = good;
  w.rows[3] = {true, 20};
  check(!ra_word_problem(cells, 3, 1, seed, w).empty(), "word_spare_not_present");
  w = good;
  w.rows[0] = {true, 20};
  w.rows[2] = {true, 99};
  check(!ra_word_problem(cells, 3, 1, seed, w).empty(), "word_seed_moved");
  w = good;
  w.cols[1] = {false, 4};
  check(!ra_word_problem(cells, 3, 1, seed, w).empty(), "word_absent_field_nonzero");
  w = good;
  w.rows[2] = {true, 10};
  check(!ra_word_problem(cells, 3, 2, seed, w).empty(), "word_row_twice");
}

// TWO EXHAUSTIVE SEARCHES AGREE
void exhaustive_cross() {
  Rng rng(0xE4A7);
  uint32_t disagree = 0;
  uint32_t bad_cover = 0;
  uint32_t yes = 0;
  const uint32_t kMaps = 20000;
  for (uint32_t m = 0; m < kMaps; m++) {
    uint32_t r = rng.below(5);
    uint32_t c = rng.below(3);
    std::vector<RaCell> cells;
    uint32_t n = rng.below(10);
    for (uint32_t i = 0; i < n; i++) {
      cells.push_back(cell(rng.below(8), rng.below(8), rng.below(2)));
    }
    RepairWord seed;
    if (rng.below(4) == 0) {
      for (uint32_t k = 0; k < r; k++) {
        if (rng.below(2)) seed.rows[k] = {true, 8 + k};
      }
      for (uint32_t k = 0; k < c; k++) {
        if (rng.below(2)) seed.cols[k] = {true, 8 + k};
      }
    }
    auto e = ra_exhaustive(cells, r, c, seed);
    bool rows = ra_exhaustive_by_rows(cells, r, c, seed);
    if (e.repairable != rows) disagree++;
    if (e.repairable) {
      yes++;
      if (!ra_word_problem(cells, r, c, seed, e.word).empty()) bad_cover++;
    }
  }
  check(disagree == 0, "exh_cross_by_rows", std::to_string(disagree) + " maps disagree");
  check(bad_cover == 0, "exh_cross_cover_legal", std::to_string(bad_cover) + " bad covers");
  std::printf("exhaustive cross-check: %u maps, %u repairable\n", kMaps, yes);
}

// MODEL ON HAND SEQUENCES
void model_hand() {
  // DR-5: rows 10 and 20 fail in two bits in different reads, row 30 in one
  {
    RaModel m(shape(2, 1));
    m.pass_start(RepairWord{});
    for (const auto& r : {read_of(10, {3}), read_of(20, {5}), read_of(30, {11}), read_of(10, {7}),
                          read_of(20, {9}), read_of(30, {11}), read_of(10, {3})})
      m.read(r);
    m.seal();
    RepairWord w;
    w.rows[0] = {true, 10};
    w.rows[1] = {true, 20};
    w.cols[0] = {true, 11};
    check(m.verdict() == RaVerdict::kRepairable && m.word() == w, "model_dr5",
          word_text(m.word()));
  }

  // No spare rows: every cell promotes its column, no store
  {
    RaModel m(shape(0, 2));
    m.pass_start(RepairWord{});
    m.read(read_of(17, {6}));
    m.seal();
    RepairWord w;
    w.cols[0] = {true, 6};
    check(m.verdict() == RaVerdict::kRepairable && m.word() == w, "model_no_spare_rows");
  }

  // Too many bits in one read for the free columns
  {
    RaModel m(shape(1, 2));
    m.pass_start(RepairWord{});
    m.read(read_of(8, {1, 2, 3}));
    m.read(read_of(9, {4}));
    m.seal();
    RepairWord w;
    w.rows[0] = {true, 8};
    w.cols[0] = {true, 4};
    check(m.verdict() == RaVerdict::kRepairable && m.word() == w, "model_wide_read");
  }

  // Search order: empty set first, then the lower column
  {
    RaModel m(shape(1, 1));
    m.pass_start(RepairWord{});
    m.read(read_of(5, {3}));
    m.seal();
    RepairWord w;
    w.rows[0] = {true, 5};
    check(m.verdict() == RaVerdict::kRepairable && m.word() == w, "model_search_empty_set");

    m.pass_start(RepairWord{});
    m.read(read_of(7, {9}));
    m.read(read_of(5, {3}));
    m.seal();
    w = RepairWord{};
    w.rows[0] = {true, 7};
    w.cols[0] = {true, 3};
    check(m.verdict() == RaVerdict::kRepairable && m.word() == w, "model_search_lower_column",
          word_text(m.word()));
  }

  // Store full on a map with no cover
  {
    RaModel m(shape(1, 1));
    m.pass_start(RepairWord{});
    m.read(read_of(1, {1}));
    m.read(read_of(2, {2}));
    m.read(read_of(3, {3}));
    m.seal();
    check(m.verdict() == RaVerdict::kUnrepairable && m.overflowed() && m.word() == RepairWord{},
          "model_store_full");
  }

  // Seeded row fails: unrepairable, word stays the seed
  {
    RaModel m(shape(2, 1));
    RepairWord seed;
    seed.rows[0] = {true, 5};
    m.pass_start(seed);
    m.read(read_of(6, {2}));
    m.read(read_of(5, {4}));
    m.seal();
    check(m.verdict() == RaVerdict::kUnrepairable && m.word() == seed, "model_seeded_row_fails");
  }

  // Seed fields of absent spares cleared, reads after the seal ignored
  {
    RaModel m(shape(1, 1));
    RepairWord seed;
    seed.rows[0] = {true, 5};
    seed.rows[2] = {true, 6};
    seed.cols[1] = {true, 7};
    m.pass_start(seed);
    m.seal();
    m.read(read_of(9, {1}));
    m.seal();
    RepairWord w;
    w.rows[0] = {true, 5};
    check(m.verdict() == RaVerdict::kClean && m.word() == w, "model_seed_cleared_clean");
  }

  // Bits at and above the width are ignored, rows compared on own bits
  {
    RaModel m(shape(1, 0, 16));
    m.pass_start(RepairWord{});
    m.read(read_of(4, {20}));
    m.read(read_of(4 | (1u << 12), {3}));
    m.read(read_of(4, {5}));
    m.seal();
    RepairWord w;
    w.rows[0] = {true, 4};
    check(m.verdict() == RaVerdict::kRepairable && m.word() == w, "model_own_bits");
  }

  InstShape inst;
  inst.banks = 2;
  inst.rows = 160;
  inst.width = 40;
  inst.spare_rows = 3;
  inst.spare_cols = 1;
  RaShape from_inst = ra_shape_of(inst);
  check(from_inst.bank_w == 1 && from_inst.row_w == 8 && from_inst.width == 40 &&
            from_inst.store_cells() == 6,
        "model_shape_of_instance");

  check(shape(4, 2).search_bound() == 176 && shape(2, 1).search_bound() == 26 &&
            shape(0, 2).search_bound() == 8,
        "model_search_bound");
}

// MODEL AGAINST THE EXHAUSTIVE CHECK
// Every promotion is forced and the store holds any map that has a cover, so
// the model must call a map repairable exactly when a cover exists.
void model_cross() {
  Rng rng(0x40DE1);
  uint32_t disagree = 0;
  uint32_t bad_words = 0;
  uint32_t yes = 0;
  const uint32_t kMaps = 30000;
  std::string first;
  for (uint32_t m = 0; m < kMaps; m++) {
    uint32_t r = rng.below(5);
    uint32_t c = rng.below(3);
    RaShape s = shape(r, c);

    // Row clusters, column clusters and scattered cells in a small area
    std::vector<RaCell> cells;
    for (uint32_t i = rng.below(r + 2); i > 0; i--) {
      uint32_t row = rng.below(16);
      for (uint32_t k = rng.below(c + 3); k > 0; k--) {
        cells.push_back(cell(row, rng.below(12), rng.below(4)));
      }
    }
    for (uint32_t i = rng.below(c + 2); i > 0; i--) {
      uint32_t bit = rng.below(12);
      for (uint32_t k = rng.below(r + 3); k > 0; k--) {
        cells.push_back(cell(rng.below(16), bit, rng.below(4)));
      }
    }
    for (uint32_t i = rng.below(4); i > 0; i--) {
      cells.push_back(cell(rng.below(16), rng.below(12), rng.below(4)));
    }

    RepairWord seed;
    if (rng.below(4) == 0) {
      for (uint32_t k = 0; k < r; k++) {
        if (rng.below(3) == 0) seed.rows[k] = {true, 16 + k};
      }
      for (uint32_t k = 0; k < c; k++) {
        if (rng.below(3) == 0) seed.cols[k] = {true, 12 + k};
      }
      if (rng.below(3) == 0 && !cells.empty()) {
        for (uint32_t k = 0; k < r; k++) {
          if (seed.rows[k].en) cells.push_back(cell(seed.rows[k].addr, rng.below(12)));
        }
      }
    }

    // Reads: word by word in a random order, some split into two reads, repeated
    std::map<std::pair<uint32_t, uint32_t>, std::vector<uint32_t>> words;
    for (const auto& x : cells) words[{x.row, x.col}].push_back(x.bit);
    std::vector<RaRead> reads;
    for (int pass = 0; pass < 2; pass++) {
      for (const auto& w : words) {
        RaRead a;
        RaRead b;
        a.row = b.row = w.first.first;
        a.col = b.col = w.first.second;
        for (uint32_t bit : w.second) {
          if (rng.below(3) == 0) b.bits.set(static_cast<int>(bit), true);
          else a.bits.set(static_cast<int>(bit), true);
        }
        if (a.bits.any()) reads.push_back(a);
        if (b.bits.any()) reads.push_back(b);
      }
    }
    for (size_t i = reads.size(); i > 1; i--) {
      std::swap(reads[i - 1], reads[rng.below(static_cast<uint32_t>(i))]);
    }

    RaModel model(s);
    model.pass_start(seed);
    for (const auto& rd : reads) model.read(rd);
    model.seal();
    auto cells_seen = ra_cells_of(reads);
    auto e = ra_exhaustive(cells_seen, r, c, seed);
    RaVerdict truth = cells_seen.empty() ? RaVerdict::kClean
                      : e.repairable     ? RaVerdict::kRepairable
                                         : RaVerdict::kUnrepairable;
    if (model.verdict() != truth) {
      if (disagree++ == 0) {
        first = "r" + std::to_string(r) + "c" + std::to_string(c) + " model " +
                ra_verdict_name(model.verdict()) + " exhaustive " + ra_verdict_name(truth);
      }
    }
    if (model.verdict() == RaVerdict::kRepairable) {
      yes++;
      if (!ra_word_problem(cells_seen, r, c, seed, model.word()).empty()) bad_words++;
    }
    if (model.verdict() != RaVerdict::kRepairable && !(model.word() == s.seeded(seed))) bad_words++;
  }
  check(disagree == 0, "model_cross_exhaustive",
        std::to_string(disagree) + " maps disagree, first " + first);
  check(bad_words == 0, "model_cross_words", std::to_string(bad_words) + " bad words");
  std::printf("model cross-check: %u maps, %u repairable\n", kMaps, yes);
}

}  // namespace

int main() {
  word_layout();
  exhaustive_hand();
  word_check();
  exhaustive_cross();
  model_hand();
  model_cross();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

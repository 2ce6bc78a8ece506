#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "cmb_mem_model.h"

namespace cmb {

// FAULT MAP
// Cells are in memory port coordinates. A spare row replaces one {bank, row},
// a spare column replaces one port data bit across the instance.
struct RaCell {
  uint32_t row = 0;  // {bank, row}
  uint32_t col = 0;  // column mux column
  uint32_t bit = 0;  // port data bit

  bool operator<(const RaCell& o) const;
  bool operator==(const RaCell& o) const;
};

// One compare result at the analysis ports
struct RaRead {
  uint32_t row = 0;  // {bank, row}
  uint32_t col = 0;
  Bits bits;  // 1 = failing
};

enum class RaVerdict : uint32_t { kClean = 0, kRepairable = 1, kUnrepairable = 2, kNotRun = 3 };

const char* ra_verdict_name(RaVerdict v);

// Distinct faulty cells of a read sequence, sorted
std::vector<RaCell> ra_cells_of(const std::vector<RaRead>& reads);

// EXHAUSTIVE CHECK
// Does a cover exist with the spares the seed leaves free? A cell on a seeded
// row or in a seeded column makes the map unrepairable, because that spare is
// itself faulty. On success, word is the seed plus one cover on free indices.
struct RaExhaustive {
  bool repairable = false;
  RepairWord word;
};

RaExhaustive ra_exhaustive(const std::vector<RaCell>& cells, uint32_t spare_rows,
                           uint32_t spare_cols, const RepairWord& seed);

// Second search over row subsets instead of column subsets, for self-test
bool ra_exhaustive_by_rows(const std::vector<RaCell>& cells, uint32_t spare_rows,
                           uint32_t spare_cols, const RepairWord& seed);

// Empty when word is a legal repair of the cells: every cell covered, only
// spares the instance has, seeded entries unchanged, no line repaired twice.
std::string ra_word_problem(const std::vector<RaCell>& cells, uint32_t spare_rows,
                            uint32_t spare_cols, const RepairWord& seed,
                            const RepairWord& word);

// INSTANCE
struct RaShape {
  uint32_t spare_rows = 0;  // R, 0 to 4
  uint32_t spare_cols = 0;  // C, 0 to 2
  uint32_t width = 32;      // data bits
  uint32_t bank_w = 0;      // bank field width
  uint32_t row_w = 10;      // row field width

  uint32_t store_cells() const { return 2 * spare_rows * spare_cols; }
  // Cycles from the seal cycle to o_valid at most
  uint32_t search_bound() const;
  // {bank, row} reduced to the instance's own bank and row bits
  uint32_t own_row(uint32_t row_addr) const;
  // Seed with the fields of spares the instance lacks cleared
  RepairWord seeded(const RepairWord& seed) const;
};

RaShape ra_shape_of(const InstShape& inst);

// ALGORITHM MODEL
// The analysis as the specification describes it, fed read by read: must-repair
// per read against a fault store of 2 x R x C cells, then the ordered search.
class RaModel {
 public:
  explicit RaModel(const RaShape& shape);

  void pass_start(const RepairWord& seed);
  void read(const RaRead& read);  // ignored after the seal
  void seal();                    // later seals are ignored

  RaVerdict verdict() const { return verdict_; }
  const RepairWord& word() const { return word_; }

  // Pass statistics
  bool overflowed() const { return overflow_; }
  uint32_t store_peak() const { return store_peak_; }
  uint32_t promotions() const { return promotions_; }

 private:
  struct Cell {
    uint32_t row;
    uint32_t bit;
  };

  uint32_t free_rows() const;
  uint32_t free_cols() const;
  bool seeded_row(uint32_t row) const;
  bool seeded_col(uint32_t bit) const;
  bool promoted_row(uint32_t row) const;
  bool promoted_col(uint32_t bit) const;
  void promote_row(uint32_t row);
  void promote_col(uint32_t bit);
  void search();

  RaShape shape_;
  RepairWord seed_;
  RepairWord work_;  // seed plus promotions of this pass
  RepairWord word_;
  std::vector<Cell> store_;
  bool any_fail_ = false;
  bool dead_ = false;
  bool sealed_ = false;
  bool overflow_ = false;
  uint32_t store_peak_ = 0;
  uint32_t promotions_ = 0;
  RaVerdict verdict_ = RaVerdict::kNotRun;
};

}  // namespace cmb

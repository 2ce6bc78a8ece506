#include "cmb_ra_model.h"

#include <algorithm>
#include <set>
#include <sstream>
#include <utility>

namespace cmb {

// CELLS

bool RaCell::operator<(const RaCell& o) const {
  if (row != o.row) return row < o.row;
  if (col != o.col) return col < o.col;
  return bit < o.bit;
}

bool RaCell::operator==(const RaCell& o) const {
  return row == o.row && col == o.col && bit == o.bit;
}

const char* ra_verdict_name(RaVerdict v) {
  switch (v) {
    case RaVerdict::kClean: return "clean";
    case RaVerdict::kRepairable: return "repairable";
    case RaVerdict::kUnrepairable: return "unrepairable";
    default: return "not run";
  }
}

std::vector<RaCell> ra_cells_of(const std::vector<RaRead>& reads) {
  std::set<RaCell> cells;
  for (const auto& r : reads) {
    for (int b = 0; b < 144; b++) {
      if (r.bits.get(b)) cells.insert(RaCell{r.row, r.col, static_cast<uint32_t>(b)});
    }
  }
  return std::vector<RaCell>(cells.begin(), cells.end());
}

// EXHAUSTIVE CHECK

namespace {

struct SeedLines {
  std::set<uint32_t> rows;
  std::set<uint32_t> bits;
  uint32_t free_rows = 0;
  uint32_t free_cols = 0;
};

SeedLines seed_lines(uint32_t spare_rows, uint32_t spare_cols, const RepairWord& seed) {
  SeedLines s;
  for (uint32_t k = 0; k < spare_rows; k++) {
    if (seed.rows[k].en) s.rows.insert(seed.rows[k].addr);
  }
  for (uint32_t k = 0; k < spare_cols; k++) {
    if (seed.cols[k].en) s.bits.insert(seed.cols[k].bit);
  }
  uint32_t used_rows = 0;
  uint32_t used_cols = 0;
  for (uint32_t k = 0; k < spare_rows; k++) used_rows += seed.rows[k].en ? 1 : 0;
  for (uint32_t k = 0; k < spare_cols; k++) used_cols += seed.cols[k].en ? 1 : 0;
  s.free_rows = spare_rows - used_rows;
  s.free_cols = spare_cols - used_cols;
  return s;
}

bool on_seeded_line(const std::vector<RaCell>& cells, const SeedLines& s) {
  for (const auto& c : cells) {
    if (s.rows.count(c.row) || s.bits.count(c.bit)) return true;
  }
  return false;
}

// Distinct (row, bit) points, as the column mux column plays no part in a cover
std::vector<std::pair<uint32_t, uint32_t>> points_of(const std::vector<RaCell>& cells) {
  std::set<std::pair<uint32_t, uint32_t>> pts;
  for (const auto& c : cells) pts.insert({c.row, c.bit});
  return std::vector<std::pair<uint32_t, uint32_t>>(pts.begin(), pts.end());
}

// Next k-subset of n in lexicographic order, false after the last one
bool next_subset(std::vector<size_t>& idx, size_t n) {
  size_t k = idx.size();
  for (size_t i = k; i-- > 0;) {
    if (idx[i] < n - k + i) {
      idx[i]++;
      for (size_t j = i + 1; j < k; j++) idx[j] = idx[j - 1] + 1;
      return true;
    }
  }
  return false;
}

}  // namespace

RaExhaustive ra_exhaustive(const std::vector<RaCell>& cells, uint32_t spare_rows,
                           uint32_t spare_cols, const RepairWord& seed) {
  RaExhaustive result;
  result.word = seed;
  SeedLines s = seed_lines(spare_rows, spare_cols, seed);
  if (on_seeded_line(cells, s)) return result;

  auto pts = points_of(cells);
  std::vector<uint32_t> bits;
  for (const auto& p : pts) bits.push_back(p.second);
  std::sort(bits.begin(), bits.end());
  bits.erase(std::unique(bits.begin(), bits.end()), bits.end());

  // Every set of at most free_cols faulty bits, smallest sets first
  size_t max_k = std::min<size_t>(s.free_cols, bits.size());
  for (size_t k = 0; k <= max_k; k++) {
    std::vector<size_t> idx(k);
    for (size_t i = 0; i < k; i++) idx[i] = i;
    do {
      std::set<uint32_t> chosen;
      for (size_t i : idx) chosen.insert(bits[i]);
      std::set<uint32_t> rows;
      bool fits = true;
      for (const auto& p : pts) {
        if (chosen.count(p.second)) continue;
        rows.insert(p.first);
        if (rows.size() > s.free_rows) {
          fits = false;
          break;
        }
      }
      if (!fits) continue;

      // Cover found, place it on the free indices in order
      result.repairable = true;
      auto row_it = rows.begin();
      for (uint32_t r = 0; r < spare_rows && row_it != rows.end(); r++) {
        if (result.word.rows[r].en) continue;
        result.word.rows[r].en = true;
        result.word.rows[r].addr = *row_it++;
      }
      auto col_it = chosen.begin();
      for (uint32_t c = 0; c < spare_cols && col_it != chosen.end(); c++) {
        if (result.word.cols[c].en) continue;
        result.word.cols[c].en = true;
        result.word.cols[c].bit = *col_it++;
      }
      return result;
    } while (k > 0 && next_subset(idx, bits.size()));
  }
  return result;
}

bool ra_exhaustive_by_rows(const std::vector<RaCell>& cells, uint32_t spare_rows,
                           uint32_t spare_cols, const RepairWord& seed) {
  SeedLines s = seed_lines(spare_rows, spare_cols, seed);
  if (on_seeded_line(cells, s)) return false;

  auto pts = points_of(cells);
  std::vector<uint32_t> rows;
  for (const auto& p : pts) rows.push_back(p.first);
  std::sort(rows.begin(), rows.end());
  rows.erase(std::unique(rows.begin(), rows.end()), rows.end());

  size_t max_k = std::min<size_t>(s.free_rows, rows.size());
  for (size_t k = 0; k <= max_k; k++) {
    std::vector<size_t> idx(k);
    for (size_t i = 0; i < k; i++) idx[i] = i;
    do {
      std::set<uint32_t> chosen;
      for (size_t i : idx) chosen.insert(rows[i]);
      std::set<uint32_t> bits;
      for (const auto& p : pts) {
        if (!chosen.count(p.first)) bits.insert(p.second);
      }
      if (bits.size() <= s.free_cols) return true;
    } while (k > 0 && next_subset(idx, rows.size()));
  }
  return false;
}

std::string ra_word_problem(const std::vector<RaCell>& cells, uint32_t spare_rows,
                            uint32_t spare_cols, const RepairWord& seed,
                            const RepairWord& word) {
  std::ostringstream why;

  // Spares the instance lacks
  for (uint32_t k = spare_rows; k < 4; k++) {
    if (word.rows[k].en || word.rows[k].addr != 0) why << "row spare " << k << " not present; ";
  }
  for (uint32_t k = spare_cols; k < 2; k++) {
    if (word.cols[k].en || word.cols[k].bit != 0) why << "column spare " << k << " not present; ";
  }

  // Seeded entries kept
  for (uint32_t k = 0; k < spare_rows; k++) {
    if (seed.rows[k].en && !(word.rows[k].en && word.rows[k].addr == seed.rows[k].addr)) {
      why << "seeded row spare " << k << " changed; ";
    }
  }
  for (uint32_t k = 0; k < spare_cols; k++) {
    if (seed.cols[k].en && !(word.cols[k].en && word.cols[k].bit == seed.cols[k].bit)) {
      why << "seeded column spare " << k << " changed; ";
    }
  }

  // One spare per line
  std::set<uint32_t> rows;
  std::set<uint32_t> bits;
  for (uint32_t k = 0; k < spare_rows && k < 4; k++) {
    if (!word.rows[k].en) continue;
    if (!rows.insert(word.rows[k].addr).second) {
      why << "row 0x" << std::hex << word.rows[k].addr << std::dec << " repaired twice; ";
    }
  }
  for (uint32_t k = 0; k < spare_cols && k < 2; k++) {
    if (!word.cols[k].en) continue;
    if (!bits.insert(word.cols[k].bit).second) {
      why << "bit " << word.cols[k].bit << " repaired twice; ";
    }
  }

  // Cover
  uint32_t uncovered = 0;
  for (const auto& c : cells) {
    if (rows.count(c.row) || bits.count(c.bit)) continue;
    if (uncovered++ == 0) {
      why << "cell row 0x" << std::hex << c.row << std::dec << " col " << c.col << " bit "
          << c.bit << " not covered";
    }
  }
  if (uncovered > 1) why << " (" << uncovered << " cells uncovered)";
  return why.str();
}

// INSTANCE

uint32_t RaShape::search_bound() const {
  uint32_t e = store_cells();
  return 8 + 2 * e + e * (e + 1) / 2;
}

uint32_t RaShape::own_row(uint32_t row_addr) const {
  uint32_t bank = (row_addr >> 16) & ((1u << bank_w) - 1);
  uint32_t row = row_addr & ((1u << row_w) - 1);
  return (bank << 16) | row;
}

RepairWord RaShape::seeded(const RepairWord& seed) const {
  RepairWord w = seed;
  for (uint32_t k = spare_rows; k < 4; k++) w.rows[k] = RepairWord::Row{};
  for (uint32_t k = spare_cols; k < 2; k++) w.cols[k] = RepairWord::Col{};
  return w;
}

RaShape ra_shape_of(const InstShape& inst) {
  RaShape r;
  r.spare_rows = inst.spare_rows;
  r.spare_cols = inst.spare_cols;
  r.width = inst.width;
  r.bank_w = inst.bank_w();
  r.row_w = inst.row_w();
  return r;
}

// ALGORITHM MODEL

RaModel::RaModel(const RaShape& shape) : shape_(shape) {}

void RaModel::pass_start(const RepairWord& seed) {
  seed_ = shape_.seeded(seed);
  work_ = seed_;
  word_ = RepairWord{};
  store_.clear();
  any_fail_ = false;
  dead_ = false;
  sealed_ = false;
  overflow_ = false;
  store_peak_ = 0;
  promotions_ = 0;
  verdict_ = RaVerdict::kNotRun;
}

uint32_t RaModel::free_rows() const {
  uint32_t n = 0;
  for (uint32_t k = 0; k < shape_.spare_rows; k++) n += work_.rows[k].en ? 0 : 1;
  return n;
}

uint32_t RaModel::free_cols() const {
  uint32_t n = 0;
  for (uint32_t k = 0; k < shape_.spare_cols; k++) n += work_.cols[k].en ? 0 : 1;
  return n;
}

bool RaModel::seeded_row(uint32_t row) const {
  for (uint32_t k = 0; k < shape_.spare_rows; k++) {
    if (seed_.rows[k].en && shape_.own_row(seed_.rows[k].addr) == row) return true;
  }
  return false;
}

bool RaModel::seeded_col(uint32_t bit) const {
  for (uint32_t k = 0; k < shape_.spare_cols; k++) {
    if (seed_.cols[k].en && seed_.cols[k].bit == bit) return true;
  }
  return false;
}

bool RaModel::promoted_row(uint32_t row) const {
  for (uint32_t k = 0; k < shape_.spare_rows; k++) {
    if (work_.rows[k].en && !seed_.rows[k].en && work_.rows[k].addr == row) return true;
  }
  return false;
}

bool RaModel::promoted_col(uint32_t bit) const {
  for (uint32_t k = 0; k < shape_.spare_cols; k++) {
    if (work_.cols[k].en && !seed_.cols[k].en && work_.cols[k].bit == bit) return true;
  }
  return false;
}

void RaModel::promote_row(uint32_t row) {
  for (uint32_t k = 0; k < shape_.spare_rows; k++) {
    if (work_.rows[k].en) continue;
    work_.rows[k].en = true;
    work_.rows[k].addr = row;
    promotions_++;
    store_.erase(std::remove_if(store_.begin(), store_.end(),
                                [row](const Cell& c) { return c.row == row; }),
                 store_.end());
    return;
  }
  dead_ = true;
}

void RaModel::promote_col(uint32_t bit) {
  for (uint32_t k = 0; k < shape_.spare_cols; k++) {
    if (work_.cols[k].en) continue;
    work_.cols[k].en = true;
    work_.cols[k].bit = bit;
    promotions_++;
    store_.erase(std::remove_if(store_.begin(), store_.end(),
                                [bit](const Cell& c) { return c.bit == bit; }),
                 store_.end());
    return;
  }
  dead_ = true;
}

void RaModel::read(const RaRead& read) {
  if (sealed_) return;
  std::vector<uint32_t> bits;
  for (uint32_t b = 0; b < shape_.width && b < 144; b++) {
    if (read.bits.get(static_cast<int>(b))) bits.push_back(b);
  }
  if (bits.empty()) return;
  any_fail_ = true;
  if (dead_) return;

  // Seeded lines, promoted lines
  uint32_t a = shape_.own_row(read.row);
  if (seeded_row(a)) {
    dead_ = true;
    return;
  }
  for (uint32_t b : bits) {
    if (seeded_col(b)) {
      dead_ = true;
      return;
    }
  }
  if (promoted_row(a)) return;
  std::vector<uint32_t> left;
  for (uint32_t b : bits) {
    if (!promoted_col(b)) left.push_back(b);
  }
  if (left.empty()) return;

  // Too many bits for the free columns
  if (left.size() > free_cols()) {
    promote_row(a);
    return;
  }

  // Cell by cell, lowest bit first
  for (uint32_t b : left) {
    std::set<uint32_t> rows_in_col{a};
    for (const auto& c : store_) {
      if (c.bit == b) rows_in_col.insert(c.row);
    }
    if (rows_in_col.size() > free_rows()) {
      promote_col(b);
      if (dead_) return;
      continue;
    }
    std::set<uint32_t> cols_in_row{b};
    for (const auto& c : store_) {
      if (c.row == a) cols_in_row.insert(c.bit);
    }
    if (cols_in_row.size() > free_cols()) {
      promote_row(a);
      return;
    }
    bool held = false;
    for (const auto& c : store_) held |= c.row == a && c.bit == b;
    if (held) continue;
    if (store_.size() >= shape_.store_cells()) {
      overflow_ = true;
      dead_ = true;
      return;
    }
    store_.push_back({a, b});
    store_peak_ = std::max<uint32_t>(store_peak_, static_cast<uint32_t>(store_.size()));
  }
}

void RaModel::seal() {
  if (sealed_) return;
  sealed_ = true;
  if (!any_fail_) {
    verdict_ = RaVerdict::kClean;
    word_ = seed_;
  } else if (dead_) {
    verdict_ = RaVerdict::kUnrepairable;
    word_ = seed_;
  } else {
    search();
  }
}

void RaModel::search() {
  std::vector<uint32_t> cols;
  for (const auto& c : store_) cols.push_back(c.bit);
  std::sort(cols.begin(), cols.end());
  cols.erase(std::unique(cols.begin(), cols.end()), cols.end());
  uint32_t fr = free_rows();
  uint32_t fc = free_cols();

  // Sets by size, then lower column, then higher column
  size_t max_k = std::min<size_t>(fc, cols.size());
  for (size_t k = 0; k <= max_k; k++) {
    std::vector<size_t> idx(k);
    for (size_t i = 0; i < k; i++) idx[i] = i;
    do {
      std::set<uint32_t> chosen;
      for (size_t i : idx) chosen.insert(cols[i]);
      std::set<uint32_t> rows;
      for (const auto& c : store_) {
        if (!chosen.count(c.bit)) rows.insert(c.row);
      }
      if (rows.size() > fr) continue;
      for (uint32_t b : chosen) promote_col(b);
      for (uint32_t r : rows) promote_row(r);
      verdict_ = RaVerdict::kRepairable;
      word_ = work_;
      return;
    } while (k > 0 && next_subset(idx, cols.size()));
  }
  verdict_ = RaVerdict::kUnrepairable;
  word_ = seed_;
}

}  // namespace cmb

#include "cmb_mem_model.h"

#include <algorithm>
#include <cctype>
#include <fstream>
#include <sstream>
#include <stdexcept>
#include <unordered_map>

namespace cmb {

// BITS

int Bits::popcount() const {
  return __builtin_popcountll(w[0]) + __builtin_popcountll(w[1]) + __builtin_popcountll(w[2]);
}

Bits Bits::from_hex(const std::string& hex) {
  Bits r;
  int b = 0;
  for (auto it = hex.rbegin(); it != hex.rend(); ++it) {
    char c = static_cast<char>(std::tolower(static_cast<unsigned char>(*it)));
    if (c == '_') continue;
    int v;
    if (c >= '0' && c <= '9') v = c - '0';
    else if (c >= 'a' && c <= 'f') v = c - 'a' + 10;
    else throw std::invalid_argument("bad hex digit in " + hex);
    for (int k = 0; k < 4 && b < kMaxBits; k++, b++) r.set(b, (v >> k) & 1);
  }
  return r;
}

std::string Bits::hex(int width) const {
  std::string s;
  int digits = (width + 3) / 4;
  for (int d = digits - 1; d >= 0; d--) {
    int v = 0;
    for (int k = 0; k < 4; k++) {
      int b = d * 4 + k;
      if (b < width && get(b)) v |= 1 << k;
    }
    s.push_back("0123456789abcdef"[v]);
  }
  return s;
}

// CONFIGURATION PACKAGE READER

static uint32_t sv_number(const std::string& text) {
  std::string t;
  for (char c : text)
    if (!std::isspace(static_cast<unsigned char>(c)) && c != '_') t.push_back(c);
  auto tick = t.find('\'');
  if (tick == std::string::npos) return static_cast<uint32_t>(std::stoul(t, nullptr, 0));
  char base = static_cast<char>(std::tolower(static_cast<unsigned char>(t[tick + 1])));
  std::string digits = t.substr(tick + 2);
  int radix = base == 'h' ? 16 : base == 'b' ? 2 : base == 'o' ? 8 : 10;
  return static_cast<uint32_t>(std::stoul(digits, nullptr, radix));
}

static size_t skip_space(const std::string& text, size_t at) {
  while (at < text.size() && std::isspace(static_cast<unsigned char>(text[at]))) at++;
  return at;
}

static std::string trim(const std::string& text) {
  size_t end = text.size();
  while (end > 0 && std::isspace(static_cast<unsigned char>(text[end - 1]))) end--;
  const size_t begin = skip_space(text, 0);
  return begin < end ? text.substr(begin, end - begin) : std::string();
}

std::vector<InstShape> load_cfg_pkg(const std::string& path) {
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open " + path);
  std::string text, line;
  while (std::getline(in, line)) {
    auto c = line.find("//");
    if (c != std::string::npos) line.erase(c);
    text += line + "\n";
  }

  auto table = text.find("INST[NUM_INST]");
  if (table == std::string::npos) throw std::runtime_error("no INST table in " + path);
  auto rom = text.find("ROM[NUM_ROM]", table);
  std::string body = text.substr(table, rom == std::string::npos ? std::string::npos : rom - table);

  // Entries run from "'{ depth:" to the next closing brace
  std::vector<InstShape> shapes;
  for (size_t at = body.find("'{"); at != std::string::npos; at = body.find("'{", at + 1)) {
    size_t p = skip_space(body, at + 2);
    if (body.compare(p, 5, "depth") != 0) continue;
    p = skip_space(body, p + 5);
    if (p >= body.size() || body[p] != ':') continue;
    const size_t close = body.find('}', p);
    if (close == std::string::npos) break;
    const std::string fields = "depth:" + body.substr(p + 1, close - p - 1);
    at = close;

    InstShape s;
    for (int c = 0; c < 16; c++) s.col_map[c] = static_cast<uint8_t>(c);
    for (int b = 0; b < 144; b++) s.bit_map[b] = static_cast<uint8_t>(b);
    for (size_t from = 0; from < fields.size();) {
      size_t comma = fields.find(',', from);
      if (comma == std::string::npos) comma = fields.size();
      const std::string item = fields.substr(from, comma - from);
      from = comma + 1;
      const size_t colon = item.find(':');
      if (colon == std::string::npos) continue;
      const std::string key = trim(item.substr(0, colon));
      const std::string value = trim(item.substr(colon + 1));
      if (key == "col_map") {
        if (value.find("gray") != std::string::npos)
          for (int c = 0; c < 16; c++) s.col_map[c] = static_cast<uint8_t>(c ^ (c >> 1));
        else if (value.find("identity") == std::string::npos)
          throw std::runtime_error("unknown col_map " + value);
      } else if (key == "bit_map") {
        if (value.find("pair_swap") != std::string::npos) {
          for (int b = 0; b < 144; b++) s.bit_map[b] = static_cast<uint8_t>(b ^ 1);
        } else if (value.find("reverse") != std::string::npos) {
          auto open = value.find('(');
          uint32_t width = sv_number(value.substr(open + 1, value.find(')') - open - 1));
          for (uint32_t b = 0; b < 144; b++) s.bit_map[b] = static_cast<uint8_t>(b < width ? width - 1 - b : b);
        } else if (value.find("identity") == std::string::npos) {
          throw std::runtime_error("unknown bit_map " + value);
        }
      } else {
        uint32_t v = sv_number(value);
        if (key == "depth") s.depth = v;
        else if (key == "banks") s.banks = v;
        else if (key == "rows") s.rows = v;
        else if (key == "colmux") s.colmux = v;
        else if (key == "width") s.width = v;
        else if (key == "read_lat") s.read_lat = v;
        else if (key == "ecc") s.ecc = v != 0;
        else if (key == "byte_write") s.byte_write = v != 0;
        else if (key == "spare_rows") s.spare_rows = v;
        else if (key == "spare_cols") s.spare_cols = v;
        else if (key == "weight") s.weight = v;
        else throw std::runtime_error("unknown field " + key);
      }
    }
    shapes.push_back(s);
  }
  return shapes;
}

// REPAIR WORD

static constexpr int kRowAddrW = 18;
static constexpr int kRowEntryW = kRowAddrW + 1;
static constexpr int kColEntryW = 9;
static constexpr int kColBase = 4 * kRowEntryW;

RepairWord RepairWord::from_packed(const Bits& packed) {
  RepairWord r;
  for (int k = 0; k < 4; k++) {
    int base = k * kRowEntryW;
    r.rows[k].addr = static_cast<uint32_t>(packed.field(base, kRowAddrW));
    r.rows[k].en = packed.get(base + kRowAddrW);
  }
  for (int k = 0; k < 2; k++) {
    int base = kColBase + k * kColEntryW;
    r.cols[k].bit = static_cast<uint32_t>(packed.field(base, 8));
    r.cols[k].en = packed.get(base + 8);
  }
  return r;
}

Bits RepairWord::packed() const {
  Bits p;
  for (int k = 0; k < 4; k++) {
    int base = k * kRowEntryW;
    p.set_field(base, kRowAddrW, rows[k].addr);
    p.set(base + kRowAddrW, rows[k].en);
  }
  for (int k = 0; k < 2; k++) {
    int base = kColBase + k * kColEntryW;
    p.set_field(base, 8, cols[k].bit);
    p.set(base + 8, cols[k].en);
  }
  return p;
}

// Equal when the packed words are, so address bits above the field do not count
bool RepairWord::operator==(const RepairWord& o) const {
  constexpr uint32_t kRowAddrMask = (uint32_t(1) << kRowAddrW) - 1;
  for (int k = 0; k < 4; k++) {
    if (rows[k].en != o.rows[k].en || ((rows[k].addr ^ o.rows[k].addr) & kRowAddrMask) != 0) return false;
  }
  for (int k = 0; k < 2; k++) {
    if (cols[k].en != o.cols[k].en || ((cols[k].bit ^ o.cols[k].bit) & 0xFFu) != 0) return false;
  }
  return true;
}

// FAULTS

enum class Kind {
  kSaf,
  kTf,
  kSof,
  kRdf,
  kDrdf,
  kWdf,
  kDrf,
  kCfin,
  kCfid,
  kCfst,
  kAfNone,
  kAfAlias,
  kAfMulti,
  kAdof,
  kGarbage
};

enum Region : uint8_t { kMain = 0, kSpareRow = 1, kSpareCol = 2 };

struct Cell {
  uint8_t region = kMain;
  uint32_t index = 0;  // word, spare row entry (k * colmux + col) or word for a spare column
  uint32_t bit = 0;    // data bit, or spare column number
  uint64_t key() const { return (uint64_t(region) << 56) | (uint64_t(index) << 16) | bit; }
  bool operator==(const Cell& o) const { return key() == o.key(); }
};

struct Fault {
  Kind kind;
  std::string text;
  Cell aggressor;  // also the single cell
  Cell victim;
  int sense = 0;   // S value: state, written value or transition target
  int effect = 0;  // F value, 2 = invert
  uint64_t hold = 0;
  uint64_t last_write = 0;
  uint32_t addr_a = 0;
  uint32_t addr_b = 0;
};

// MODEL STATE

struct MemModel::Impl {
  InstShape shape;
  uint32_t width;
  uint32_t words;
  std::vector<Bits> main;
  std::vector<Bits> spare_row;
  std::vector<Bits> spare_col;  // per word, bit k is spare column k
  std::vector<Bits> shadow;     // intended contents for the check bits
  Bits sense;
  std::vector<Fault> faults;
  std::vector<uint8_t> word_faulty;                    // main word touched by a cell fault
  std::unordered_map<uint64_t, std::vector<int>> cell_faults;  // by victim or single cell
  std::unordered_map<uint64_t, std::vector<int>> aggressor_faults;
  std::vector<int> forcing;                            // SAF and CFst, applied after every access
  std::unordered_map<uint32_t, std::vector<int>> addr_faults;
  std::vector<int> adof;
  bool garbage = false;
  bool spare_faulty = false;
  bool have_prev = false;
  uint32_t prev_addr = 0;
  uint64_t rng = 0x2545F4914F6CDD1Dull;

  struct Transition {
    Cell cell;
    int to;
  };
  std::vector<Transition> transitions;

  uint64_t random() {
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng;
  }

  bool get(const Cell& c) const {
    switch (c.region) {
      case kMain: return main[c.index].get(static_cast<int>(c.bit));
      case kSpareRow: return spare_row[c.index].get(static_cast<int>(c.bit));
      default: return spare_col[c.index].get(static_cast<int>(c.bit));
    }
  }

  void put(const Cell& c, bool v) {
    switch (c.region) {
      case kMain: main[c.index].set(static_cast<int>(c.bit), v); break;
      case kSpareRow: spare_row[c.index].set(static_cast<int>(c.bit), v); break;
      default: spare_col[c.index].set(static_cast<int>(c.bit), v); break;
    }
  }

  const std::vector<int>* faults_of(const Cell& c) const {
    if (c.region == kMain && !word_faulty[c.index]) return nullptr;
    if (c.region != kMain && !spare_faulty) return nullptr;
    auto it = cell_faults.find(c.key());
    return it == cell_faults.end() ? nullptr : &it->second;
  }

  void write_cell(const Cell& c, bool v, uint64_t now) {
    bool old = get(c);
    bool next = v;
    if (const auto* list = faults_of(c)) {
      for (int i : *list) {
        Fault& f = faults[i];
        switch (f.kind) {
          case Kind::kSof: next = old; break;
          case Kind::kTf:
            if (old != v && int(v) == f.sense) next = old;
            break;
          case Kind::kWdf:
            if (old == v && int(v) == f.sense) next = !v;
            break;
          case Kind::kDrf: f.last_write = now; break;
          default: break;
        }
      }
    }
    put(c, next);
    if (next != old && !aggressor_faults.empty() && aggressor_faults.count(c.key()))
      transitions.push_back({c, next});
  }

  bool read_cell(const Cell& c, uint32_t data_bit, uint64_t now) {
    const auto* list = faults_of(c);
    if (!list) return get(c);
    bool value = get(c);
    for (int i : *list) {
      Fault& f = faults[i];
      switch (f.kind) {
        case Kind::kDrf:
          if (int(get(c)) == f.sense && now - f.last_write >= f.hold) put(c, f.effect);
          value = get(c);
          break;
        case Kind::kSof: return sense.get(static_cast<int>(data_bit));
        case Kind::kRdf:
          put(c, !get(c));
          value = get(c);
          break;
        case Kind::kDrdf:
          value = get(c);
          put(c, !value);
          break;
        default: break;
      }
    }
    return value;
  }

  void apply_coupling() {
    for (const auto& t : transitions) {
      for (int i : aggressor_faults[t.cell.key()]) {
        const Fault& f = faults[i];
        if (f.sense != t.to) continue;
        if (f.kind == Kind::kCfin) put(f.victim, !get(f.victim));
        else if (f.kind == Kind::kCfid) put(f.victim, f.effect);
      }
    }
    transitions.clear();
  }

  void apply_forcing() {
    for (int i : forcing) {
      const Fault& f = faults[i];
      if (f.kind == Kind::kSaf) put(f.aggressor, f.effect);
      else if (int(get(f.aggressor)) == f.sense) put(f.victim, f.effect);
    }
  }

  // Words of the main array selected by a port address
  int decode(uint32_t addr, uint32_t out[2]) {
    uint32_t a = addr;
    for (int i : adof) {
      const Fault& f = faults[i];
      uint32_t other = f.addr_a ^ (uint32_t(1) << f.addr_b);
      if (addr == f.addr_a && have_prev && prev_addr == other) a = other;
    }
    have_prev = true;
    prev_addr = addr;
    if (!shape.in_range(a)) return 0;
    int n = 1;
    out[0] = a;
    auto it = addr_faults.find(a);
    if (it != addr_faults.end()) {
      for (int i : it->second) {
        const Fault& f = faults[i];
        if (f.kind == Kind::kAfNone) n = 0;
        else if (f.kind == Kind::kAfAlias) out[0] = f.addr_b, n = 1;
        else if (f.kind == Kind::kAfMulti) out[1] = f.addr_b, n = 2;
      }
    }
    return n;
  }

  struct Route {
    int spare_row = -1;
    int col_of_bit[2] = {-1, -1};  // data bit of spare column k
    uint32_t col = 0;
  };

  Route route(uint32_t addr, const RepairWord& rep) const {
    Route r;
    uint32_t bank, row, col;
    shape.unpack(addr, bank, row, col);
    r.col = col;
    uint32_t row_addr = (bank << 16) | row;
    for (uint32_t k = 0; k < shape.spare_rows && k < 4; k++) {
      if (rep.rows[k].en && rep.rows[k].addr == row_addr && addr < (uint32_t(1) << shape.aw())) {
        r.spare_row = static_cast<int>(k);
        break;
      }
    }
    for (uint32_t k = 0; k < shape.spare_cols && k < 2; k++) {
      if (!rep.cols[k].en || rep.cols[k].bit >= width) continue;
      bool taken = k == 1 && r.col_of_bit[0] == static_cast<int>(rep.cols[k].bit);
      if (!taken) r.col_of_bit[k] = static_cast<int>(rep.cols[k].bit);
    }
    return r;
  }

  int spare_col_of(const Route& r, uint32_t b) const {
    if (r.col_of_bit[0] == static_cast<int>(b)) return 0;
    if (r.col_of_bit[1] == static_cast<int>(b)) return 1;
    return -1;
  }

  bool plain(uint32_t addr, const RepairWord& rep) const {
    if (addr >= words || word_faulty[addr] || garbage || !addr_faults.empty() || !adof.empty()) return false;
    for (uint32_t k = 0; k < shape.spare_rows && k < 4; k++)
      if (rep.rows[k].en) return false;
    for (uint32_t k = 0; k < shape.spare_cols && k < 2; k++)
      if (rep.cols[k].en) return false;
    return shape.in_range(addr);
  }

  // No fault acts on any cell that a repaired access reaches, so whole words can move
  bool clean(uint32_t addr, const Route& r, int targets) const {
    if (garbage || !addr_faults.empty() || !adof.empty() || targets != 1 || addr >= words) return false;
    if (r.spare_row < 0 && word_faulty[addr]) return false;
    return !spare_faulty || (r.spare_row < 0 && r.col_of_bit[0] < 0 && r.col_of_bit[1] < 0);
  }

  Bits& row_word(const Route& r, uint32_t addr) {
    return r.spare_row >= 0 ? spare_row[static_cast<uint32_t>(r.spare_row) * shape.colmux + r.col] : main[addr];
  }

  void write(uint32_t addr, const Bits& data, const Bits& mask, const RepairWord& rep, uint64_t now) {
    if (plain(addr, rep)) {
      main[addr] = (main[addr] & ~mask) | (data & mask);
      shadow[addr] = (shadow[addr] & ~mask) | (data & mask);
      if (!forcing.empty()) apply_forcing();
      return;
    }
    Route r = route(addr, rep);
    uint32_t targets[2];
    int n = decode(addr, targets);
    bool port_ok = addr < words;
    if (clean(addr, r, n)) {
      Bits columns;
      for (int k = 0; k < 2; k++) {
        if (r.col_of_bit[k] < 0) continue;
        columns.set(r.col_of_bit[k], true);
        if (mask.get(r.col_of_bit[k])) spare_col[addr].set(k, data.get(r.col_of_bit[k]));
      }
      const Bits rest = mask & ~columns;
      Bits& word = row_word(r, addr);
      word = (word & ~rest) | (data & rest);
      shadow[addr] = (shadow[addr] & ~mask) | (data & mask);
      apply_forcing();
      return;
    }
    for (uint32_t b = 0; b < width; b++) {
      if (!mask.get(static_cast<int>(b))) continue;
      bool v = data.get(static_cast<int>(b));
      int k = spare_col_of(r, b);
      if (k >= 0 && port_ok) {
        write_cell(Cell{kSpareCol, addr, static_cast<uint32_t>(k)}, v, now);
      } else if (r.spare_row >= 0) {
        write_cell(Cell{kSpareRow, static_cast<uint32_t>(r.spare_row) * shape.colmux + r.col, b}, v, now);
      } else {
        for (int t = 0; t < n; t++) write_cell(Cell{kMain, targets[t], b}, v, now);
      }
    }
    if (port_ok) shadow[addr] = (shadow[addr] & ~mask) | (data & mask);
    apply_coupling();
    apply_forcing();
  }

  Bits read_raw(uint32_t addr, const RepairWord& rep, uint64_t now) {
    if (plain(addr, rep)) {
      sense = main[addr];
      return sense;
    }
    Route r = route(addr, rep);
    uint32_t targets[2];
    int n = decode(addr, targets);
    bool port_ok = addr < words;
    if (clean(addr, r, n)) {
      sense = row_word(r, addr) & Bits::ones(static_cast<int>(width));
      for (int k = 0; k < 2; k++)
        if (r.col_of_bit[k] >= 0) sense.set(r.col_of_bit[k], spare_col[addr].get(k));
      apply_forcing();
      return sense;
    }
    Bits value;
    for (uint32_t b = 0; b < width; b++) {
      bool v = false;
      int k = spare_col_of(r, b);
      if (k >= 0 && port_ok) {
        v = read_cell(Cell{kSpareCol, addr, static_cast<uint32_t>(k)}, b, now);
      } else if (r.spare_row >= 0) {
        v = read_cell(Cell{kSpareRow, static_cast<uint32_t>(r.spare_row) * shape.colmux + r.col, b}, b, now);
      } else {
        for (int t = 0; t < n; t++) v |= read_cell(Cell{kMain, targets[t], b}, b, now);
      }
      value.set(static_cast<int>(b), v);
    }
    sense = value;
    if (garbage) {
      Bits g;
      for (int i = 0; i < 3; i++) g.w[i] = random();
      value = g & Bits::ones(static_cast<int>(width));
    }
    apply_forcing();
    return value;
  }

  // Word behind a port address, spare rows and columns applied
  Bits port_word(uint32_t addr, const RepairWord& rep) const {
    const Route r = route(addr, rep);
    Bits value = r.spare_row >= 0 ? spare_row[static_cast<uint32_t>(r.spare_row) * shape.colmux + r.col] : main[addr];
    for (int k = 0; k < 2; k++)
      if (r.col_of_bit[k] >= 0) value.set(r.col_of_bit[k], spare_col[addr].get(k));
    return value & Bits::ones(static_cast<int>(width));
  }

  void set_port_word(uint32_t addr, const Bits& data, const RepairWord& rep) {
    const Route r = route(addr, rep);
    Bits columns;
    for (int k = 0; k < 2; k++) {
      if (r.col_of_bit[k] < 0) continue;
      columns.set(r.col_of_bit[k], true);
      spare_col[addr].set(k, data.get(r.col_of_bit[k]));
    }
    Bits& target = r.spare_row >= 0 ? spare_row[static_cast<uint32_t>(r.spare_row) * shape.colmux + r.col] : main[addr];
    target = (target & columns) | (data & ~columns);
  }

  // SEC-DED over the data bits: Hamming positions skip powers of two, plus overall parity
  Bits correct(const Bits& raw, const Bits& intended) const {
    Bits diff = (raw ^ intended) & Bits::ones(static_cast<int>(width));
    if (!diff.any()) return raw;
    uint32_t syndrome = 0;
    uint32_t position = 0;
    std::vector<uint32_t> pos_of(width);
    for (uint32_t b = 0; b < width; b++) {
      do position++;
      while ((position & (position - 1)) == 0);
      pos_of[b] = position;
      if (diff.get(static_cast<int>(b))) syndrome ^= position;
    }
    bool parity = diff.popcount() & 1;
    if (!parity) return raw;  // double error, detected, not corrected
    Bits fixed = raw;
    for (uint32_t b = 0; b < width; b++)
      if (pos_of[b] == syndrome) fixed.flip(static_cast<int>(b));
    return fixed;
  }
};

// MODEL

MemModel::MemModel(const InstShape& shape) : impl_(new Impl), shape_(shape) {
  Impl& m = *impl_;
  m.shape = shape;
  m.width = std::min<uint32_t>(shape.width, 144);
  m.words = uint32_t(1) << shape.aw();
  m.main.assign(m.words, Bits());
  m.shadow.assign(m.words, Bits());
  m.spare_row.assign(std::max<uint32_t>(shape.spare_rows, 1) * shape.colmux, Bits());
  m.spare_col.assign(m.words, Bits());
  m.word_faulty.assign(m.words, 0);
  pipe_.assign(std::max<uint32_t>(shape.read_lat, 1), {false, Bits()});
}

MemModel::~MemModel() { delete impl_; }

MemModel::MemModel(const MemModel& o)
    : impl_(new Impl(*o.impl_)),
      shape_(o.shape_),
      repair_(o.repair_),
      idle_rdata_(o.idle_rdata_),
      pipe_(o.pipe_),
      pipe_at_(o.pipe_at_),
      rdata_(o.rdata_),
      rdata_valid_(o.rdata_valid_),
      now_(o.now_),
      reads_(o.reads_),
      writes_(o.writes_),
      garbage_(o.garbage_) {}

MemModel& MemModel::operator=(const MemModel& o) {
  if (this != &o) {
    MemModel copy(o);
    std::swap(impl_, copy.impl_);
    shape_ = o.shape_;
    repair_ = o.repair_;
    idle_rdata_ = o.idle_rdata_;
    pipe_ = o.pipe_;
    pipe_at_ = o.pipe_at_;
    rdata_ = o.rdata_;
    rdata_valid_ = o.rdata_valid_;
    now_ = o.now_;
    reads_ = o.reads_;
    writes_ = o.writes_;
    garbage_ = o.garbage_;
  }
  return *this;
}

void MemModel::fill_random(uint64_t seed) {
  Impl& m = *impl_;
  uint64_t x = seed ? seed : 1;
  auto next = [&x]() {
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    return x;
  };
  Bits ones = Bits::ones(static_cast<int>(m.width));
  auto fill = [&](Bits& word, const Bits& keep) {
    for (int i = 0; i < 3; i++) word.w[i] = next();
    word = word & keep;
  };
  for (auto& word : m.main) fill(word, ones);
  for (auto& word : m.spare_row) fill(word, ones);
  for (auto& word : m.spare_col) fill(word, Bits::ones(2));
  for (uint32_t a = 0; a < m.words; a++) m.shadow[a] = m.port_word(a, repair_);
  m.apply_forcing();
}

void MemModel::set_word(uint32_t addr, const Bits& data) {
  Impl& m = *impl_;
  if (addr >= m.words) return;
  const Bits value = data & Bits::ones(static_cast<int>(m.width));
  m.set_port_word(addr, value, repair_);
  m.shadow[addr] = value;
  m.apply_forcing();
}

Bits MemModel::word(uint32_t addr) const {
  if (addr >= impl_->words) return Bits();
  return impl_->port_word(addr, repair_);
}

Bits MemModel::corrected_word(uint32_t addr) const {
  const Bits raw = word(addr);
  if (!shape_.ecc || addr >= impl_->words) return raw;
  return impl_->correct(raw, impl_->shadow[addr]);
}

static uint32_t parse_number(const std::string& token) {
  if (token.empty()) throw std::invalid_argument("missing number");
  size_t used = 0;
  unsigned long v = std::stoul(token, &used, 0);
  if (used != token.size()) throw std::invalid_argument("bad number " + token);
  return static_cast<uint32_t>(v);
}

static Cell parse_cell(const std::string& token, const InstShape& s, const std::string& text) {
  Cell c;
  uint32_t width = std::min<uint32_t>(s.width, 144);
  auto bad = [&](const std::string& why) { return std::invalid_argument(why + " in fault '" + text + "'"); };
  if (token.empty()) throw bad("missing cell");
  if (token[0] == 'R') {
    auto dot = token.find('.');
    auto colon = token.find(':');
    if (dot == std::string::npos || colon == std::string::npos) throw bad("bad spare row cell");
    uint32_t k = parse_number(token.substr(1, dot - 1));
    uint32_t col = parse_number(token.substr(dot + 1, colon - dot - 1));
    uint32_t bit = parse_number(token.substr(colon + 1));
    if (k >= s.spare_rows || col >= s.colmux || bit >= width) throw bad("spare row cell outside the instance");
    c.region = kSpareRow;
    c.index = k * s.colmux + col;
    c.bit = bit;
  } else if (token[0] == 'C') {
    auto at = token.find('@');
    if (at == std::string::npos) throw bad("bad spare column cell");
    uint32_t k = parse_number(token.substr(1, at - 1));
    uint32_t addr = parse_number(token.substr(at + 1));
    if (k >= s.spare_cols || !s.in_range(addr)) throw bad("spare column cell outside the instance");
    c.region = kSpareCol;
    c.index = addr;
    c.bit = k;
  } else {
    auto colon = token.find(':');
    if (colon == std::string::npos) throw bad("bad cell");
    uint32_t addr = parse_number(token.substr(0, colon));
    uint32_t bit = parse_number(token.substr(colon + 1));
    if (!s.in_range(addr) || bit >= width) throw bad("cell outside the instance");
    c.region = kMain;
    c.index = addr;
    c.bit = bit;
  }
  return c;
}

void MemModel::add_fault(const std::string& notation) {
  Impl& m = *impl_;
  std::istringstream in(notation);
  std::vector<std::string> tokens;
  for (std::string t; in >> t;) tokens.push_back(t);
  auto bad = [&](const std::string& why) { return std::invalid_argument(why + " in fault '" + notation + "'"); };
  if (tokens.empty()) throw bad("empty fault");

  Fault f;
  f.text = notation;
  auto address = [&](const std::string& token) {
    uint32_t a = parse_number(token);
    if (!shape_.in_range(a)) throw bad("address outside the instance");
    return a;
  };

  if (tokens[0] == "GARBAGE") {
    if (tokens.size() != 1) throw bad("extra tokens");
    f.kind = Kind::kGarbage;
    m.garbage = true;
  } else if (tokens[0] == "AF") {
    if (tokens.size() < 3) throw bad("missing address");
    f.addr_a = address(tokens[2]);
    if (tokens[1] == "none" && tokens.size() == 3) {
      f.kind = Kind::kAfNone;
    } else if ((tokens[1] == "alias" || tokens[1] == "multi") && tokens.size() == 4) {
      f.kind = tokens[1] == "alias" ? Kind::kAfAlias : Kind::kAfMulti;
      f.addr_b = address(tokens[3]);
      if (f.addr_b == f.addr_a) throw bad("same address twice");
    } else {
      throw bad("unknown address decoder fault");
    }
  } else if (tokens[0] == "ADOF") {
    if (tokens.size() != 3) throw bad("ADOF needs address and bit");
    f.kind = Kind::kAdof;
    f.addr_a = address(tokens[1]);
    f.addr_b = parse_number(tokens[2]);
    if (f.addr_b >= shape_.aw()) throw bad("address bit outside the instance");
  } else {
    const std::string& sf = tokens[0];
    if (sf.size() < 5 || sf.front() != '<' || sf.back() != '>' || sf.find('/') == std::string::npos)
      throw bad("expected <S/F>");
    std::string s = sf.substr(1, sf.find('/') - 1);
    std::string e = sf.substr(sf.find('/') + 1, sf.size() - sf.find('/') - 2);
    std::vector<std::string> cells;
    for (size_t i = 1; i < tokens.size(); i++) {
      if (tokens[i].rfind("T=", 0) == 0) f.hold = std::stoull(tokens[i].substr(2), nullptr, 0);
      else cells.push_back(tokens[i]);
    }
    if (cells.empty() || cells.size() > 2) throw bad("one or two cells expected");
    f.aggressor = parse_cell(cells[0], shape_, notation);
    if (cells.size() == 1) {
      f.victim = f.aggressor;
      std::string key = s + "/" + e;
      if (key == "x/0" || key == "x/1") f.kind = Kind::kSaf, f.effect = e == "1";
      else if (key == "^/0") f.kind = Kind::kTf, f.sense = 1;
      else if (key == "v/1") f.kind = Kind::kTf, f.sense = 0;
      else if (key == "x/L") f.kind = Kind::kSof;
      else if (key == "r/~") f.kind = Kind::kRdf;
      else if (key == "rr/~") f.kind = Kind::kDrdf;
      else if (key == "00/1") f.kind = Kind::kWdf, f.sense = 0;
      else if (key == "11/0") f.kind = Kind::kWdf, f.sense = 1;
      else if (key == "1T/0" || key == "0T/1") {
        f.kind = Kind::kDrf;
        f.sense = s[0] == '1';
        f.effect = e == "1";
        if (f.hold == 0) throw bad("retention fault needs T=cycles");
      } else {
        throw bad("unknown single-cell fault");
      }
    } else {
      f.victim = parse_cell(cells[1], shape_, notation);
      if (f.victim == f.aggressor) throw bad("aggressor and victim are one cell");
      if ((s == "^" || s == "v") && e == "~") f.kind = Kind::kCfin;
      else if ((s == "^" || s == "v") && (e == "0" || e == "1")) f.kind = Kind::kCfid;
      else if ((s == "0" || s == "1") && (e == "0" || e == "1")) f.kind = Kind::kCfst;
      else throw bad("unknown coupling fault");
      f.sense = (s == "^" || s == "1");
      f.effect = e == "1";
    }
  }

  int index = static_cast<int>(m.faults.size());
  m.faults.push_back(f);
  auto mark = [&](const Cell& c) {
    if (c.region == kMain) m.word_faulty[c.index] = 1;
    else m.spare_faulty = true;
  };
  switch (f.kind) {
    case Kind::kSaf:
      m.forcing.push_back(index);
      mark(f.aggressor);
      break;
    case Kind::kCfst:
      m.forcing.push_back(index);
      mark(f.victim);
      mark(f.aggressor);
      break;
    case Kind::kCfin:
    case Kind::kCfid:
      m.aggressor_faults[f.aggressor.key()].push_back(index);
      mark(f.victim);
      mark(f.aggressor);
      break;
    case Kind::kAfNone:
    case Kind::kAfAlias:
    case Kind::kAfMulti:
      m.addr_faults[f.addr_a].push_back(index);
      break;
    case Kind::kAdof:
      m.adof.push_back(index);
      break;
    case Kind::kGarbage:
      break;
    default:
      m.cell_faults[f.aggressor.key()].push_back(index);
      mark(f.aggressor);
      break;
  }
  if (f.kind == Kind::kDrf) m.faults.back().last_write = now_;
  m.apply_forcing();
}

void MemModel::clear_faults() {
  Impl& m = *impl_;
  m.faults.clear();
  m.cell_faults.clear();
  m.aggressor_faults.clear();
  m.forcing.clear();
  m.addr_faults.clear();
  m.adof.clear();
  m.garbage = false;
  m.spare_faulty = false;
  std::fill(m.word_faulty.begin(), m.word_faulty.end(), 0);
}

std::vector<std::string> MemModel::faults() const {
  std::vector<std::string> out;
  for (const auto& f : impl_->faults) out.push_back(f.text);
  return out;
}

Bits MemModel::read(uint32_t addr, bool bypass) {
  Impl& m = *impl_;
  Bits raw = m.read_raw(addr, repair_, now_);
  now_++;
  reads_++;
  if (shape_.ecc && !bypass && addr < m.words) return m.correct(raw, m.shadow[addr]);
  return raw;
}

void MemModel::write(uint32_t addr, const Bits& data, const Bits& mask) {
  Impl& m = *impl_;
  Bits ones = Bits::ones(static_cast<int>(m.width));
  m.write(addr, data & ones, mask & ones, repair_, now_);
  now_++;
  writes_++;
}

void MemModel::idle(uint64_t cycles) { now_ += cycles; }

void MemModel::edge(bool ce, bool we, uint32_t addr, const Bits& wdata, const Bits& wmask,
                    bool ecc_bypass, const RepairWord& rep) {
  repair_ = rep;
  bool valid = false;
  Bits data;
  if (ce && we) {
    write(addr, wdata, wmask);
  } else if (ce) {
    data = read(addr, ecc_bypass);
    valid = true;
  } else {
    idle(1);
  }

  // Ring of read_lat slots, the slot read here was written read_lat - 1 edges ago
  pipe_[pipe_at_] = {valid, data};
  pipe_at_ = (pipe_at_ + 1) % pipe_.size();
  const auto& out = pipe_[pipe_at_];
  rdata_valid_ = out.first;
  if (out.first) {
    rdata_ = out.second;
  } else if (idle_rdata_ == IdleRdata::kGarbage) {
    for (int i = 0; i < 3; i++) {
      garbage_ ^= garbage_ << 13;
      garbage_ ^= garbage_ >> 7;
      garbage_ ^= garbage_ << 17;
      rdata_.w[i] = garbage_;
    }
    rdata_ = rdata_ & Bits::ones(static_cast<int>(std::min<uint32_t>(shape_.width, 144)));
  }
}

bool MemModel::peek(uint32_t addr, uint32_t bit) const {
  if (addr >= impl_->words || bit >= impl_->width) return false;
  return impl_->main[addr].get(static_cast<int>(bit));
}

}  // namespace cmb

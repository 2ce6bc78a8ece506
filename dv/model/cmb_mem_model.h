#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace cmb {

// DATA WORD
// Up to 144 data bits, bit 0 in w[0] bit 0.
struct Bits {
  static constexpr int kMaxBits = 192;
  std::array<uint64_t, 3> w{};

  bool get(int b) const { return (w[b >> 6] >> (b & 63)) & 1u; }
  void set(int b, bool v) {
    if (v) w[b >> 6] |= uint64_t(1) << (b & 63);
    else w[b >> 6] &= ~(uint64_t(1) << (b & 63));
  }
  void flip(int b) { w[b >> 6] ^= uint64_t(1) << (b & 63); }
  bool any() const { return (w[0] | w[1] | w[2]) != 0; }
  uint64_t field(int lsb, int width) const {  // width 1 to 64
    const int word = lsb >> 6;
    const int shift = lsb & 63;
    uint64_t value = w[word] >> shift;
    if (shift != 0 && shift + width > 64 && word < 2) value |= w[word + 1] << (64 - shift);
    return width >= 64 ? value : value & ((uint64_t(1) << width) - 1);
  }
  void set_field(int lsb, int width, uint64_t value) {  // width 1 to 64
    for (int done = 0; done < width;) {
      const int position = lsb + done;
      const int shift = position & 63;
      const int chunk = std::min(64 - shift, width - done);
      const uint64_t mask = chunk >= 64 ? ~uint64_t(0) : ((uint64_t(1) << chunk) - 1);
      const uint64_t bits = (value >> done) & mask;
      w[position >> 6] = (w[position >> 6] & ~(mask << shift)) | (bits << shift);
      done += chunk;
    }
  }
  int popcount() const;
  Bits operator^(const Bits& o) const { return {{w[0] ^ o.w[0], w[1] ^ o.w[1], w[2] ^ o.w[2]}}; }
  Bits operator&(const Bits& o) const { return {{w[0] & o.w[0], w[1] & o.w[1], w[2] & o.w[2]}}; }
  Bits operator|(const Bits& o) const { return {{w[0] | o.w[0], w[1] | o.w[1], w[2] | o.w[2]}}; }
  Bits operator~() const { return {{~w[0], ~w[1], ~w[2]}}; }
  bool operator==(const Bits& o) const { return w == o.w; }
  bool operator!=(const Bits& o) const { return w != o.w; }

  static Bits ones(int width) {  // bits 0..width-1 set
    Bits r;
    for (int i = 0; i < 3; i++) {
      const int low = i * 64;
      if (width >= low + 64) r.w[i] = ~uint64_t(0);
      else if (width > low) r.w[i] = (uint64_t(1) << (width - low)) - 1;
    }
    return r;
  }
  static Bits from_hex(const std::string& hex);  // most significant digit first
  std::string hex(int width) const;
};

// INSTANCE SHAPE
// Same fields as cmb_pkg::inst_cfg_t.
struct InstShape {
  uint32_t depth = 0;  // banks * rows * colmux
  uint32_t banks = 1;
  uint32_t rows = 1;
  uint32_t colmux = 1;
  uint32_t width = 1;
  uint32_t read_lat = 1;
  bool ecc = false;
  bool byte_write = false;
  uint32_t spare_rows = 0;
  uint32_t spare_cols = 0;
  uint32_t weight = 0;
  std::array<uint8_t, 16> col_map{};   // logical column to physical column
  std::array<uint8_t, 144> bit_map{};  // logical bit to physical bit

  // Field widths of the packed memory address {bank, row, col}
  static uint32_t clog2(uint32_t value) { return value <= 1 ? 0 : 32 - __builtin_clz(value - 1); }
  uint32_t bank_w() const { return clog2(banks); }
  uint32_t row_w() const { return clog2(rows); }
  uint32_t col_w() const { return clog2(colmux); }
  uint32_t aw() const { return bank_w() + row_w() + col_w(); }
  uint32_t pack(uint32_t bank, uint32_t row, uint32_t col) const {
    return (bank << (row_w() + col_w())) | (row << col_w()) | col;
  }
  void unpack(uint32_t addr, uint32_t& bank, uint32_t& row, uint32_t& col) const {
    const uint32_t cw = col_w();
    const uint32_t rw = row_w();
    col = addr & ((uint32_t(1) << cw) - 1);
    row = (addr >> cw) & ((uint32_t(1) << rw) - 1);
    bank = (addr >> (rw + cw)) & ((uint32_t(1) << bank_w()) - 1);
  }
  bool in_range(uint32_t addr) const {  // row field below rows
    if (addr >= (uint32_t(1) << aw())) return false;
    uint32_t bank, row, col;
    unpack(addr, bank, row, col);
    return bank < banks && row < rows && col < colmux;
  }
};

// Instance tables of a build, read from a cmb_cfg_pkg.sv file
// (the INST table with its helper functions for the scramble maps).
std::vector<InstShape> load_cfg_pkg(const std::string& path);

// REPAIR WORD
// Decoded cmb_pkg::repair_word_t. Spare row address is {bank[1:0], row[15:0]}.
struct RepairWord {
  struct Row {
    bool en = false;
    uint32_t addr = 0;
  };
  struct Col {
    bool en = false;
    uint32_t bit = 0;
  };
  std::array<Row, 4> rows{};
  std::array<Col, 2> cols{};

  static RepairWord from_packed(const Bits& packed);  // REPAIR_W (94) bits
  Bits packed() const;
  bool operator==(const RepairWord& o) const;
};

// FAULT NOTATION
// One fault per string, in the (S, F) notation of the thesis "Microprogrammed RAM
// BIST" (section 2.2): S sensitizes, F is the effect. With two cells the first one
// is the aggressor and S applies to it, F to the victim.
//
//   <S/F> CELL [CELL] [T=cycles]
//
//   CELL   a:b      word a (packed {bank,row,col} port address), logical data bit b
//          R k.c:b  spare row k, column c, bit b
//          C k@a    spare column k at word a
//   numbers decimal or 0x hex
//
//   S   x any operation, ^ up write (0 to 1), v down write (1 to 0), r read,
//       rr two reads in a row, 00 / 11 non-transition write, 0T / 1T state held
//       T cycles without a write, 0 / 1 aggressor state
//   F   0, 1, ~ (inverted), L (last value of the bit's sense amplifier)
//
//   single cell                          two cells (aggressor, victim)
//   <x/0> <x/1>      SAF0, SAF1          <^/~> <v/~>      CFin
//   <^/0> <v/1>      TF up, TF down      <^/0> <^/1>      CFid
//   <x/L>            SOF                 <v/0> <v/1>      CFid
//   <r/~>            RDF                 <0/0> <0/1>      CFst
//   <rr/~>           DRDF                <1/0> <1/1>      CFst
//   <00/1> <11/0>    WDF
//   <1T/0> <0T/1>    DRF, needs T=cycles
//
// Address decoder faults act on whole words:
//   AF none a       address a selects no word (writes lost, reads return 0)
//   AF alias a b    address a selects word b instead of its own
//   AF multi a b    address a selects its own word and word b (reads OR both)
//   ADOF a i        an access to a right after an access to a ^ (1 << i) is
//                   performed on a ^ (1 << i)
//   GARBAGE         every read returns pseudo-random data
//
// Faults never act on spare cells unless a CELL names a spare. Write effects of
// coupling are applied after the whole word is written, so an aggressor and
// victim in one word still interact.
// MEMORY MODEL
class MemModel {
 public:
  explicit MemModel(const InstShape& shape);
  ~MemModel();
  MemModel(const MemModel&);
  MemModel& operator=(const MemModel&);

  const InstShape& shape() const { return shape_; }

  // Throws std::invalid_argument on a malformed string or a cell outside the instance.
  void add_fault(const std::string& notation);
  void clear_faults();
  std::vector<std::string> faults() const;

  // Contents at construction are all zero, or pseudo-random for a nonzero seed.
  // Check bits of an ECC instance match the data that the port reaches through
  // the repair in place.
  void fill_random(uint64_t seed);

  // BACKDOOR
  // No access is counted, the clock stands still and no fault is sensitized.
  // The word is the one that the port reaches through the repair in place, and
  // decoder faults are ignored. set_word stores fresh check bits, and stuck cells
  // keep their value.
  void set_word(uint32_t addr, const Bits& data);
  Bits word(uint32_t addr) const;            // stored data bits, no correction
  Bits corrected_word(uint32_t addr) const;  // as a read with the ECC bypass off returns it

  // Value on i_mem_rdata in a cycle without valid read data.
  enum class IdleRdata { kHold, kGarbage };
  void set_idle_rdata(IdleRdata mode) { idle_rdata_ = mode; }

  // CYCLE LEVEL
  // Call once per rising edge of i_clk with the port values presented in the cycle
  // that ends at this edge. A read presented in cycle c is valid during cycle
  // c + read_lat, so after the edge of cycle c, rdata() gives the value to drive on
  // i_mem_rdata during the next cycle (kGarbage by default when no read is due).
  // Bits of wdata/wmask at or above width are ignored.
  void edge(bool ce, bool we, uint32_t addr, const Bits& wdata, const Bits& wmask,
            bool ecc_bypass, const RepairWord& rep);
  Bits rdata() const { return rdata_; }
  bool rdata_valid() const { return rdata_valid_; }

  // TRANSACTION LEVEL
  // One access or idle cycle each advances the model clock by one.
  Bits read(uint32_t addr, bool bypass);
  void write(uint32_t addr, const Bits& data, const Bits& mask);
  void idle(uint64_t cycles);
  void set_repair(const RepairWord& rep) { repair_ = rep; }
  const RepairWord& repair() const { return repair_; }

  // Debug peek at the stored bit without side effects (main array only)
  bool peek(uint32_t addr, uint32_t bit) const;
  uint64_t cycle() const { return now_; }
  uint64_t reads() const { return reads_; }
  uint64_t writes() const { return writes_; }

 private:
  struct Impl;
  Impl* impl_;
  InstShape shape_;
  RepairWord repair_;
  IdleRdata idle_rdata_ = IdleRdata::kGarbage;
  std::vector<std::pair<bool, Bits>> pipe_;  // read results in flight, one slot per cycle of latency
  size_t pipe_at_ = 0;
  Bits rdata_;
  bool rdata_valid_ = false;
  uint64_t now_ = 0;
  uint64_t reads_ = 0;
  uint64_t writes_ = 0;
  uint64_t garbage_ = 0x9E3779B97F4A7C15ull;
};

}  // namespace cmb

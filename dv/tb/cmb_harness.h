#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "cmb_mem_model.h"

class Vcmb_tb_top;
class VerilatedContext;

namespace cmb {

class Harness;

using DataWord = Bits;

enum class Master { kTap, kApb };

// REGISTER ACCESS RESULT
struct RegResult {
  uint32_t rdata = 0;
  bool done = false;        // a response was received
  bool error = false;       // PSLVERR, or error bit of the REGACC response
  bool met_reset = false;   // TAP only
  bool core_reset = false;  // TAP only
  bool pending = false;     // TAP only, still pending after the last poll
  bool timeout = false;     // no response within the BFM limit
  uint64_t raw = 0;         // TAP only, the 44-bit capture
  bool ok() const { return done && !error && !met_reset && !core_reset && !timeout; }
};

// RUN REQUEST AND RESULT
struct RunSpec {
  uint32_t mode = 0;               // MODE register value
  uint32_t inst_sel = 0xFFFFFFFF;  // masked to the build's instances
  uint32_t step_budget = 0x00100000;
  uint32_t toggle_budget = 0xFFFF;
  uint64_t timeout_cycles = 20000000;  // i_clk cycles after START
  int64_t byte_mask = -1;              // BYTE_MASK, written when not negative
};

struct RunResult {
  bool timeout = false;        // o_done never rose
  bool start_refused = false;  // START write returned an error
  uint32_t status = 0;         // STATUS register after done
  uint32_t err_code = 0;       // STATUS[11:8]
  uint32_t run_cycles = 0;     // RUN_CYCLES register
  uint32_t steps = 0;          // STEPS register
  uint32_t inst_fail = 0;      // INST_FAIL register
  uint64_t wall_cycles = 0;    // i_clk cycles from START acknowledge to o_done
  std::vector<uint32_t> fail_count;  // FAIL_COUNT[i] for every instance of the build
  bool aborted() const { return (status >> 5) & 1; }
};

// TRANSPARENT RUN WORDS OF ONE INSTANCE
struct TransWords {
  std::array<uint32_t, 5> pred{};  // SIG_PRED lanes 0 to 4
  std::array<uint32_t, 5> test{};  // SIG_TEST lanes 0 to 4
  uint32_t tstate = 0;    // TSTATE
  bool error = false;     // any read refused
  bool content_lost() const { return tstate & 1; }
};

// MEMORY PORT SEEN AT ONE I_CLK EDGE
struct MemPort {
  bool ce = false;
  bool we = false;
  uint32_t addr = 0;
  DataWord wdata{};
  DataWord wmask{};
  bool ecc_bypass = false;
  bool test_mode = false;
  RepairWord repair{};
};

// FUNCTIONAL PORT DRIVE OF ONE INSTANCE
struct FnDrive {
  bool ce = false;
  bool we = false;
  uint32_t addr = 0;
  DataWord wdata{};
  DataWord wmask{};
};

// TAP BFM
// The host drives TMS and TDI on the falling edge of TCK and samples TDO on the
// rising edge. Every scan starts and ends in Run-Test/Idle. TCK runs free, so
// the BFM idles in Run-Test/Idle (or stays in Test-Logic-Reset after tlr()).
class TapBfm {
 public:
  explicit TapBfm(Harness& harness) : harness_(harness) {}

  // Blocking operations, the harness keeps every other BFM running meanwhile
  void reset_tms();                 // five TMS=1 then Run-Test/Idle
  void tlr();                       // go to Test-Logic-Reset and stay there
  uint32_t ir_scan(uint32_t ir);    // returns the captured IR
  uint64_t dr_scan(uint64_t value, int bits);  // up to 64 bits, LSB first
  void idle(int tck_cycles);        // Run-Test/Idle
  uint32_t idcode();                // IR IDCODE then a 32-bit scan

  // REGACC protocol: launch, at least min_idle TCK in Run-Test/Idle, capture,
  // poll with valid=0 while pending (at most max_polls times)
  RegResult reg_access(bool write, uint32_t addr, uint32_t wdata);
  uint64_t launch(bool write, uint32_t addr, uint32_t wdata);  // raw 44-bit capture
  // Launch split in two: shift and park in Pause-DR, later Update-DR
  uint64_t launch_parked(bool write, uint32_t addr, uint32_t wdata);
  void unpark();
  uint64_t poll();                                             // raw 44-bit capture
  static RegResult decode(uint64_t response);
  static bool pending(uint64_t response) { return (response >> 36) & 1; }
  static bool done(uint64_t response) { return (response >> 32) & 1; }

  int min_idle = 8;
  int max_polls = 64;
  bool trace = false;
  uint32_t current_ir() const { return ir_; }
  void forget_ir() { ir_ = 0xFF; }  // after a TAP reset of any kind

  // Bit-level queue, one entry per TCK cycle
  struct Bit {
    bool tms;
    bool tdi;
    bool sample;
  };
  void push(bool tms, bool tdi, bool sample = false) { queue_.push_back({tms, tdi, sample}); }
  bool idle_queue() const { return queue_.empty() && !sample_due_; }
  void wait_queue();

  // Called by the harness on TCK edges
  void on_fall(bool& tms, bool& tdi);
  void on_rise(bool tdo);

  // Direct TCK control for remote_bitbang, the free-running TCK stops
  bool external_tck = false;

 private:
  Harness& harness_;
  std::deque<Bit> queue_;
  std::vector<bool> captured_;
  bool sample_due_ = false;
  bool sample_this_ = false;
  bool hold_tms_ = false;
  uint32_t ir_ = 0xFF;
  uint64_t shift(uint64_t value, int bits, bool ir);
};

// APB4 BFM
// One transfer at a time: setup, access, wait for PREADY. Transfers can be
// posted without waiting, so APB traffic can run while a TAP scan blocks.
class ApbBfm {
 public:
  explicit ApbBfm(Harness& harness) : harness_(harness) {}

  struct Transfer {
    bool write = false;
    uint32_t addr = 0;  // word address, the BFM drives PADDR = addr * 4
    uint32_t wdata = 0;
    uint32_t pstrb = 0xF;
    uint32_t pprot = 0;
    // Filled in when done
    bool done = false;
    uint32_t rdata = 0;
    bool slverr = false;
    bool timeout = false;
    uint64_t setup_cycle = 0;  // i_clk cycle of the setup phase
    uint64_t end_cycle = 0;    // i_clk cycle in which PREADY was sampled high
    uint32_t waits = 0;        // access cycles with PREADY low
  };

  RegResult access(bool write, uint32_t addr, uint32_t wdata, uint32_t pstrb = 0xF);
  size_t post(const Transfer& transfer);  // returns an index into results()
  bool idle() const { return queue_.empty() && !active_; }
  void flush();  // drops queued and active transfers, pins idle
  void wait_idle();
  std::vector<Transfer>& results() { return results_; }
  void clear_results() { results_.clear(); }

  uint32_t idle_between = 0;      // idle i_clk cycles between transfers
  uint64_t max_wait = 100000;     // i_clk cycles of PREADY low before giving up

  // Called by the harness once per i_clk rising edge
  struct Pins {
    bool psel, penable, pwrite;
    uint32_t paddr, pwdata, pstrb, pprot;
  };
  void on_edge(bool pready, uint32_t prdata, bool pslverr, uint64_t cycle);
  Pins pins() const { return pins_; }

 private:
  Harness& harness_;
  std::deque<size_t> queue_;
  std::vector<Transfer> results_;
  bool active_ = false;
  bool access_phase_ = false;
  size_t current_ = 0;
  uint32_t gap_ = 0;
  Pins pins_{};
  void drive(const Transfer& transfer, bool access);
};

// FUSE MACRO BFM
// Word read: the word at o_fuse_addr is driven in the cycle in which
// o_fuse_sense is high for the sense_cycles-th time in a row at one address, and
// a seeded random value in every other cycle. Bit program: a pulse of exactly
// pulse_cycles at a stable address and bit blows the bit, counts towards a weak
// bit, or leaves a stuck bit at 0. Every breach of the port rules is counted in
// violations. A strobe or pulse that a core reset cuts short blows nothing and
// is not a breach.
class FuseBfm {
 public:
  static constexpr int kWords = 256;
  static constexpr int kBits = 39;
  using BitRef = std::pair<uint32_t, uint32_t>;  // word, bit

  uint32_t sense_cycles = 8;  // FUSE_SENSE reset value, 0 acts as 1
  uint32_t pulse_cycles = 450;  // FUSE_PULSE reset value, 0 acts as 1
  std::array<uint64_t, kWords> array{};  // bit i of word w programmed when 1

  // FAULTS
  std::map<BitRef, uint32_t> weak;  // full pulses a bit needs
  std::set<BitRef> stuck;  // bits that never blow
  std::map<BitRef, uint32_t> stray;  // a full pulse on the key also blows this bit of the word
  struct ReadError {
    uint64_t flip = 0;  // XOR on the data read
    uint32_t reads = 0;  // full strobes still affected
  };
  std::map<uint32_t, ReadError> read_errors;

  // COUNTS
  uint64_t pulses = 0;  // full pulses
  uint64_t blown_bits = 0;
  uint64_t redundant_pulses = 0;  // full pulses on a bit that was already set
  uint64_t cut_pulses = 0;
  uint64_t cut_senses = 0;
  uint64_t sense_reads = 0;  // full strobes
  uint64_t violations = 0;
  std::vector<std::string> violation_log;  // the first few, with their cycle
  bool log_reads = false;
  std::vector<std::pair<uint64_t, uint32_t>> read_log;  // cycle and word of each full strobe

  void clear();  // array, faults and counts
  void on_edge(uint32_t addr, bool sense, bool pgm, uint32_t bit, bool reset_pin, uint64_t random,
               uint64_t cycle);
  uint64_t rdata(uint32_t addr, bool sense) const;  // drive value for the cycle after the edge

 private:
  uint32_t sense_addr_ = 0;
  uint32_t sense_count_ = 0;
  uint32_t pgm_addr_ = 0;
  uint32_t pgm_bit_ = 0;
  uint32_t pgm_count_ = 0;
  bool sense_prev_ = false;
  bool pgm_prev_ = false;
  uint32_t reset_history_ = 0;  // bit k: a reset pin was low k edges ago
  uint64_t random_ = 0;
  void violation(uint64_t cycle, const std::string& what);
  void pulse_done();
};

// ROM SHAPE
struct RomShape {
  uint32_t depth = 0;
  uint32_t width = 0;
  uint32_t read_lat = 1;
};

// ROM FAULT
// Acts on every read of one ROM model. A flip inverts bit `bit` of the word at
// `addr`, a stuck bit holds `bit` of every word, an alias makes `addr` read the
// word at `target`, and high bits drive noise on the data bits at or above the width.
struct RomFault {
  enum Kind { kFlip, kStuck0, kStuck1, kAlias, kHighBits };
  Kind kind = kFlip;
  uint32_t addr = 0;
  uint32_t bit = 0;
  uint32_t target = 0;
};

// HARNESS
// i_clk has a 2222 ps period and TCK a 20000 ps period, stepped on a common
// picosecond time line, so the two clocks drift against each other. Calls
// return right after an i_clk rising edge, so pins set by the caller (resets,
// functional ports) change between edges.
class Harness {
 public:
  explicit Harness(uint64_t seed, int argc = 0, char** argv = nullptr);
  ~Harness();

  // CLOCKS
  void clock(uint64_t cycles = 1);  // i_clk cycles, TCK runs alongside
  bool run_until(const std::function<bool()>& predicate, uint64_t max_cycles);
  void advance_ps(uint64_t delta);  // i_clk only, used while TCK is external
  uint64_t cycle() const { return cycle_; }
  uint64_t time_ps() const { return time_ps_; }
  uint64_t tck_cycle() const { return tck_cycle_; }
  uint32_t clk_period_ps = 2222;
  uint32_t tck_period_ps = 20000;

  // TCK keeps its level while held, and the TAP BFM shifts nothing. On release
  // the next TCK edge comes half a period later.
  void hold_tck(bool hold);

  // RESETS
  void reset_all();  // all three resets low together, released, TAP in Run-Test/Idle, power-on load over
  void wait_repair_load();  // polls STATUS until the power-on repair load has ended
  void set_rst_n(bool level);
  void set_por_n(bool level);
  void set_trst_n(bool level);
  bool rst_n() const;
  bool por_n() const;
  bool trst_n() const;

  // BFMS AND MEMORIES
  TapBfm& tap() { return tap_; }
  ApbBfm& apb() { return apb_; }
  FuseBfm& fuse() { return fuse_; }
  MemModel& mem(int i) { return *mems_.at(i); }

  // REGISTER ACCESS through the selected master
  Master master = Master::kApb;
  RegResult reg(bool write, uint32_t addr, uint32_t wdata = 0);
  RegResult reg(Master via, bool write, uint32_t addr, uint32_t wdata = 0);
  uint32_t reg_read(uint32_t addr, bool* error = nullptr);
  bool reg_write(uint32_t addr, uint32_t data);  // returns true on error

  // PROGRAM AND RUN
  bool load_ucode(const std::vector<uint64_t>& program, uint32_t first = 0);  // true on any error
  bool start(const RunSpec& spec);   // writes the set-up registers and CTRL.START, no wait
  RunResult wait_done(uint64_t timeout_cycles, uint64_t start_cycle);
  RunResult run(const RunSpec& spec);
  RunResult run(uint32_t mode, uint32_t inst_sel, uint32_t step_budget = 0x00100000,
                uint64_t timeout_cycles = 20000000);
  RunResult collect();  // reads the result registers of the last run

  // FAIL LOG
  // Words 0 to words - 1 of log record r, later words left 0. Any refused read sets error.
  std::array<uint32_t, 8> read_log_record(Master via, uint32_t record, uint32_t words = 8,
                                          bool* error = nullptr);
  RegResult resume(Master via);  // CTRL.RESUME

  // TRANSPARENT RUNS
  TransWords read_trans_words(Master via, int inst);
  TransWords read_trans_words(int inst) { return read_trans_words(master, inst); }
  RegResult clear_content_lost(Master via, int inst);  // writes 1 to TSTATE[inst] bit 0
  uint32_t start_err();                                // START_ERR

  // MEMORY CONTENT
  // Words of a behavioral memory by packed address (2^aw of them, 0 out of
  // range), set or read without an access, so the port sees nothing.
  using Content = std::vector<DataWord>;
  Content content(int inst) const;
  Content corrected_content(int inst) const;  // as reads with the ECC bypass off return it
  void load_content(int inst, const Content& words);
  void fill_content(int inst, uint64_t seed);

  // CONFIGURATION of the compiled build
  int num_inst() const { return static_cast<int>(shapes_.size()); }
  const InstShape& shape(int i) const { return shapes_.at(i); }
  int num_rom() const { return static_cast<int>(roms_.size()); }
  const RomShape& rom_shape(int i) const { return roms_.at(i); }
  int fabric_lat() const { return fabric_lat_; }
  bool has_repair() const { return options_ & 1; }
  bool has_diag() const { return options_ & 2; }
  bool has_rom() const { return options_ & 4; }
  bool has_apb() const { return options_ & 8; }
  bool has_transparent() const { return options_ & 16; }
  uint32_t trans_gap() const;  // G, the largest read latency plus one
  uint32_t all_inst_mask() const;

  // PINS
  bool busy() const;
  bool done() const;
  bool fail() const;
  bool irq() const;
  bool repair_valid() const;
  bool test_mode(int i) const;
  const MemPort& mem_port(int i) const { return ports_.at(i); }  // seen at the last edge
  FnDrive& fn(int i) { return fn_.at(i); }                        // applied from the next edge
  DataWord fn_rdata(int i) const;
  Vcmb_tb_top& dut() { return *dut_; }

  // HOOKS
  // Called once per i_clk rising edge, after the memories have seen the edge
  void add_monitor(std::function<void(Harness&)> monitor) { monitors_.push_back(std::move(monitor)); }

  // REMOTE_BITBANG SERVER
  // Listens on 127.0.0.1 (port 0 picks a free one), returns the port.
  int bitbang_listen(int port = 0);
  // Serves one client until it quits, closes, or a limit is reached. Each
  // TCK half period advances the simulation by tck_period_ps / 2.
  // The optional client_alive check lets a dead client end the wait early.
  bool bitbang_serve(double wall_seconds, uint64_t max_cycles,
                     const std::function<bool()>& client_alive = nullptr);

  uint64_t random64();
  uint64_t assertion_errors() const;  // SVA and $error count so far
  uint32_t rom_word(int rom, uint32_t addr) const;  // contents of the ROM models, bits 31:0
  DataWord rom_data(int rom, uint32_t addr) const;  // fault-free contents, full width
  DataWord rom_read(int rom, uint32_t addr) const;  // contents as read, faults applied
  std::vector<std::vector<RomFault>> rom_faults;     // per ROM
  uint64_t seed() const { return seed_; }

  // DATA BITS ABOVE THE WIDTH
  // Value driven in every cycle on the bits of i_mem_rdata and i_rom_rdata at
  // or above each instance's or ROM's width. Random bits come from a generator
  // of their own, so the other seeded streams stay as they are.
  enum class HighBits { kZero, kRandom, kOnes };
  HighBits high_bits = HighBits::kZero;

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcmb_tb_top> dut_;
  TapBfm tap_{*this};
  ApbBfm apb_{*this};
  FuseBfm fuse_;
  std::vector<std::unique_ptr<MemModel>> mems_;
  std::vector<InstShape> shapes_;
  std::vector<RomShape> roms_;
  std::vector<std::deque<std::pair<bool, uint32_t>>> rom_pipes_;
  std::vector<std::pair<bool, uint32_t>> rom_reads_;  // ROM ports seen at the last edge
  std::vector<MemPort> ports_;
  std::vector<FnDrive> fn_;
  std::vector<std::function<void(Harness&)>> monitors_;
  int fabric_lat_ = 1;
  uint32_t options_ = 0;
  uint64_t seed_;
  uint64_t rng_;
  uint64_t high_rng_;
  uint64_t cycle_ = 0;
  uint64_t tck_cycle_ = 0;
  uint64_t time_ps_ = 0;
  uint64_t next_clk_ps_ = 0;
  uint64_t next_tck_ps_ = 0;
  bool clk_high_ = false;
  bool tck_high_ = false;
  bool tck_held_ = false;
  int listen_fd_ = -1;

  void step();  // advances to the next clock edge of either clock
  void clk_rise();
  void clk_fall();
  void tck_rise();
  void tck_fall();
  void read_config();
  void drive_inputs();
  DataWord high_noise(uint32_t width);
  void sample_ports();
};

}  // namespace cmb

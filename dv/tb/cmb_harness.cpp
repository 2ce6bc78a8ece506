#include "cmb_harness.h"

#include <arpa/inet.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <poll.h>
#include <sys/socket.h>
#include <unistd.h>

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <limits>
#include <stdexcept>
#include <type_traits>

#include "Vcmb_tb_top.h"
#include "Vcmb_tb_top__Dpi.h"
#include "svdpi.h"
#include "verilated.h"

namespace cmb {

namespace {

constexpr uint64_t kAssertionLimit = 1000;  // per harness, then the case ends

// REGISTER ADDRESSES
constexpr uint32_t kRegCtrl = 0x002;
constexpr uint32_t kRegMode = 0x003;
constexpr uint32_t kRegStatus = 0x004;
constexpr uint32_t kRegInstSel = 0x005;
constexpr uint32_t kRegToggleBudget = 0x006;
constexpr uint32_t kRegStepBudget = 0x007;
constexpr uint32_t kRegRunCycles = 0x008;
constexpr uint32_t kRegInstFail = 0x009;
constexpr uint32_t kRegUcodeAddr = 0x00A;
constexpr uint32_t kRegUcodeLo = 0x00B;
constexpr uint32_t kRegUcodeHi = 0x00C;
constexpr uint32_t kRegSteps = 0x011;
constexpr uint32_t kRegFailCount = 0x020;
constexpr uint32_t kRegLogRecords = 0x100;
constexpr uint32_t kRegByteMask = 0x013;
constexpr uint32_t kRegStartErr = 0x014;
constexpr uint32_t kRegTransBase = 0x200;
constexpr uint32_t kTransWords = 16;
constexpr uint32_t kTransSigTest = 8;
constexpr uint32_t kTransState = 15;
constexpr uint32_t kLogRecordWords = 8;
constexpr uint32_t kCtrlResume = 1u << 2;
constexpr uint32_t kStatusFuseBusy = 18;

constexpr int kAddrW = 16;
constexpr int kDataW = 144;
constexpr int kRepairW = 94;
constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();

uint64_t mask_of(int width) { return width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1); }

// PORT FIELD ACCESS
// Top-level ports are plain integers up to 64 bits and VlWide beyond, and the
// width depends on the build, so every access goes through these helpers.
template <typename T>
typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get_field(const T& signal,
                                                                             int lsb, int width) {
  return (static_cast<uint64_t>(signal) >> lsb) & mask_of(width);
}

template <std::size_t W>
uint64_t get_field(const VlWide<W>& signal, int lsb, int width) {
  const int first = lsb / 32;
  int have = 32 - lsb % 32;
  uint64_t value = static_cast<uint64_t>(signal[first]) >> (lsb % 32);
  for (int k = first + 1; have < width && k < static_cast<int>(W); ++k, have += 32) {
    value |= static_cast<uint64_t>(signal[k]) << have;
  }
  return value & mask_of(width);
}

template <typename T>
typename std::enable_if<std::is_integral<T>::value>::type set_field(T& signal, int lsb, int width,
                                                                   uint64_t value) {
  const uint64_t mask = mask_of(width) << lsb;
  uint64_t current = static_cast<uint64_t>(signal);
  current = (current & ~mask) | ((value << lsb) & mask);
  signal = static_cast<T>(current);
}

template <std::size_t W>
void set_field(VlWide<W>& signal, int lsb, int width, uint64_t value) {
  for (int done = 0; done < width;) {
    const int position = lsb + done;
    const int shift = position % 32;
    const int chunk = std::min(32 - shift, width - done);
    const uint32_t mask = static_cast<uint32_t>(mask_of(chunk) << shift);
    const uint32_t bits = static_cast<uint32_t>(((value >> done) & mask_of(chunk)) << shift);
    signal[position / 32] = (signal[position / 32] & ~mask) | bits;
    done += chunk;
  }
}

template <typename T>
Bits get_bits(const T& signal, int lsb, int width) {
  Bits bits;
  for (int b = 0; b < width; b += 64) {
    const int chunk = std::min(64, width - b);
    bits.w[b / 64] = get_field(signal, lsb + b, chunk);
  }
  return bits;
}

template <typename T>
void set_bits(T& signal, int lsb, int width, const Bits& bits) {
  for (int b = 0; b < width; b += 64) {
    const int chunk = std::min(64, width - b);
    set_field(signal, lsb + b, chunk, bits.w[b / 64]);
  }
}

// Wide ports move 32-bit words at a time, because these run for every
// instance in every cycle
template <std::size_t W>
Bits get_bits(const VlWide<W>& signal, int lsb, int width) {
  Bits bits;
  const int first = lsb / 32;
  const int shift = lsb % 32;
  for (int k = 0; 32 * k < width; ++k) {
    const int at = first + k;
    uint64_t word = static_cast<uint64_t>(signal[at]) >> shift;
    if (shift != 0 && at + 1 < static_cast<int>(W)) {
      word |= static_cast<uint64_t>(signal[at + 1]) << (32 - shift);
    }
    bits.w[k / 2] |= (word & 0xFFFFFFFFull) << (32 * (k % 2));
  }
  return bits & Bits::ones(width);
}

template <std::size_t W>
void set_bits(VlWide<W>& signal, int lsb, int width, const Bits& bits) {
  const int end = lsb + width;
  for (int at = lsb / 32; 32 * at < end; ++at) {
    const int low = std::max(32 * at, lsb);
    const int high = std::min(32 * at + 32, end);
    const int shift = low - 32 * at;
    const uint32_t mask = static_cast<uint32_t>(mask_of(high - low) << shift);
    const uint32_t value = static_cast<uint32_t>(bits.field(low - lsb, high - low) << shift);
    signal[at] = (signal[at] & ~mask) | value;
  }
}

uint64_t splitmix(uint64_t& state) {
  uint64_t z = (state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

}  // namespace

// TAP BFM

void TapBfm::on_fall(bool& tms, bool& tdi) {
  if (queue_.empty()) {
    tms = hold_tms_;
    tdi = false;
    sample_due_ = false;
    return;
  }
  const Bit bit = queue_.front();
  queue_.pop_front();
  tms = bit.tms;
  tdi = bit.tdi;
  sample_due_ = true;
  sample_this_ = bit.sample;
}

void TapBfm::on_rise(bool tdo) {
  if (sample_due_ && sample_this_) captured_.push_back(tdo);
  sample_due_ = false;
}

void TapBfm::wait_queue() {
  if (!harness_.run_until([this] { return idle_queue(); }, 100000000ull)) {
    throw std::runtime_error("TAP queue stuck");
  }
}

void TapBfm::reset_tms() {
  for (int i = 0; i < 5; ++i) push(true, false);
  push(false, false);
  hold_tms_ = false;
  wait_queue();
  ir_ = 0x1;
}

void TapBfm::tlr() {
  for (int i = 0; i < 5; ++i) push(true, false);
  hold_tms_ = true;
  wait_queue();
  ir_ = 0x1;
}

void TapBfm::idle(int tck_cycles) {
  for (int i = 0; i < tck_cycles; ++i) push(false, false);
  wait_queue();
}

uint64_t TapBfm::shift(uint64_t value, int bits, bool ir) {
  captured_.clear();
  push(true, false);
  if (ir) push(true, false);
  push(false, false);
  push(false, false);
  for (int i = 0; i < bits; ++i) push(i == bits - 1, (value >> i) & 1u, true);
  push(true, false);
  push(false, false);
  hold_tms_ = false;
  wait_queue();
  uint64_t result = 0;
  for (size_t i = 0; i < captured_.size() && i < 64; ++i) {
    if (captured_[i]) result |= uint64_t(1) << i;
  }
  if (trace) {
    std::printf("  tap %s scan %d bits in %011llx out %011llx\n", ir ? "ir" : "dr", bits,
                static_cast<unsigned long long>(value), static_cast<unsigned long long>(result));
  }
  return result;
}

uint32_t TapBfm::ir_scan(uint32_t ir) {
  const uint32_t captured = static_cast<uint32_t>(shift(ir, 4, true));
  ir_ = ir & 0xF;
  return captured;
}

uint64_t TapBfm::dr_scan(uint64_t value, int bits) { return shift(value, bits, false); }

uint32_t TapBfm::idcode() {
  ir_scan(0x1);
  return static_cast<uint32_t>(dr_scan(0, 32));
}

uint64_t TapBfm::launch(bool write, uint32_t addr, uint32_t wdata) {
  if (ir_ != 0x8) ir_scan(0x8);
  const uint64_t command = (uint64_t(1) << 43) | (uint64_t(write) << 42) |
                           (uint64_t(addr & 0x3FF) << 32) | wdata;
  return dr_scan(command, 44);
}

uint64_t TapBfm::launch_parked(bool write, uint32_t addr, uint32_t wdata) {
  if (ir_ != 0x8) ir_scan(0x8);
  const uint64_t command = (uint64_t(1) << 43) | (uint64_t(write) << 42) |
                           (uint64_t(addr & 0x3FF) << 32) | wdata;
  captured_.clear();
  push(true, false);
  push(false, false);
  push(false, false);
  for (int i = 0; i < 44; ++i) push(i == 43, (command >> i) & 1u, true);
  push(false, false);
  hold_tms_ = false;
  wait_queue();
  uint64_t result = 0;
  for (size_t i = 0; i < captured_.size() && i < 64; ++i) {
    if (captured_[i]) result |= uint64_t(1) << i;
  }
  return result;
}

void TapBfm::unpark() {
  push(true, false);
  push(true, false);
  push(false, false);
  wait_queue();
}

uint64_t TapBfm::poll() {
  if (ir_ != 0x8) ir_scan(0x8);
  return dr_scan(0, 44);
}

RegResult TapBfm::decode(uint64_t response) {
  RegResult result;
  result.rdata = static_cast<uint32_t>(response);
  result.done = (response >> 32) & 1u;
  result.error = (response >> 33) & 1u;
  result.core_reset = (response >> 34) & 1u;
  result.met_reset = (response >> 35) & 1u;
  result.pending = (response >> 36) & 1u;
  result.raw = response;
  return result;
}

RegResult TapBfm::reg_access(bool write, uint32_t addr, uint32_t wdata) {
  launch(write, addr, wdata);
  idle(min_idle);
  uint64_t response = poll();
  for (int i = 0; i < max_polls && pending(response); ++i) {
    idle(min_idle);
    response = poll();
  }
  RegResult result = decode(response);
  result.timeout = result.pending;
  return result;
}

// APB BFM

void ApbBfm::drive(const Transfer& transfer, bool access) {
  pins_.psel = true;
  pins_.penable = access;
  pins_.pwrite = transfer.write;
  pins_.paddr = (transfer.addr << 2) & 0xFFF;
  pins_.pwdata = transfer.wdata;
  pins_.pstrb = transfer.pstrb;
  pins_.pprot = transfer.pprot;
}

void ApbBfm::flush() {
  queue_.clear();
  active_ = false;
  pins_.psel = false;
  pins_.penable = false;
}

size_t ApbBfm::post(const Transfer& transfer) {
  results_.push_back(transfer);
  results_.back().done = false;
  queue_.push_back(results_.size() - 1);
  return results_.size() - 1;
}

void ApbBfm::wait_idle() {
  if (!harness_.run_until([this] { return idle(); }, 100000000ull)) {
    throw std::runtime_error("APB queue stuck");
  }
}

RegResult ApbBfm::access(bool write, uint32_t addr, uint32_t wdata, uint32_t pstrb) {
  Transfer transfer;
  transfer.write = write;
  transfer.addr = addr;
  transfer.wdata = wdata;
  transfer.pstrb = pstrb;
  const size_t index = post(transfer);
  harness_.run_until([this, index] { return results_[index].done; }, 100000000ull);
  RegResult result;
  result.rdata = results_[index].rdata;
  result.error = results_[index].slverr;
  result.timeout = results_[index].timeout;
  result.done = results_[index].done && !result.timeout;
  return result;
}

void ApbBfm::on_edge(bool pready, uint32_t prdata, bool pslverr, uint64_t cycle) {
  if (active_) {
    Transfer& transfer = results_[current_];
    if (!access_phase_) {
      access_phase_ = true;
      drive(transfer, true);
      return;
    }
    if (pready) {
      transfer.done = true;
      transfer.rdata = prdata;
      transfer.slverr = pslverr;
      transfer.end_cycle = cycle;
      active_ = false;
      gap_ = idle_between;
    } else {
      ++transfer.waits;
      if (transfer.waits > max_wait) {
        transfer.done = true;
        transfer.timeout = true;
        transfer.end_cycle = cycle;
        active_ = false;
        gap_ = idle_between;
      }
      if (active_) return;
    }
  }

  if (gap_ > 0 || queue_.empty()) {
    if (gap_ > 0) --gap_;
    pins_.psel = false;
    pins_.penable = false;
    return;
  }
  current_ = queue_.front();
  queue_.pop_front();
  active_ = true;
  access_phase_ = false;
  results_[current_].setup_cycle = cycle + 1;
  drive(results_[current_], false);
}

// FUSE MACRO BFM

void FuseBfm::clear() {
  array.fill(0);
  weak.clear();
  stuck.clear();
  stray.clear();
  read_errors.clear();
  pulses = 0;
  blown_bits = 0;
  redundant_pulses = 0;
  cut_pulses = 0;
  cut_senses = 0;
  sense_reads = 0;
  violations = 0;
  violation_log.clear();
  read_log.clear();
}

void FuseBfm::violation(uint64_t cycle, const std::string& what) {
  ++violations;
  if (violation_log.size() < 20) {
    violation_log.push_back("cycle " + std::to_string(cycle) + ": " + what);
  }
}

void FuseBfm::pulse_done() {
  ++pulses;
  const BitRef target{pgm_addr_, pgm_bit_};
  const uint64_t mask = uint64_t(1) << pgm_bit_;
  if (array[pgm_addr_] & mask) {
    ++redundant_pulses;
  } else if (stuck.count(target) == 0) {
    auto weak_bit = weak.find(target);
    if (weak_bit != weak.end() && weak_bit->second > 1) {
      --weak_bit->second;
    } else {
      if (weak_bit != weak.end()) weak.erase(weak_bit);
      array[pgm_addr_] |= mask;
      ++blown_bits;
    }
  }
  const auto side = stray.find(target);
  if (side != stray.end() && !((array[pgm_addr_] >> side->second) & 1u)) {
    array[pgm_addr_] |= uint64_t(1) << side->second;
    ++blown_bits;
  }
}

void FuseBfm::on_edge(uint32_t addr, bool sense, bool pgm, uint32_t bit, bool reset_pin,
                      uint64_t random, uint64_t cycle) {
  random_ = random;
  reset_history_ = ((reset_history_ << 1) | (reset_pin ? 1u : 0u)) & 0xF;
  // The outputs are gated with the reset pins, so a strobe or pulse in progress
  // drops in the cycle in which a pin falls, seen at that edge or the next
  const bool cut = (reset_history_ & 0x3u) != 0;
  const uint32_t sense_width = std::max<uint32_t>(sense_cycles, 1);
  const uint32_t pulse_width = std::max<uint32_t>(pulse_cycles, 1);

  // Port rules
  if ((sense || pgm) && (reset_history_ & 0xE)) {
    violation(cycle, "sense or program pulse in core reset");
  }
  if (sense && pgm) violation(cycle, "sense and program together");
  if ((sense && !sense_prev_ && pgm_prev_) || (pgm && !pgm_prev_ && sense_prev_)) {
    violation(cycle, "no low cycle between operations");
  }

  // Sense
  if (sense) {
    if (sense_prev_) {
      if (addr != sense_addr_) violation(cycle, "address changed during sense");
      sense_addr_ = addr;
      ++sense_count_;
    } else {
      sense_addr_ = addr;
      sense_count_ = 1;
    }
    if (sense_count_ == sense_width && sense_addr_ < kWords) {
      ++sense_reads;
      if (log_reads) read_log.emplace_back(cycle, sense_addr_);
      auto error = read_errors.find(sense_addr_);
      if (error != read_errors.end() && error->second.reads > 0) --error->second.reads;
    }
  } else if (sense_prev_ && sense_count_ != sense_width) {
    if (cut) ++cut_senses;
    else violation(cycle, "sense strobe of " + std::to_string(sense_count_) + " cycles");
  }

  // Program
  if (pgm) {
    if (bit >= static_cast<uint32_t>(kBits)) violation(cycle, "program bit " + std::to_string(bit));
    if (pgm_prev_) {
      if (addr != pgm_addr_ || bit != pgm_bit_) {
        violation(cycle, "address or bit changed during pulse");
      }
      pgm_addr_ = addr;
      pgm_bit_ = bit;
      ++pgm_count_;
    } else {
      pgm_addr_ = addr;
      pgm_bit_ = bit;
      pgm_count_ = 1;
    }
  } else if (pgm_prev_) {
    const bool legal = pgm_addr_ < kWords && pgm_bit_ < static_cast<uint32_t>(kBits);
    if (pgm_count_ == pulse_width && legal) {
      pulse_done();
    } else if (cut && pgm_count_ < pulse_width) {
      ++cut_pulses;
    } else {
      violation(cycle, "program pulse of " + std::to_string(pgm_count_) + " cycles");
    }
  }

  sense_prev_ = sense;
  pgm_prev_ = pgm;
}

uint64_t FuseBfm::rdata(uint32_t addr, bool sense) const {
  const uint64_t word_mask = (uint64_t(1) << kBits) - 1;
  const uint32_t sense_width = std::max<uint32_t>(sense_cycles, 1);
  const uint32_t nth = (sense_prev_ && addr == sense_addr_) ? sense_count_ + 1 : 1;
  if (!sense || nth != sense_width || addr >= kWords) return random_ & word_mask;
  uint64_t word = array[addr];
  const auto error = read_errors.find(addr);
  if (error != read_errors.end() && error->second.reads > 0) word ^= error->second.flip;
  return word & word_mask;
}

// HARNESS

Harness::Harness(uint64_t seed, int argc, char** argv)
    : seed_(seed), rng_(seed), high_rng_(seed ^ 0xC2B2AE3D27D4EB4Full) {
  context_ = std::make_unique<VerilatedContext>();
  if (argc > 0 && argv) context_->commandArgs(argc, argv);
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed % 1000003u) + 1);
  context_->assertOn(true);
  // Assertion failures are counted and the run goes on, so one suite reports them all
  context_->fatalOnError(false);
  context_->errorLimit(1000000);
  dut_ = std::make_unique<Vcmb_tb_top>(context_.get(), "TOP");
  read_config();

  for (int i = 0; i < num_inst(); ++i) {
    mems_.push_back(std::make_unique<MemModel>(shapes_[i]));
    mems_.back()->fill_random(splitmix(rng_) | 1u);
  }
  ports_.resize(num_inst());
  fn_.resize(num_inst());
  rom_pipes_.resize(num_rom());
  rom_reads_.resize(num_rom());
  rom_faults.resize(num_rom());
  master = has_apb() ? Master::kApb : Master::kTap;

  dut_->i_clk = 0;
  dut_->i_tck = 0;
  dut_->i_tms = 1;
  dut_->i_tdi = 0;
  dut_->i_rst_n = 0;
  dut_->i_por_n = 0;
  dut_->i_trst_n = 0;
  drive_inputs();
  dut_->eval();
  next_clk_ps_ = clk_period_ps / 2;
  next_tck_ps_ = 3000;
}

Harness::~Harness() {
  if (listen_fd_ >= 0) close(listen_fd_);
  dut_->final();
}

void Harness::read_config() {
  const svScope scope = svGetScopeFromName("TOP.cmb_tb_top");
  if (!scope) throw std::runtime_error("scope TOP.cmb_tb_top not found");
  svSetScope(scope);
  const int instances = cmb_tb_num_inst();
  for (int i = 0; i < instances; ++i) {
    InstShape shape;
    shape.depth = cmb_tb_inst_field(i, 0);
    shape.banks = cmb_tb_inst_field(i, 1);
    shape.rows = cmb_tb_inst_field(i, 2);
    shape.colmux = cmb_tb_inst_field(i, 3);
    shape.width = cmb_tb_inst_field(i, 4);
    shape.read_lat = cmb_tb_inst_field(i, 5);
    shape.ecc = cmb_tb_inst_field(i, 6) != 0;
    shape.byte_write = cmb_tb_inst_field(i, 7) != 0;
    shape.spare_rows = cmb_tb_inst_field(i, 8);
    shape.spare_cols = cmb_tb_inst_field(i, 9);
    shape.weight = cmb_tb_inst_field(i, 10);
    for (int c = 0; c < 16; ++c) shape.col_map[c] = static_cast<uint8_t>(cmb_tb_inst_col_map(i, c));
    for (int b = 0; b < 144; ++b) shape.bit_map[b] = static_cast<uint8_t>(cmb_tb_inst_bit_map(i, b));
    shapes_.push_back(shape);
  }
  for (int r = 0; r < cmb_tb_num_rom(); ++r) {
    RomShape rom;
    rom.depth = cmb_tb_rom_field(r, 0);
    rom.width = cmb_tb_rom_field(r, 1);
    rom.read_lat = cmb_tb_rom_field(r, 2);
    roms_.push_back(rom);
  }
  fabric_lat_ = cmb_tb_fabric_lat();
  options_ = static_cast<uint32_t>(cmb_tb_options());
}

uint32_t Harness::all_inst_mask() const {
  return num_inst() >= 32 ? 0xFFFFFFFFu : ((1u << num_inst()) - 1);
}

uint64_t Harness::random64() { return splitmix(rng_); }

uint64_t Harness::assertion_errors() const { return context_->errorCount(); }

uint32_t Harness::rom_word(int rom, uint32_t addr) const {
  return static_cast<uint32_t>(rom_data(rom, addr).w[0]);
}

DataWord Harness::rom_data(int rom, uint32_t addr) const {
  uint64_t state = (uint64_t(rom) << 32) ^ addr ^ 0x5bd1e995ull;
  DataWord word;
  for (uint64_t& part : word.w) part = splitmix(state);
  return word & DataWord::ones(static_cast<int>(roms_.at(rom).width));
}

DataWord Harness::rom_read(int rom, uint32_t addr) const {
  const std::vector<RomFault>& faults = rom_faults.at(rom);
  const int width = static_cast<int>(roms_.at(rom).width);

  // Decoder faults pick the word, data faults then act on it
  uint32_t word_addr = addr;
  for (const RomFault& fault : faults) {
    if (fault.kind == RomFault::kAlias && fault.addr == addr) word_addr = fault.target;
  }
  DataWord word = rom_data(rom, word_addr);
  for (const RomFault& fault : faults) {
    switch (fault.kind) {
      case RomFault::kFlip:
        if (fault.addr == addr) word.flip(static_cast<int>(fault.bit));
        break;
      case RomFault::kStuck0: word.set(static_cast<int>(fault.bit), false); break;
      case RomFault::kStuck1: word.set(static_cast<int>(fault.bit), true); break;
      case RomFault::kHighBits: {
        uint64_t state = ~uint64_t(addr) * 0x9E3779B97F4A7C15ull;
        DataWord noise;
        for (uint64_t& part : noise.w) part = splitmix(state);
        word = word | (noise & DataWord::ones(kDataW) & ~DataWord::ones(width));
        break;
      }
      default: break;
    }
  }
  return word;
}

// CLOCK STEPPING

void Harness::step() {
  const uint64_t tck_time = (tap_.external_tck || tck_held_) ? kNever : next_tck_ps_;
  if (next_clk_ps_ <= tck_time) {
    time_ps_ = next_clk_ps_;
    next_clk_ps_ += clk_period_ps / 2;
    if (clk_high_) clk_fall();
    else clk_rise();
  } else {
    time_ps_ = next_tck_ps_;
    next_tck_ps_ += tck_period_ps / 2;
    if (tck_high_) tck_fall();
    else tck_rise();
  }
}

void Harness::clock(uint64_t cycles) {
  const uint64_t target = cycle_ + cycles;
  while (cycle_ < target) step();
}

bool Harness::run_until(const std::function<bool()>& predicate, uint64_t max_cycles) {
  const uint64_t limit = cycle_ + max_cycles;
  while (!predicate()) {
    if (cycle_ >= limit) return false;
    step();
  }
  return true;
}

void Harness::hold_tck(bool hold) {
  if (tck_held_ && !hold) next_tck_ps_ = time_ps_ + tck_period_ps / 2;
  tck_held_ = hold;
}

void Harness::advance_ps(uint64_t delta) {
  const uint64_t target = time_ps_ + delta;
  while (next_clk_ps_ <= target) {
    time_ps_ = next_clk_ps_;
    next_clk_ps_ += clk_period_ps / 2;
    if (clk_high_) clk_fall();
    else clk_rise();
  }
  time_ps_ = target;
}

void Harness::sample_ports() {
  for (int i = 0; i < num_inst(); ++i) {
    MemPort& port = ports_[i];
    port.ce = get_field(dut_->o_mem_ce, i, 1);
    port.we = get_field(dut_->o_mem_we, i, 1);
    port.addr = static_cast<uint32_t>(get_field(dut_->o_mem_addr, i * kAddrW, kAddrW));
    port.wdata = get_bits(dut_->o_mem_wdata, i * kDataW, kDataW);
    port.wmask = get_bits(dut_->o_mem_wmask, i * kDataW, kDataW);
    port.ecc_bypass = get_field(dut_->o_mem_ecc_bypass, i, 1);
    port.test_mode = get_field(dut_->o_test_mode, i, 1);
    port.repair = RepairWord::from_packed(get_bits(dut_->o_mem_repair, i * kRepairW, kRepairW));
  }
}

void Harness::drive_inputs() {
  const ApbBfm::Pins apb = apb_.pins();
  dut_->i_psel = apb.psel;
  dut_->i_penable = apb.penable;
  dut_->i_pwrite = apb.pwrite;
  dut_->i_paddr = apb.paddr;
  dut_->i_pwdata = apb.pwdata;
  dut_->i_pstrb = apb.pstrb;
  dut_->i_pprot = apb.pprot;
  dut_->i_fuse_rdata = fuse_.rdata(dut_->o_fuse_addr, dut_->o_fuse_sense);

  for (int i = 0; i < num_inst(); ++i) {
    const FnDrive& drive = fn_[i];
    set_field(dut_->i_fn_ce, i, 1, drive.ce);
    set_field(dut_->i_fn_we, i, 1, drive.we);
    set_field(dut_->i_fn_addr, i * kAddrW, kAddrW, drive.addr);
    set_bits(dut_->i_fn_wdata, i * kDataW, kDataW, drive.wdata);
    set_bits(dut_->i_fn_wmask, i * kDataW, kDataW, drive.wmask);
    Bits rdata = mems_.empty() ? Bits() : mems_[i]->rdata();
    if (high_bits != HighBits::kZero) rdata = rdata | high_noise(shapes_[i].width);
    set_bits(dut_->i_mem_rdata, i * kDataW, kDataW, rdata);
  }
  for (int r = 0; r < num_rom(); ++r) {
    set_field(dut_->i_fn_rom_ce, r, 1, 0);
    set_field(dut_->i_fn_rom_addr, r * kAddrW, kAddrW, 0);
    Bits word;
    if (!rom_pipes_[r].empty() && rom_pipes_[r].front().first) {
      word = rom_read(r, rom_pipes_[r].front().second);
    }
    if (high_bits != HighBits::kZero) word = word | high_noise(roms_[r].width);
    set_bits(dut_->i_rom_rdata, r * kDataW, kDataW, word);
  }
}

DataWord Harness::high_noise(uint32_t width) {
  DataWord noise = DataWord::ones(kDataW);
  if (high_bits == HighBits::kRandom) {
    for (uint64_t& part : noise.w) part &= splitmix(high_rng_);
  }
  return noise & ~DataWord::ones(static_cast<int>(std::min<uint32_t>(width, kDataW)));
}

void Harness::clk_rise() {
  // Outputs of the cycle that ends here
  sample_ports();
  const bool pready = dut_->o_pready;
  const uint32_t prdata = dut_->o_prdata;
  const bool pslverr = dut_->o_pslverr;
  const uint32_t fuse_addr = dut_->o_fuse_addr;
  const bool fuse_sense = dut_->o_fuse_sense;
  const bool fuse_pgm = dut_->o_fuse_pgm;
  const uint32_t fuse_bit = dut_->o_fuse_bit;
  for (int r = 0; r < num_rom(); ++r) {
    rom_reads_[r] = {get_field(dut_->o_rom_ce, r, 1) != 0,
                    static_cast<uint32_t>(get_field(dut_->o_rom_addr, r * kAddrW, kAddrW))};
  }

  dut_->i_clk = 1;
  clk_high_ = true;
  dut_->eval();
  ++cycle_;

  // Models see the same edge
  for (int i = 0; i < num_inst(); ++i) {
    const MemPort& port = ports_[i];
    mems_[i]->edge(port.ce, port.we, port.addr, port.wdata, port.wmask, port.ecc_bypass,
                   port.repair);
  }
  for (int r = 0; r < num_rom(); ++r) {
    std::deque<std::pair<bool, uint32_t>>& pipe = rom_pipes_[r];
    pipe.push_back(rom_reads_[r]);
    while (pipe.size() > roms_[r].read_lat) pipe.pop_front();
  }
  fuse_.on_edge(fuse_addr, fuse_sense, fuse_pgm, fuse_bit, !dut_->i_rst_n || !dut_->i_por_n,
                random64(), cycle_);
  apb_.on_edge(pready, prdata, pslverr, cycle_);
  // A design that fails assertions on every edge ends the case here, so the
  // suite output stays readable and the run does not go on for hours
  if (context_->errorCount() > kAssertionLimit) {
    throw std::runtime_error("more than " + std::to_string(kAssertionLimit) + " assertion errors");
  }
  for (auto& monitor : monitors_) monitor(*this);

  drive_inputs();
  dut_->eval();
}

void Harness::clk_fall() {
  dut_->i_clk = 0;
  clk_high_ = false;
  dut_->eval();
}

void Harness::tck_rise() {
  tap_.on_rise(dut_->o_tdo);
  dut_->i_tck = 1;
  tck_high_ = true;
  ++tck_cycle_;
  dut_->eval();
}

void Harness::tck_fall() {
  dut_->i_tck = 0;
  tck_high_ = false;
  dut_->eval();
  bool tms = false;
  bool tdi = false;
  tap_.on_fall(tms, tdi);
  dut_->i_tms = tms;
  dut_->i_tdi = tdi;
  dut_->eval();
}

// RESETS

void Harness::set_rst_n(bool level) {
  dut_->i_rst_n = level;
  dut_->eval();
}

void Harness::set_por_n(bool level) {
  dut_->i_por_n = level;
  dut_->eval();
}

void Harness::set_trst_n(bool level) {
  dut_->i_trst_n = level;
  dut_->eval();
  if (!level) tap_.forget_ir();
}

bool Harness::rst_n() const { return dut_->i_rst_n; }
bool Harness::por_n() const { return dut_->i_por_n; }
bool Harness::trst_n() const { return dut_->i_trst_n; }

void Harness::reset_all() {
  apb_.flush();
  set_rst_n(false);
  set_por_n(false);
  set_trst_n(false);
  clock(60);
  set_rst_n(true);
  set_por_n(true);
  set_trst_n(true);
  clock(60);
  tap_.reset_tms();

  wait_repair_load();
}

// The power-on repair load refuses START until it ends
void Harness::wait_repair_load() {
  if (!has_repair()) return;
  const Master via = has_apb() ? Master::kApb : Master::kTap;
  for (int poll = 0; poll < 400; ++poll) {
    const RegResult status = reg(via, false, kRegStatus, 0);
    if (status.ok() && !((status.rdata >> kStatusFuseBusy) & 1u)) return;
    clock(100);
  }
}

// PINS

bool Harness::busy() const { return dut_->o_busy; }
bool Harness::done() const { return dut_->o_done; }
bool Harness::fail() const { return dut_->o_fail; }
bool Harness::irq() const { return dut_->o_irq; }
bool Harness::repair_valid() const { return dut_->o_repair_valid; }
bool Harness::test_mode(int i) const { return get_field(dut_->o_test_mode, i, 1); }
DataWord Harness::fn_rdata(int i) const { return get_bits(dut_->o_fn_rdata, i * kDataW, kDataW); }

// REGISTER ACCESS

RegResult Harness::reg(Master via, bool write, uint32_t addr, uint32_t wdata) {
  if (via == Master::kApb) {
    if (!has_apb()) {
      RegResult result;
      result.error = true;
      result.timeout = true;
      return result;
    }
    return apb_.access(write, addr, wdata);
  }
  return tap_.reg_access(write, addr, wdata);
}

RegResult Harness::reg(bool write, uint32_t addr, uint32_t wdata) {
  return reg(master, write, addr, wdata);
}

uint32_t Harness::reg_read(uint32_t addr, bool* error) {
  const RegResult result = reg(false, addr);
  if (error) *error = !result.ok();
  return result.rdata;
}

bool Harness::reg_write(uint32_t addr, uint32_t data) { return !reg(true, addr, data).ok(); }

// PROGRAM AND RUN

bool Harness::load_ucode(const std::vector<uint64_t>& program, uint32_t first) {
  bool error = reg_write(kRegUcodeAddr, first);
  for (const uint64_t instruction : program) {
    error |= reg_write(kRegUcodeLo, static_cast<uint32_t>(instruction));
    error |= reg_write(kRegUcodeHi, static_cast<uint32_t>(instruction >> 32) & 0xFFFF);
  }
  return error;
}

bool Harness::start(const RunSpec& spec) {
  bool error = reg_write(kRegInstSel, spec.inst_sel & all_inst_mask());
  error |= reg_write(kRegToggleBudget, spec.toggle_budget);
  error |= reg_write(kRegStepBudget, spec.step_budget);
  if (spec.byte_mask >= 0) error |= reg_write(kRegByteMask, static_cast<uint32_t>(spec.byte_mask));
  error |= reg_write(kRegMode, spec.mode);
  error |= reg_write(kRegCtrl, 1u);
  return error;
}

RunResult Harness::collect() {
  RunResult result;
  result.status = reg_read(kRegStatus);
  result.err_code = (result.status >> 8) & 0xF;
  result.run_cycles = reg_read(kRegRunCycles);
  result.steps = reg_read(kRegSteps);
  result.inst_fail = reg_read(kRegInstFail);
  for (int i = 0; i < num_inst(); ++i) result.fail_count.push_back(reg_read(kRegFailCount + i));
  return result;
}

std::array<uint32_t, 8> Harness::read_log_record(Master via, uint32_t record, uint32_t words,
                                                 bool* error) {
  std::array<uint32_t, 8> value{};
  for (uint32_t w = 0; w < words && w < kLogRecordWords; ++w) {
    const RegResult result = reg(via, false, kRegLogRecords + kLogRecordWords * record + w);
    if (error && !result.ok()) *error = true;
    value[w] = result.rdata;
  }
  return value;
}

RegResult Harness::resume(Master via) { return reg(via, true, kRegCtrl, kCtrlResume); }

// TRANSPARENT RUNS

TransWords Harness::read_trans_words(Master via, int inst) {
  TransWords words;
  const uint32_t base = kRegTransBase + kTransWords * static_cast<uint32_t>(inst);
  auto read = [&](uint32_t addr) {
    const RegResult result = reg(via, false, addr);
    words.error |= !result.ok();
    return result.rdata;
  };
  for (uint32_t k = 0; k < words.pred.size(); ++k) words.pred[k] = read(base + k);
  for (uint32_t k = 0; k < words.test.size(); ++k) words.test[k] = read(base + kTransSigTest + k);
  words.tstate = read(base + kTransState);
  return words;
}

RegResult Harness::clear_content_lost(Master via, int inst) {
  return reg(via, true, kRegTransBase + kTransWords * static_cast<uint32_t>(inst) + kTransState, 1u);
}

uint32_t Harness::start_err() { return reg_read(kRegStartErr); }

uint32_t Harness::trans_gap() const {
  uint32_t read_lat = 0;
  for (const InstShape& shape : shapes_) read_lat = std::max(read_lat, shape.read_lat);
  return read_lat + 1;
}

// MEMORY CONTENT

Harness::Content Harness::content(int inst) const {
  const MemModel& memory = *mems_.at(inst);
  Content words(size_t(1) << memory.shape().aw());
  for (uint32_t a = 0; a < words.size(); ++a)
    if (memory.shape().in_range(a)) words[a] = memory.word(a);
  return words;
}

Harness::Content Harness::corrected_content(int inst) const {
  const MemModel& memory = *mems_.at(inst);
  Content words(size_t(1) << memory.shape().aw());
  for (uint32_t a = 0; a < words.size(); ++a)
    if (memory.shape().in_range(a)) words[a] = memory.corrected_word(a);
  return words;
}

void Harness::load_content(int inst, const Content& words) {
  MemModel& memory = *mems_.at(inst);
  for (uint32_t a = 0; a < words.size(); ++a)
    if (memory.shape().in_range(a)) memory.set_word(a, words[a]);
}

void Harness::fill_content(int inst, uint64_t seed) { mems_.at(inst)->fill_random(seed); }

RunResult Harness::wait_done(uint64_t timeout_cycles, uint64_t start_cycle) {
  // STATUS.done is sticky, so give the accepted START a few cycles to clear it
  clock(4);
  const bool finished = run_until([this] { return done() && !busy(); }, timeout_cycles);
  const uint64_t end_cycle = cycle_;
  RunResult result = collect();
  result.timeout = !finished;
  result.wall_cycles = end_cycle - start_cycle;
  return result;
}

RunResult Harness::run(const RunSpec& spec) {
  const bool refused = start(spec);
  if (refused) {
    RunResult result;
    result.start_refused = true;
    result.timeout = true;
    return result;
  }
  const uint64_t start_cycle = cycle_;
  RunResult result = wait_done(spec.timeout_cycles, start_cycle);
  result.start_refused = refused;
  return result;
}

RunResult Harness::run(uint32_t mode, uint32_t inst_sel, uint32_t step_budget,
                       uint64_t timeout_cycles) {
  RunSpec spec;
  spec.mode = mode;
  spec.inst_sel = inst_sel;
  spec.step_budget = step_budget;
  spec.timeout_cycles = timeout_cycles;
  return run(spec);
}

// REMOTE_BITBANG SERVER

int Harness::bitbang_listen(int port) {
  listen_fd_ = socket(AF_INET, SOCK_STREAM, 0);
  if (listen_fd_ < 0) return -1;
  const int one = 1;
  setsockopt(listen_fd_, SOL_SOCKET, SO_REUSEADDR, &one, sizeof(one));
  sockaddr_in address{};
  address.sin_family = AF_INET;
  address.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  address.sin_port = htons(static_cast<uint16_t>(port));
  if (bind(listen_fd_, reinterpret_cast<sockaddr*>(&address), sizeof(address)) != 0) return -1;
  if (listen(listen_fd_, 1) != 0) return -1;
  socklen_t length = sizeof(address);
  getsockname(listen_fd_, reinterpret_cast<sockaddr*>(&address), &length);
  return ntohs(address.sin_port);
}

bool Harness::bitbang_serve(double wall_seconds, uint64_t max_cycles,
                            const std::function<bool()>& client_alive) {
  using Clock = std::chrono::steady_clock;
  const auto deadline = Clock::now() + std::chrono::duration<double>(wall_seconds);
  const auto remaining_ms = [&] {
    const auto left = std::chrono::duration_cast<std::chrono::milliseconds>(deadline - Clock::now());
    return static_cast<int>(std::max<int64_t>(0, left.count()));
  };

  pollfd waiting{listen_fd_, POLLIN, 0};
  int ready = 0;
  while (ready == 0) {
    if (client_alive && !client_alive()) return false;
    if (remaining_ms() == 0) return false;
    ready = poll(&waiting, 1, std::min(remaining_ms(), 200));
  }
  if (ready < 0) return false;
  const int fd = accept(listen_fd_, nullptr, nullptr);
  if (fd < 0) return false;
  const int one = 1;
  setsockopt(fd, IPPROTO_TCP, TCP_NODELAY, &one, sizeof(one));

  // TCK now follows the client, the free-running TCK stops low
  tap_.external_tck = true;
  if (tck_high_) {
    dut_->i_tck = 0;
    tck_high_ = false;
    dut_->eval();
  }
  const uint64_t cycle_limit = cycle_ + max_cycles;
  bool quit = false;
  char buffer[4096];
  std::string reply;
  while (!quit) {
    if (Clock::now() > deadline || cycle_ > cycle_limit) break;
    pollfd reading{fd, POLLIN, 0};
    const int ready = poll(&reading, 1, std::min(remaining_ms(), 1000));
    if (ready < 0) break;
    if (ready == 0) continue;
    const ssize_t count = read(fd, buffer, sizeof(buffer));
    if (count <= 0) {
      quit = true;
      break;
    }
    reply.clear();
    for (ssize_t k = 0; k < count; ++k) {
      const char command = buffer[k];
      if (command >= '0' && command <= '7') {
        const int value = command - '0';
        const bool tck = (value >> 2) & 1;
        dut_->i_tms = (value >> 1) & 1;
        dut_->i_tdi = value & 1;
        dut_->eval();
        if (tck != tck_high_) {
          advance_ps(tck_period_ps / 2);
          dut_->i_tck = tck;
          tck_high_ = tck;
          if (tck) ++tck_cycle_;
          dut_->eval();
        }
      } else if (command == 'R') {
        reply.push_back(dut_->o_tdo ? '1' : '0');
      } else if (command >= 'r' && command <= 'u') {
        const int value = command - 'r';
        set_trst_n(!((value >> 1) & 1));
      } else if (command == 'Q') {
        quit = true;
      }
    }
    if (!reply.empty() && write(fd, reply.data(), reply.size()) < 0) break;
  }
  close(fd);
  tap_.external_tck = false;
  next_tck_ps_ = time_ps_ + tck_period_ps / 2;
  tap_.forget_ir();
  return quit;
}

}  // namespace cmb

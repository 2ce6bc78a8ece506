#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <tuple>
#include <type_traits>
#include <utility>
#include <vector>

#include "Vcmb_tb_top.h"
#include "cmb_chain_model.h"
#include "cmb_fuse_image.h"
#include "cmb_harness.h"
#include "cmb_ra_model.h"
#include "cmb_ref_model.h"
#include "cmb_repair_common.h"
#include "cmb_test_common.h"

// The cases live inside cmb::test, so that a local name hides a shared helper of the
// same name instead of making a call ambiguous
namespace cmb::test {
namespace {

// REGISTERS AND FIELDS
constexpr uint32_t kLoadBits = 0xFFCu;  // FUSE_STATUS bits that only i_por_n clears
constexpr uint32_t kBuildDefault = 0x001F0108;
constexpr uint32_t kPolyReset = 0x04C11DB7;
constexpr uint32_t kMapWords = 0x400;
constexpr uint64_t kBlankLoad = 2562;  // blank load attempt at the reset values
constexpr int kPortDataW = 144;        // DATA_W_MAX, bits per instance on the data buses

// Word addresses of the default build's register map
bool mapped(uint32_t addr) {
  if (addr <= 0x014) return true;                   // ID to START_ERR
  if (addr >= 0x020 && addr <= 0x042) return true;  // FAIL_COUNT and log counters
  if (addr >= 0x060 && addr <= 0x064) return true;  // analysis
  if (addr >= 0x070 && addr <= 0x072) return true;  // chain control
  if (addr >= 0x074 && addr <= 0x076) return true;  // window
  if (addr >= 0x0C0 && addr <= 0x0C8) return true;  // fuses
  if (addr >= 0x0E0 && addr <= 0x0E2) return true;  // ROM control
  if (addr >= 0x0E8 && addr <= 0x0EF) return true;  // ROM_SIG and ROM_EXP
  if (addr >= 0x100 && addr <= 0x17F) return true;  // LOG_REC
  return addr >= 0x200 && addr <= 0x3FF;            // transparent run words
}

// APB
ApbBfm::Transfer send(Harness& h, const ApbBfm::Transfer& item) {
  const size_t index = h.apb().post(item);
  h.apb().wait_idle();
  return h.apb().results()[index];
}

bool served(const ApbBfm::Transfer& item) { return item.done && !item.slverr && !item.timeout; }
bool rejected(const ApbBfm::Transfer& item) { return item.done && item.slverr && item.rdata == 0; }

// The bus model drives word addresses, so PADDR bits 1:0 are forced after every
// edge while the transfer runs
ApbBfm::Transfer send_unaligned(Harness& h, const ApbBfm::Transfer& item, uint32_t low) {
  const size_t index = h.apb().post(item);
  while (!h.apb().results()[index].done) {
    h.clock(1);
    set_pin(h.dut().i_paddr, 0, 2, low);
    h.dut().eval();
  }
  return h.apb().results()[index];
}

std::map<uint32_t, uint32_t> read_map(Harness& h) {
  std::map<uint32_t, uint32_t> values;
  for (uint32_t addr = 0; addr < kMapWords; ++addr) {
    if (mapped(addr)) values[addr] = read_ok(h, Master::kApb, addr);
  }
  return values;
}

// Names the first few addresses whose values differ
void compare_map(const std::map<uint32_t, uint32_t>& seen, const std::map<uint32_t, uint32_t>& want,
                 const std::string& when) {
  int shown = 0;
  for (const auto& [addr, value] : want) {
    const auto found = seen.find(addr);
    const uint32_t got = found == seen.end() ? 0xDEADDEADu : found->second;
    if (got != value && ++shown <= 12) {
      check(false, "%s: 0x%03x reads 0x%08x, expected 0x%08x", when.c_str(), addr, got, value);
    }
  }
}

// WAITS
bool fuse_quiet(Harness& h, uint64_t cycles) {
  return h.run_until([&h] { return !(read_ok(h, Master::kApb, kFuseStatus) & kFsBusy); }, cycles);
}

bool analysis_valid(Harness& h, uint64_t cycles) {
  return h.run_until([&h] { return (read_ok(h, Master::kApb, kRaStatus) & kRaValid) != 0; }, cycles);
}

std::vector<fuse::InstSpares> fuse_spares(Harness& h) {
  std::vector<fuse::InstSpares> spares;
  for (int i = 0; i < h.num_inst(); ++i) spares.push_back({h.shape(i).spare_rows, h.shape(i).spare_cols});
  return spares;
}

// FUSE_STATUS bits 2 to 11 that a load with this result leaves
uint32_t load_status(const fuse::LoadResult& load, uint32_t attempts) {
  uint32_t bits = std::min(attempts, 15u) << 8;
  if (load.image == fuse::LoadResult::Class::kBlank) bits |= 1u << 2;
  if (load.corrupt()) bits |= 1u << 3;
  if (!load.corrupt() && load.interrupted) bits |= 1u << 4;
  if (load.image == fuse::LoadResult::Class::kGood) bits |= 1u << 5;
  if (!load.corrupt() && load.void_word) bits |= 1u << 6;
  return bits;
}

// PIN ACTIVITY
// Cycles with a run, a fuse operation or an o_mem_repair change
struct Activity {
  uint64_t busy = 0;
  uint64_t fuse = 0;
  uint64_t repair = 0;
  std::vector<RepairWord> last;
};

std::shared_ptr<Activity> watch_activity(Harness& h) {
  auto seen = std::make_shared<Activity>();
  seen->last = applied_words(h);
  h.add_monitor([seen](Harness& edge) {
    Vcmb_tb_top& dut = edge.dut();
    seen->busy += dut.o_busy;
    seen->fuse += dut.o_fuse_sense | dut.o_fuse_pgm;
    if (changed_instances(edge, seen->last) != 0) ++seen->repair;
  });
  return seen;
}

void expect_quiet(const Activity& seen, const std::string& when) {
  check(seen.busy == 0 && seen.fuse == 0 && seen.repair == 0,
        "%s: %llu cycles busy, %llu with a fuse strobe or pulse, %llu repair changes", when.c_str(),
        static_cast<unsigned long long>(seen.busy), static_cast<unsigned long long>(seen.fuse),
        static_cast<unsigned long long>(seen.repair));
}

// CASE 1: APB STROBES, PROTECTION AND BYTE ADDRESS
// A write with PSTRB other than 0xF is refused and writes nothing. On CTRL, FUSE_CMD
// and CHAIN_CTRL such a write would otherwise start a run that overwrites functional
// data, a fuse command or a chain command. Reads do not look at PSTRB, and no
// access looks at PPROT or PADDR bits 1:0.
struct Target {
  uint32_t addr;
  uint32_t data;
  const char* name;
};

void test_apb_strobes() {
  auto h = make_harness(901, case_bound(0));
  h->mem(3).add_fault(saf(40, 2, true));
  const RunConfig config = make_config(*h, mode_of(kSrcUcode), 1u << 3, write_read());
  const RunOutcome want = predict(*h, config);
  arm(*h, case_bound(2 * run_bound(want)));
  load_program(*h, config);
  write_ok(*h, Master::kApb, kInstSel, config.inst_sel);
  write_ok(*h, Master::kApb, kMode, config.mode);
  write_ok(*h, Master::kApb, kUcodeAddr, 40);

  // A LOAD or READ that got through would sense this image, and the LOAD apply it
  fuse::Record record;
  record.inst = 5;
  record.repair.rows[1] = {true, 77};
  fuse::Image image;
  image.append({record});
  h->fuse().array = image.raw;
  const uint64_t senses = h->fuse().sense_reads;
  const std::shared_ptr<Activity> seen = watch_activity(*h);
  const std::map<uint32_t, uint32_t> before = read_map(*h);

  const Target targets[] = {
      {kCtrl, kStart, "CTRL.START"},     {kFuseCmd, kCmdLoad, "FUSE_CMD.LOAD"},
      {kFuseCmd, kCmdRead, "FUSE_CMD.READ"}, {kChainCtrl, kCapture, "CHAIN_CTRL.CAPTURE"},
      {kUcodeHi, 0x1234, "UCODE_HI"},    {kIrqStatus, 0xF, "IRQ_STATUS"},
      {kMode, 0x0001F80D, "MODE"},       {kInstSel, 0x5, "INST_SEL"},
      {kToggleBudget, 3, "TOGGLE_BUDGET"}, {kStepBudget, 7, "STEP_BUDGET"},
      {kUcodeAddr, 9, "UCODE_ADDR"},     {kUcodeLo, 0x55, "UCODE_LO"},
      {kIrqEn, 0xF, "IRQ_EN"},           {kByteMask, 0x1, "BYTE_MASK"},
      {kChainInst, 4, "CHAIN_INST"},     {kChainWord, 0xFF, "CHAIN_WORD0"},
      {kFuseRetry, 0, "FUSE_RETRY"},     {kFuseSense, 1, "FUSE_SENSE"},
      {kFusePulse, 2, "FUSE_PULSE"},     {kFuseAddr, 3, "FUSE_ADDR"},
      {kMisrPoly, 1, "MISR_POLY"},       {kRomSel, 0, "ROM_SEL"},
      {kRomExp, 5, "ROM_EXP[0]"},
  };
  int answered = 0;
  for (uint32_t strobe = 0; strobe < 0xF; ++strobe) {
    for (const Target& target : targets) {
      const ApbBfm::Transfer item = send(*h, {true, target.addr, target.data, strobe});
      if (!rejected(item) && ++answered <= 10) {
        check(false, "%s with PSTRB 0x%x: done %d PSLVERR %d PRDATA 0x%x", target.name, strobe, item.done,
              item.slverr, item.rdata);
      }
    }
  }
  h->clock(40);
  expect_quiet(*seen, "writes with PSTRB other than 0xF");
  check(h->fuse().sense_reads == senses, "the fuse macro was sensed after writes with a partial strobe");
  compare_map(read_map(*h), before, "after writes with a partial strobe");

  // Reads ignore PSTRB, and APB4 masters drive it low on reads
  for (const uint32_t strobe : {0x0u, 0x1u, 0x6u, 0x9u, 0xEu}) {
    for (const uint32_t addr : {kId, kBuild, kStatus, kIrqStatus, kInstSel, kFuseSense, kUcodeAddr}) {
      const ApbBfm::Transfer item = send(*h, {false, addr, 0, strobe});
      check(served(item) && item.rdata == before.at(addr), "read of 0x%03x with PSTRB 0x%x: PSLVERR %d data 0x%08x, "
            "expected 0x%08x", addr, strobe, item.slverr, item.rdata, before.at(addr));
    }
  }

  // PPROT is ignored
  for (uint32_t prot = 0; prot < 8; ++prot) {
    const ApbBfm::Transfer write = send(*h, {true, kIrqEn, prot, 0xF, prot});
    const ApbBfm::Transfer read = send(*h, {false, kIrqEn, 0, 0xF, prot});
    check(served(write) && served(read) && read.rdata == prot, "IRQ_EN with PPROT %u: write %d, read %d 0x%x", prot,
          served(write), served(read), read.rdata);
  }

  // PADDR bits 1:0 are ignored
  for (uint32_t low = 1; low < 4; ++low) {
    const ApbBfm::Transfer id = send_unaligned(*h, {false, kId}, low);
    check(served(id) && id.rdata == kIdValue, "ID at byte offset %u: PSLVERR %d data 0x%08x", low, id.slverr,
          id.rdata);
    const ApbBfm::Transfer write = send_unaligned(*h, {true, kIrqEn, 0x8 | low}, low);
    check(served(write) && read_ok(*h, Master::kApb, kIrqEn) == (0x8 | low), "IRQ_EN write at byte offset %u", low);
    check(rejected(send_unaligned(*h, {false, 0x015}, low)), "unmapped 0x015 at byte offset %u not refused", low);
    const ApbBfm::Transfer partial = send_unaligned(*h, {true, kCtrl, kStart, 0x7}, low);
    check(rejected(partial), "CTRL.START with PSTRB 0x7 at byte offset %u not refused", low);
  }
  write_ok(*h, Master::kApb, kIrqEn, 0);
  h->clock(20);
  expect_quiet(*seen, "byte offsets before the START");

  // START at byte address 0x00B
  const ApbBfm::Transfer go = send_unaligned(*h, {true, kCtrl, kStart, 0xF, 0x7}, 3);
  check(served(go), "START at byte address 0x00B refused");
  const RunResult result = h->wait_done(2 * run_bound(want), h->cycle());
  compare_fail_counts(*h, result, want, "run started at byte address 0x00B");
}

// CASE 2: REPLACE AGAINST WINDOW AND CHAIN_INST WRITES
// A REPLACE puts the window in place of the segment of CHAIN_INST as they were when
// it was accepted. Writes of CHAIN_INST or CHAIN_WORD* aimed at cycles across its
// rotation are refused while it runs and performed after it, and neither changes
// the segment written. Behind a CAPTURE or UPDATE the same writes are performed,
// and so is every command, which then acts on the captured or updated chain.
// Commands right behind a SHIFT are refused. Fuse commands and the retest
// hand-over never change CHAIN_INST or the window.
struct ChainBench {
  std::unique_ptr<Harness> h;
  chain::ChainModel model;
  uint64_t rng = 0x5EB1ACEull;

  explicit ChainBench(uint64_t seed) : h(make_harness(seed, case_bound(0))), model(chain_spares(*h)) {
    model.set_applied(applied_words(*h));
  }

  void expect_registers(const std::string& when) {
    check(read_ok(*h, Master::kApb, kChainInst) == model.inst(), "%s: CHAIN_INST %u, expected %u", when.c_str(),
          read_ok(*h, Master::kApb, kChainInst), model.inst());
    const RepairWord window = read_window(*h);
    check(same_word(window, model.window()), "%s: window %s, expected %s", when.c_str(), text_of(window).c_str(),
          text_of(model.window()).c_str());
    const uint32_t status = read_ok(*h, Master::kApb, kChainStatus);
    check(status == model.status(), "%s: CHAIN_STATUS 0x%x, expected 0x%x", when.c_str(), status, model.status());
  }

  void expect_segment(uint32_t inst, const std::string& when) {
    const RepairWord segment = chain_shift(*h, inst);
    model.write_inst(inst);
    model.shift();
    check(same_word(segment, model.window()), "%s: segment of instance %u reads %s, expected %s", when.c_str(), inst,
          text_of(segment).c_str(), text_of(model.window()).c_str());
  }

  void expect_applied(const std::string& when) {
    const std::vector<RepairWord> applied = applied_words(*h);
    for (int i = 0; i < h->num_inst(); ++i) {
      check(same_word(applied[i], model.applied()[i]), "%s: o_mem_repair[%d] %s, expected %s", when.c_str(), i,
            text_of(applied[i]).c_str(), text_of(model.applied()[i]).c_str());
    }
  }
};

// Cycle offsets from the REPLACE's PREADY: its start from the first offset that a
// back-to-back write reaches, a sample of the rotation and its end
std::vector<uint64_t> replace_offsets(uint32_t length, uint64_t first) {
  std::vector<uint64_t> offsets;
  for (uint64_t d = first; d <= first + 7; ++d) offsets.push_back(d);
  for (uint64_t d = 21; d + 8 < length; d += 29) offsets.push_back(d);
  for (uint64_t d = length - 4; d <= chain::rotation_busy(length) + 8; d += 2) offsets.push_back(d);
  return offsets;
}

void sweep_replace(ChainBench& bench, uint64_t lead) {
  Harness& h = *bench.h;
  const int n = h.num_inst();
  const uint32_t length = chain_length(h);
  const std::vector<uint64_t> offsets = replace_offsets(length, apb_back_to_back(h));
  uint64_t last_refused = 0;
  uint64_t first_performed = UINT64_MAX;
  for (size_t k = 0; k < offsets.size(); ++k) {
    const uint32_t target = static_cast<uint32_t>(k % n);
    const uint32_t other = static_cast<uint32_t>((k + 3) % n);
    const RepairWord word = random_repair(h.shape(target), bench.rng);
    write_ok(h, Master::kApb, kChainInst, target);
    write_window(h, Master::kApb, word);
    bench.model.write_inst(target);
    bench.model.write_window(word);

    // Window word 0, 1 or 2, or CHAIN_INST, written d cycles into the rotation
    const uint32_t which = static_cast<uint32_t>(k % 4);
    std::array<uint32_t, 3> words = words_of(word);
    const std::array<uint32_t, 3> stray = words_of(random_repair(h.shape(target), bench.rng));
    const ApbBfm::Transfer late =
        which < 3 ? ApbBfm::Transfer{true, kChainWord + which, stray[which]} : ApbBfm::Transfer{true, kChainInst, other};
    const ApbBfm::Transfer replace = send(h, {true, kChainCtrl, kChainReplace});
    check(served(replace), "REPLACE of instance %u refused", target);
    h.run_until([&] { return h.cycle() + lead >= replace.end_cycle + offsets[k]; }, offsets[k] + 8);
    const ApbBfm::Transfer write = send(h, late);
    bench.model.replace();
    poll_chain_idle(h, 4 * chain::rotation_busy(length));
    const uint64_t at = write.end_cycle - replace.end_cycle;
    const std::string when = "REPLACE of instance " + std::to_string(target) + " with a " +
                             (which < 3 ? "CHAIN_WORD" + std::to_string(which) : std::string("CHAIN_INST")) +
                             " write " + std::to_string(at) + " cycles in";
    if (served(write) && which < 3) {
      words[which] = stray[which];
      bench.model.write_window(word_from(words));
    }
    if (served(write) && which == 3) bench.model.write_inst(other);
    if (served(write)) first_performed = std::min(first_performed, at);
    if (!served(write)) last_refused = std::max(last_refused, at);
    check(!served(write) || at > length, "%s: the write was performed while the rotation ran", when.c_str());
    check(served(write) || at <= chain::rotation_busy(length), "%s: the write was refused after the rotation's bound",
          when.c_str());
    bench.expect_registers(when);
    bench.expect_segment(target, when);
    bench.expect_segment(other, when);
    if (current->failures > 30) return;
  }
  note("%zu REPLACEs met by a write: refused up to %llu cycles after the REPLACE, performed from %llu (rotation "
       "busy %u cycles exact, %llu bound)",
       offsets.size(), static_cast<unsigned long long>(last_refused),
       static_cast<unsigned long long>(first_performed), length + 5,
       static_cast<unsigned long long>(chain::rotation_busy(length)));
}

// A command of the host, then the transfers given, each posted right behind the one before
std::vector<ApbBfm::Transfer> behind(Harness& h, uint32_t command, const std::vector<ApbBfm::Transfer>& items) {
  std::vector<size_t> indices = {h.apb().post({true, kChainCtrl, command})};
  for (const ApbBfm::Transfer& item : items) indices.push_back(h.apb().post(item));
  h.apb().wait_idle();
  std::vector<ApbBfm::Transfer> results;
  for (const size_t index : indices) results.push_back(h.apb().results()[index]);
  return results;
}

void short_commands(ChainBench& bench) {
  Harness& h = *bench.h;
  const int n = h.num_inst();
  const uint32_t length = chain_length(h);

  // Analysis that a CAPTURE takes its words from
  bool analysis = false;
  std::vector<RaVerdict> latest(n, RaVerdict::kNotRun);
  std::vector<RepairWord> merged(n);
  auto perform = [&](uint32_t command) {
    if (command == kCapture) bench.model.capture(analysis, latest, merged);
    if (command == kChainUpdate) bench.model.update();
  };

  // A START that got through runs this short program
  const RunConfig config = make_config(h, mode_of(kSrcUcode), 1u << 3, write_read());
  load_program(h, config);
  write_ok(h, Master::kApb, kInstSel, config.inst_sel);
  write_ok(h, Master::kApb, kMode, config.mode);
  const Target commands[] = {{kChainCtrl, kChainShift, "SHIFT"},
                             {kChainCtrl, kChainReplace, "REPLACE"},
                             {kCtrl, kStart, "START"},
                             {kFuseCmd, kCmdRead, "fuse READ"}};
  for (const uint32_t command : {kCapture, kChainUpdate}) {
    const char* name = chain_command_name(command);
    bench.expect_segment(2, std::string("SHIFT ahead of ") + name);
    const RepairWord stray = random_repair(h.shape(4), bench.rng);
    const std::vector<ApbBfm::Transfer> writes =
        behind(h, command, {{true, kChainInst, 4}, {true, kChainWord + 1, words_of(stray)[1]}});
    check(served(writes[0]) && served(writes[1]) && served(writes[2]),
          "%s followed by CHAIN_INST and CHAIN_WORD1 writes: accepted %d %d %d", name, served(writes[0]),
          served(writes[1]), served(writes[2]));
    perform(command);
    bench.model.write_inst(4);
    std::array<uint32_t, 3> words = words_of(bench.model.window());
    words[1] = words_of(stray)[1];
    bench.model.write_window(word_from(words));
    poll_chain_idle(h, 4 * chain::rotation_busy(length));
    bench.expect_registers(std::string("writes right behind ") + name);
    bench.expect_applied(std::string("writes right behind ") + name);

    // Commands right behind it
    // Back-to-back APB accesses are performed R + 2 cycles apart, which is past the
    // four busy cycles of CAPTURE and UPDATE, so each command finds the chain idle and
    // acts on what the CAPTURE or UPDATE left
    for (const Target& follow : commands) {
      const std::string when = std::string(follow.name) + " right behind " + name;
      std::vector<MemModel> copies = snapshot(h);
      const uint64_t senses = h.fuse().sense_reads;
      const std::vector<ApbBfm::Transfer> pair = behind(h, command, {{true, follow.addr, follow.data}});
      check(served(pair[0]) && served(pair[1]), "%s: accepted %d %d", when.c_str(), served(pair[0]),
            served(pair[1]));
      perform(command);
      if (follow.addr == kChainCtrl && follow.data == kChainShift) bench.model.shift();
      if (follow.addr == kChainCtrl && follow.data == kChainReplace) bench.model.replace();
      if (follow.addr == kCtrl) {
        const PassPrediction pass = predict_pass(h, copies, config, bench.model.applied());
        check(wait_run_end(h, 20000), "%s: the run did not end", when.c_str());
        check(analysis_valid(h, 20000), "%s: RA_STATUS.valid did not rise", when.c_str());
        const uint32_t status = read_ok(h, Master::kApb, kStatus);
        check((status & (kStDone | kStError | kStAborted)) == kStDone, "%s: STATUS 0x%08x", when.c_str(), status);
        const uint32_t verdict = verdict_field(read_ok(h, Master::kApb, kRaVerdictLo), 3);
        check(verdict == static_cast<uint32_t>(pass.verdict[3]), "%s: verdict of instance 3 %u, expected %u",
              when.c_str(), verdict, static_cast<uint32_t>(pass.verdict[3]));
        analysis = true;
        latest = pass.verdict;
        merged = pass.word;
      }
      if (follow.addr == kFuseCmd) {
        check(fuse_quiet(h, 20000), "%s: the READ did not end", when.c_str());
        const uint32_t status = read_ok(h, Master::kApb, kFuseStatus);
        check(h.fuse().sense_reads == senses + 1 && result_of(status) == kResOk,
              "%s: %llu words sensed, result %u", when.c_str(),
              static_cast<unsigned long long>(h.fuse().sense_reads - senses), result_of(status));
      }
      poll_chain_idle(h, 4 * chain::rotation_busy(length));
      bench.expect_registers(when);
      bench.expect_applied(when);
    }
  }

  // Commands right behind a SHIFT
  // The rotation still runs when the next access is performed, so these reach the
  // busy chain that CAPTURE and UPDATE no longer hold long enough
  const std::shared_ptr<Activity> seen = watch_activity(h);
  for (const Target& follow : commands) {
    const std::string when = std::string(follow.name) + " right behind SHIFT";
    const uint64_t senses = h.fuse().sense_reads;
    const std::vector<ApbBfm::Transfer> pair = behind(h, kChainShift, {{true, follow.addr, follow.data}});
    check(served(pair[0]) && rejected(pair[1]), "%s: accepted %d, refused %d", when.c_str(), served(pair[0]),
          rejected(pair[1]));
    bench.model.shift();
    poll_chain_idle(h, 4 * chain::rotation_busy(length));
    check(h.fuse().sense_reads == senses, "%s: the fuse macro was sensed", when.c_str());
    bench.expect_registers(when);
  }
  expect_quiet(*seen, "commands right behind SHIFT");
  bench.expect_applied("commands right behind SHIFT");

  // Commands from APB served R cycles behind a TAP CAPTURE or UPDATE
  // An APB read ahead of the command holds the register file while the TAP access
  // arrives, so the TAP is served next and the command exactly R cycles after it. A
  // START or fuse READ is then judged against the last busy cycle of the chain.
  const uint64_t spacing = apb_back_to_back(h);
  auto tap_between = [&](uint32_t tap_addr, uint32_t tap_data, uint64_t delay, const ApbBfm::Transfer& item) {
    h.tap().launch_parked(true, tap_addr, tap_data);
    h.tap().unpark();
    h.clock(delay);
    const size_t ahead = h.apb().post({false, kId});
    const size_t index = h.apb().post(item);
    h.apb().wait_idle();
    const RegResult tap = TapBfm::decode(poll_response(h));
    const ApbBfm::Transfer follow = h.apb().results()[index];
    const bool between = follow.end_cycle - h.apb().results()[ahead].end_cycle > spacing;
    return std::make_tuple(tap, follow, between);
  };
  std::vector<uint64_t> delays;
  for (uint64_t delay = 0; delay < 40; ++delay) {
    const auto [tap, follow, between] = tap_between(kIrqEn, 0, delay, {false, kId});
    check(tap.ok() && served(follow), "TAP IRQ_EN write %llu cycles ahead of an APB read pair: %s",
          static_cast<unsigned long long>(delay), response_text(tap).c_str());
    if (between) delays.push_back(delay);
  }
  check(!delays.empty(), "no APB delay puts the TAP access between two APB reads");
  if (delays.empty()) return;
  const uint64_t delay = delays[delays.size() / 2];
  note("TAP access served between the APB pair for %zu delays from %llu, %llu used", delays.size(),
       static_cast<unsigned long long>(delays.front()), static_cast<unsigned long long>(delay));

  const std::shared_ptr<Activity> cross = watch_activity(h);
  for (const uint32_t command : {kCapture, kChainUpdate}) {
    for (const Target& follow : commands) {
      const std::string when = std::string("APB ") + follow.name + " R cycles behind a TAP " +
                               chain_command_name(command);
      const uint64_t senses = h.fuse().sense_reads;
      const auto [tap, item, between] = tap_between(kChainCtrl, command, delay, {true, follow.addr, follow.data});
      check(tap.ok() && between, "%s: TAP %s, served between the APB pair %d", when.c_str(),
            response_text(tap).c_str(), between);
      perform(command);
      const bool chain_command = follow.addr == kChainCtrl;
      check(chain_command ? served(item) : rejected(item), "%s: accepted %d, refused %d", when.c_str(), served(item),
            rejected(item));
      if (chain_command && follow.data == kChainShift) bench.model.shift();
      if (chain_command && follow.data == kChainReplace) bench.model.replace();
      poll_chain_idle(h, 4 * chain::rotation_busy(length));
      check(h.fuse().sense_reads == senses, "%s: the fuse macro was sensed", when.c_str());
      bench.expect_registers(when);
      bench.expect_applied(when);
    }
  }
  check(cross->busy == 0 && cross->fuse == 0, "APB commands behind a TAP CAPTURE or UPDATE: %llu cycles busy, %llu "
        "with a fuse strobe", static_cast<unsigned long long>(cross->busy),
        static_cast<unsigned long long>(cross->fuse));
}

// PROGRAM of `records` records: a scan like a load, then every word read before and
// after its pulses, at most 39 pulses each with a low cycle between them, and one
// rotation of the chain
uint64_t program_bound(const fuse::LoadResult& scan, uint32_t records, uint32_t sense, uint32_t pulse,
                       uint32_t length) {
  const uint64_t words = 4ull * records + 4;  // the segment and a voided word ahead of it
  const uint64_t per_word = 2ull * (std::max(sense, 1u) + 3) + 39ull * (std::max(pulse, 1u) + 2);
  return fuse::load_cycles(scan, sense, 0, length) + words * per_word + length + 4ull * records + 8;
}

void window_kept(ChainBench& bench) {
  Harness& h = *bench.h;
  const uint32_t length = chain_length(h);
  const std::vector<fuse::InstSpares> spares = fuse_spares(h);
  set_fuse_timing(h, 1, 2, 0);
  fuse::Image image;
  image.append(random_segment(h, bench.rng));
  const fuse::LoadResult loaded = fuse::load(image.raw, spares);
  check(loaded.image == fuse::LoadResult::Class::kGood, "model: image not good (%s)", loaded.reason.c_str());
  h.fuse().array = image.raw;

  // The window from a SHIFT of instance 5, with its flag set
  bench.expect_segment(5, "SHIFT of instance 5");
  const RepairWord window = bench.model.window();
  auto expect_kept = [&](const char* when, uint32_t status) {
    check(read_ok(h, Master::kApb, kChainInst) == 5, "%s: CHAIN_INST %u, expected 5", when,
          read_ok(h, Master::kApb, kChainInst));
    const RepairWord seen = read_window(h);
    check(same_word(seen, window), "%s: window %s, expected %s", when, text_of(seen).c_str(), text_of(window).c_str());
    const uint32_t chain_status = read_ok(h, Master::kApb, kChainStatus);
    check(chain_status == status, "%s: CHAIN_STATUS 0x%x, expected 0x%x", when, chain_status, status);
  };

  // LOAD
  write_ok(h, Master::kApb, kFuseCmd, kCmdLoad);
  check(fuse_quiet(h, 4 * fuse::load_cycles(loaded, 1, 0, length)), "LOAD did not end");
  expect_kept("after a good LOAD", kChainValid);
  const std::vector<RepairWord> applied = applied_words(h);
  for (int i = 0; i < h.num_inst(); ++i) {
    check(same_word(applied[i], loaded.applied[i]), "LOAD: o_mem_repair[%d] %s, expected %s", i,
          text_of(applied[i]).c_str(), text_of(loaded.applied[i]).c_str());
  }

  // Repair-and-retest run, whose hand-over captures and updates
  h.mem(6).add_fault(saf(30, 12, true));
  const RunConfig config = make_config(h, mode_of(kSrcUcode) | kModeRetest, 1u << 6, write_read());
  load_program(h, config);
  const RetestPrediction want = predict_retest(h, config, applied_words(h));
  const uint64_t passes = run_bound(want.test.outcome) + run_bound(want.retest.outcome);
  arm(h, case_bound(passes + 2 * chain::kUpdateBusy + program_bound(loaded, 1, 1, 2, length)));
  const RunResult run = h.run(spec_of(config, 4 * passes));
  compare_fail_counts(h, run, want.retest.outcome, "retest pass");
  check(analysis_valid(h, 5000), "RA_STATUS.valid did not rise after the retest run");
  expect_kept("after a retest run", kChainValid);

  // PROGRAM, which captures of its own when instance 6 qualifies
  const RaVerdict test = want.test.verdict[6];
  const RaVerdict again = want.retest.verdict[6];
  const bool qualifies = (test == RaVerdict::kRepairable || again == RaVerdict::kRepairable) &&
                         test != RaVerdict::kUnrepairable && again != RaVerdict::kUnrepairable;
  write_ok(h, Master::kApb, kFuseCmd, kCmdProgram);
  check(fuse_quiet(h, 2 * program_bound(loaded, 1, 1, 2, length)), "PROGRAM did not end");
  const uint32_t status = read_ok(h, Master::kApb, kFuseStatus);
  check(result_of(status) == (qualifies ? kResOk : kResNothing), "PROGRAM result %u, instance 6 %s", result_of(status),
        qualifies ? "qualifies" : "does not qualify");
  expect_kept("after PROGRAM", qualifies ? kChainValid | kChainCaptured : kChainValid);
}

void test_replace_meets_writes() {
  ChainBench bench(902);
  Harness& h = *bench.h;
  const int n = h.num_inst();
  const uint32_t length = chain_length(h);
  const uint64_t rotations = 3 * replace_offsets(length, apb_back_to_back(h)).size() + 3 * n + 20;
  arm(h, case_bound(rotations * chain::rotation_busy(length) + 4 * fuse::attempt_cycles(1, 1, length) +
                    march_cm_bound(h, 1u << 3)));

  // PREADY of a write posted right after an edge comes `lead` edges later
  const uint64_t posted = h.cycle();
  const uint64_t lead = send(h, {true, kIrqEn, 0}).end_cycle - posted;

  // Segments that differ from one another
  chain_run(h, kCapture, "CAPTURE after reset");
  bench.model.capture(false, std::vector<RaVerdict>(n, RaVerdict::kNotRun), std::vector<RepairWord>(n));
  for (int i = 0; i < n; ++i) {
    const RepairWord word = random_repair(h.shape(i), bench.rng);
    chain_replace(h, static_cast<uint32_t>(i), word);
    bench.model.write_inst(static_cast<uint32_t>(i));
    bench.model.write_window(word);
    bench.model.replace();
  }

  sweep_replace(bench, lead);
  for (int i = 0; i < n; ++i) bench.expect_segment(static_cast<uint32_t>(i), "after the sweep");
  chain_run(h, kChainUpdate, "UPDATE after the sweep");
  bench.model.update();
  bench.expect_applied("UPDATE after the sweep");

  short_commands(bench);
  window_kept(bench);
}

// CASE 3: RESET VALUES AND PORTS IN RESET
// Every register after power-up, after i_rst_n and after i_por_n, each time with
// every writable register at another value and every result register holding a
// result. i_rst_n keeps the applied repair, o_repair_valid, the fuse load bits and
// FUSE_IMAGE, the microcode and the TAP instruction. While a reset is low the ports
// take the values of the ports table, under functional traffic on every instance.
std::map<uint32_t, uint32_t> reset_values(Harness& h, uint32_t irq_status, uint32_t fuse_status,
                                          uint32_t fuse_image) {
  std::map<uint32_t, uint32_t> values;
  for (uint32_t addr = 0; addr < kMapWords; ++addr) {
    if (mapped(addr)) values[addr] = 0;
  }
  values[kId] = kIdValue;
  values[kBuild] = kBuildDefault;
  values[kStatus] = kStReady | (h.repair_valid() ? kStRepairValid : 0u);
  values[kInstSel] = h.all_inst_mask();
  values[kToggleBudget] = 0xFFFF;
  values[kStepBudget] = 0x00100000;
  values[kIrqStatus] = irq_status;
  values[kByteMask] = 0x3FFFF;
  for (uint32_t addr = kRaVerdictLo; addr <= kRetestVerdictHi; ++addr) values[addr] = kAllNotRun;
  values[kFuseStatus] = fuse_status;
  values[kFuseRetry] = kRetryReset;
  values[kFuseSense] = kFuseSenseReset;
  values[kFusePulse] = kFusePulseReset;
  values[kFuseImage] = fuse_image;
  values[kMisrPoly] = kPolyReset;
  values[kRomSel] = (1u << h.num_rom()) - 1;
  for (int i = 0; i < h.num_inst(); ++i) {
    const uint32_t lanes = (static_cast<uint32_t>(h.shape(i).width) + 31) / 32;
    for (uint32_t k = 0; k < lanes; ++k) {
      values[0x200 + 16 * i + k] = 0xFFFFFFFF;
      values[0x208 + 16 * i + k] = 0xFFFFFFFF;
    }
  }
  return values;
}

// Ports compared after every edge while `active`, against the values driven and the
// ports table
struct ResetPorts {
  bool active = false;
  bool power_on = false;
  bool valid_kept = false;
  std::vector<RepairWord> kept;
  std::vector<FnDrive> driven;
  uint64_t rng = 0x7E5E7ull;
  uint64_t edges = 0;
  std::map<std::string, uint64_t> wrong;
};

void compare_reset_ports(Harness& h, ResetPorts& ports) {
  Vcmb_tb_top& dut = h.dut();
  auto count = [&ports](bool bad, const char* what) {
    if (bad) ++ports.wrong[what];
  };
  count(dut.o_busy || dut.o_done || dut.o_fail || dut.o_irq, "o_busy, o_done, o_fail or o_irq high");
  count(dut.o_pready || dut.o_prdata != 0 || dut.o_pslverr, "APB outputs not 0");
  count(dut.o_fuse_sense || dut.o_fuse_pgm || dut.o_fuse_addr != 0 || dut.o_fuse_bit != 0, "fuse outputs not 0");
  count(dut.o_test_mode != 0 || dut.o_rom_test_mode != 0 || dut.o_mem_ecc_bypass != 0,
        "test mode, ROM test mode or ECC bypass high");
  count(dut.o_rom_ce != 0, "o_rom_ce not the functional input");
  count(dut.o_fn_rdata != dut.i_mem_rdata, "o_fn_rdata not i_mem_rdata");
  count(dut.o_fn_rom_rdata != dut.i_rom_rdata, "o_fn_rom_rdata not i_rom_rdata");
  count(dut.o_repair_valid != (!ports.power_on && ports.valid_kept), "o_repair_valid");
  for (int i = 0; i < h.num_inst(); ++i) {
    const MemPort& port = h.mem_port(i);
    const RepairWord want = ports.power_on ? RepairWord{} : ports.kept[i];
    count(!same_word(port.repair, want), "o_mem_repair");
    if (ports.edges == 0) continue;
    const FnDrive& was = ports.driven[i];
    bool same = port.ce == was.ce && port.we == was.we && port.addr == was.addr;
    if (was.we) same = same && port.wdata == was.wdata && port.wmask == was.wmask;
    count(!same, "memory port not the functional inputs");
  }
}

void drive_functional(Harness& h, ResetPorts& ports) {
  for (int i = 0; i < h.num_inst(); ++i) {
    const InstShape& shape = h.shape(i);
    const Bits ones = Bits::ones(static_cast<int>(shape.width));
    FnDrive drive;
    const uint64_t pick = splitmix(ports.rng);
    drive.ce = (pick & 1) != 0;
    drive.we = (pick & 2) != 0;
    drive.addr = static_cast<uint32_t>((pick >> 8) % shape.depth);
    for (uint64_t& part : drive.wdata.w) part = splitmix(ports.rng);
    for (uint64_t& part : drive.wmask.w) part = splitmix(ports.rng);
    drive.wdata = drive.wdata & ones;
    drive.wmask = drive.wmask & ones;
    h.fn(i) = drive;
    ports.driven[i] = drive;
  }
}

std::shared_ptr<ResetPorts> watch_reset_ports(Harness& h) {
  auto ports = std::make_shared<ResetPorts>();
  ports->driven.resize(h.num_inst());
  h.add_monitor([ports](Harness& edge) {
    if (!ports->active) return;
    compare_reset_ports(edge, *ports);
    drive_functional(edge, *ports);
    ++ports->edges;
  });
  return ports;
}

// Holds a reset low for 12 edges with the ports watched from its second edge low to
// the edge after its release, then stops the functional traffic
void pulse_reset(Harness& h, ResetPorts& ports, bool power_on, const std::string& when) {
  ports.power_on = power_on;
  ports.kept = applied_words(h);
  ports.valid_kept = h.repair_valid();
  ports.wrong.clear();
  ports.edges = 0;
  if (power_on) h.set_por_n(false);
  else h.set_rst_n(false);
  h.clock(1);
  ports.active = true;
  h.clock(12);
  if (power_on) h.set_por_n(true);
  else h.set_rst_n(true);
  h.clock(1);
  ports.active = false;
  for (int i = 0; i < h.num_inst(); ++i) h.fn(i) = FnDrive{};
  h.clock(2);
  for (const auto& [what, cycles] : ports.wrong) {
    check(false, "%s: %s in %llu of %llu cycles", when.c_str(), what.c_str(), static_cast<unsigned long long>(cycles),
          static_cast<unsigned long long>(ports.edges));
  }
  check(ports.edges >= 12, "%s: ports watched in %llu cycles only", when.c_str(),
        static_cast<unsigned long long>(ports.edges));
}

// Values other than the reset value in every writable register. UCODE_HI stores at
// entry 63, which no program here reaches.
void write_other_values(Harness& h) {
  write_ok(h, Master::kApb, kUcodeAddr, 63);
  write_ok(h, Master::kApb, kUcodeLo, 0);
  write_ok(h, Master::kApb, kUcodeHi, 0x1234);
  const std::pair<uint32_t, uint32_t> writes[] = {
      {kMode, 0x0001F80D},    {kInstSel, 0x5A},     {kToggleBudget, 0x1234}, {kStepBudget, 0xDEADBEEF},
      {kUcodeAddr, 0x2A},     {kUcodeLo, 0xA5C3F00F}, {kIrqEn, 0x5},          {kByteMask, 0x2A5A5},
      {kChainInst, 5},        {kChainWord, 0x11111111}, {kChainWord + 1, 0x2222}, {kChainWord + 2, 0x333},
      {kFuseRetry, 0x0A05},   {kFuseSense, 0x33},   {kFusePulse, 0x1234},    {kFuseAddr, 0x77},
      {kMisrPoly, 0x82608EDB}, {kRomSel, 0},     {kRomExp, 0x12345678},
  };
  for (const auto& [addr, value] : writes) write_ok(h, Master::kApb, addr, value);
}

void test_reset_values() {
  auto h = make_harness(903, case_bound(0));
  const std::vector<fuse::InstSpares> spares = fuse_spares(*h);
  const uint32_t length = chain_length(*h);
  uint64_t rng = 0xE5E7ull;
  const std::shared_ptr<ResetPorts> ports = watch_reset_ports(*h);

  // After power-up with a blank array
  const fuse::LoadResult blank = fuse::load(h->fuse().array, spares);
  compare_map(read_map(*h), reset_values(*h, kIrqFuse, load_status(blank, 1), blank.fuse_image_reg()),
              "after power-up");

  // A good image with records for instances 1 and 5
  fuse::Image image;
  image.append({{1, random_repair(h->shape(1), rng)}, {5, random_repair(h->shape(5), rng)}});
  const fuse::LoadResult loaded = fuse::load(image.raw, spares);
  check(loaded.image == fuse::LoadResult::Class::kGood, "model: image not good (%s)", loaded.reason.c_str());

  h->mem(3).add_fault(saf(40, 2, true));
  const RunConfig config = make_config(*h, mode_of(kSrcUcode), 1u << 3, write_read());
  const RunOutcome want = predict(*h, config);
  const uint64_t rom_run = h->rom_shape(0).depth + h->fabric_lat() + 15;
  arm(*h, case_bound(4 * run_bound(want) + rom_run + 3 * fuse::load_cycles(loaded, 1, 0, length) +
                     fuse::load_cycles(loaded, kFuseSenseReset, kRetryReset, length) + 8 * chain::kCaptureBusy +
                     2 * chain::rotation_busy(length)));

  // Results in every result register
  auto fill = [&](const std::string& when) {
    set_fuse_timing(*h, 1, 2, 0);
    h->fuse().array = image.raw;
    write_ok(*h, Master::kApb, kFuseCmd, kCmdLoad);
    check(fuse_quiet(*h, 2 * fuse::load_cycles(loaded, 1, 0, length)), "%s: LOAD did not end", when.c_str());
    write_ok(*h, Master::kApb, kFuseAddr, 0);
    write_ok(*h, Master::kApb, kFuseCmd, kCmdRead);
    check(fuse_quiet(*h, 2000), "%s: READ did not end", when.c_str());
    check(read_ok(*h, Master::kApb, kFuseRdata) == static_cast<uint32_t>(image.raw[0]), "%s: READ of word 0",
          when.c_str());

    write_ok(*h, Master::kApb, kRomSel, 1);
    write_ok(*h, Master::kApb, kRomExp, 1);
    const RunResult rom = h->run(spec_of(make_config(*h, mode_of(kSrcRom), 0), 4 * rom_run));
    check(!rom.timeout && (rom.status & kStFail), "%s: ROM run STATUS 0x%08x", when.c_str(), rom.status);

    load_program(*h, config);
    const RunResult run = h->run(spec_of(config, 4 * run_bound(want)));
    compare_fail_counts(*h, run, want, (when + ": run").c_str());
    check(analysis_valid(*h, 5000), "%s: RA_STATUS.valid did not rise", when.c_str());
    chain_run(*h, kCapture, when + ": CAPTURE");
    write_ok(*h, Master::kApb, kChainInst, 5);
    chain_run(*h, kChainShift, when + ": SHIFT");
    write_other_values(*h);
    check(h->tap().reg_access(false, kId, 0).ok(), "%s: TAP read of ID", when.c_str());
    h->fuse().sense_cycles = kFuseSenseReset;
  };

  // i_rst_n alone
  fill("before i_rst_n");
  const uint32_t load_bits = read_ok(*h, Master::kApb, kFuseStatus) & kLoadBits;
  const uint32_t image_reg = read_ok(*h, Master::kApb, kFuseImage);
  check(load_bits == load_status(loaded, 1) && image_reg == loaded.fuse_image_reg(),
        "LOAD: FUSE_STATUS bits 0x%03x FUSE_IMAGE 0x%08x, model 0x%03x 0x%08x", load_bits, image_reg,
        load_status(loaded, 1), loaded.fuse_image_reg());
  pulse_reset(*h, *ports, false, "i_rst_n");
  h->clock(4);
  compare_map(read_map(*h), reset_values(*h, 0, load_bits, image_reg), "after i_rst_n");
  check(h->repair_valid(), "o_repair_valid dropped by i_rst_n");
  const std::vector<RepairWord> applied = applied_words(*h);
  for (int i = 0; i < h->num_inst(); ++i) {
    check(same_word(applied[i], loaded.applied[i]), "after i_rst_n: o_mem_repair[%d] %s, expected %s", i,
          text_of(applied[i]).c_str(), text_of(loaded.applied[i]).c_str());
  }

  // The TAP keeps REGACC selected, so no IR scan comes before this access
  check(h->tap().current_ir() == 0x8, "the bus model left REGACC");
  const RegResult tap = h->tap().reg_access(false, kId, 0);
  check(tap.ok() && tap.rdata == kIdValue, "TAP read of ID after i_rst_n without an IR scan: %s",
        response_text(tap).c_str());
  const RunResult kept = h->run(spec_of(config, 4 * run_bound(want)));
  compare_fail_counts(*h, kept, want, "microcode run after i_rst_n");

  // i_por_n alone, with the image still in the array
  fill("before i_por_n");
  pulse_reset(*h, *ports, true, "i_por_n");
  h->wait_repair_load();
  std::map<uint32_t, uint32_t> after_load = reset_values(*h, kIrqFuse, load_status(loaded, 1), loaded.fuse_image_reg());
  after_load[kChainStatus] = kChainValid;
  compare_map(read_map(*h), after_load, "after i_por_n and the load of a good image");
  check(h->repair_valid(), "o_repair_valid low after the power-on load of a good image");
  const std::vector<RepairWord> reloaded = applied_words(*h);
  for (int i = 0; i < h->num_inst(); ++i) {
    check(same_word(reloaded[i], loaded.applied[i]), "after i_por_n: o_mem_repair[%d] %s, expected %s", i,
          text_of(reloaded[i]).c_str(), text_of(loaded.applied[i]).c_str());
  }
  const RunResult again = h->run(spec_of(config, 4 * run_bound(want)));
  compare_fail_counts(*h, again, want, "microcode run after i_por_n");
}

// CASE 4: TEST MODE OVER GROUPS, STOPS, PASSES AND ENDINGS
// o_test_mode of every selected instance rises once within two cycles of the START
// and falls within two cycles of done, however the run is split or ends: over
// several groups, across stops, across the hand-over of a retest run, and at an
// error or an ABORT. Unselected ports stay functional, and functional writes to a
// port in test mode must not land, which the fail counts against the model show.
// The next group's first access and done keep at least the distance from the last
// access before them that the slot latencies give.
struct ModeWatch {
  bool armed = false;
  uint32_t sel = 0;
  uint64_t rng = 0x70DEull;
  uint64_t busy_rise = 0;
  uint64_t done_rise = 0;
  bool busy = false;
  bool done = false;
  std::vector<int> rises;
  std::vector<uint64_t> rise;
  std::vector<uint64_t> fall;
  std::vector<bool> mode;
  std::vector<uint64_t> first_access;
  std::vector<uint64_t> last_access;
  std::vector<FnDrive> driven;
  uint64_t not_functional = 0;
  uint64_t unselected_high = 0;
  uint64_t ignored_writes = 0;  // functional writes driven into a port in test mode

  void start(int instances, uint32_t selection) {
    *this = ModeWatch();
    sel = selection;
    rises.assign(instances, 0);
    rise.assign(instances, 0);
    fall.assign(instances, 0);
    mode.assign(instances, false);
    first_access.assign(instances, 0);
    last_access.assign(instances, 0);
    driven.assign(instances, FnDrive{});
    armed = true;
  }
};

FnDrive random_drive(const InstShape& shape, uint64_t& rng, bool write) {
  const Bits ones = Bits::ones(static_cast<int>(shape.width));
  FnDrive drive;
  const uint64_t pick = splitmix(rng);
  drive.ce = write || (pick & 1) != 0;
  drive.we = write || (pick & 2) != 0;
  drive.addr = static_cast<uint32_t>((pick >> 8) % shape.depth);
  for (uint64_t& part : drive.wdata.w) part = splitmix(rng);
  drive.wdata = drive.wdata & ones;
  drive.wmask = ones;
  return drive;
}

void sample_modes(Harness& edge, ModeWatch& w) {
  const uint64_t cycle = edge.cycle();
  if (edge.busy() && !w.busy && w.busy_rise == 0) w.busy_rise = cycle;
  if (edge.done() && !w.done && w.busy_rise != 0 && w.done_rise == 0) w.done_rise = cycle;
  w.busy = edge.busy();
  w.done = edge.done();
  for (int i = 0; i < edge.num_inst(); ++i) {
    const bool selected = (w.sel >> i) & 1u;
    const MemPort& port = edge.mem_port(i);
    const FnDrive& was = w.driven[i];
    if (!port.test_mode) {
      bool same = port.ce == was.ce && port.we == was.we && port.addr == was.addr;
      if (was.we) same = same && port.wdata == was.wdata && port.wmask == was.wmask;
      w.not_functional += !same;
    } else if (port.ce) {
      if (w.first_access[i] == 0) w.first_access[i] = cycle;
      w.last_access[i] = cycle;
    }
    const bool mode = edge.test_mode(i);
    if (mode && !w.mode[i] && ++w.rises[i] == 1) w.rise[i] = cycle;
    if (!mode && w.mode[i]) w.fall[i] = cycle;
    w.mode[i] = mode;
    w.unselected_high += mode && !selected;

    // Writes on every port in test mode, and traffic on unselected ports while busy
    FnDrive drive;
    if (mode) drive = random_drive(edge.shape(i), w.rng, true);
    w.ignored_writes += mode;
    if (!mode && !selected && edge.busy()) drive = random_drive(edge.shape(i), w.rng, false);
    edge.fn(i) = drive;
    w.driven[i] = drive;
  }
}

void check_modes(Harness& h, const ModeWatch& w, const std::vector<uint32_t>& groups, const char* run,
                 bool drained_end) {
  check(w.busy_rise != 0 && w.done_rise > w.busy_rise, "%s: o_busy rose at %llu, o_done at %llu", run,
        static_cast<unsigned long long>(w.busy_rise), static_cast<unsigned long long>(w.done_rise));
  check(w.not_functional == 0, "%s: %llu cycles with a port out of test mode that is not functional", run,
        static_cast<unsigned long long>(w.not_functional));
  check(w.unselected_high == 0, "%s: %llu cycles with an unselected instance in test mode", run,
        static_cast<unsigned long long>(w.unselected_high));
  for (int i = 0; i < h.num_inst(); ++i) {
    if (!((w.sel >> i) & 1u)) continue;
    const long long rise = static_cast<long long>(w.rise[i]) - static_cast<long long>(w.busy_rise);
    const long long fall = static_cast<long long>(w.fall[i]) - static_cast<long long>(w.done_rise);
    check(w.rises[i] == 1 && rise >= 0 && rise <= 2 && w.fall[i] != 0 && fall >= 0 && fall <= 2,
          "%s: o_test_mode[%d] rose %d times, first %lld cycles after o_busy, fell %lld cycles after o_done", run, i,
          w.rises[i], rise, fall);
    check(w.last_access[i] == 0 || w.last_access[i] <= w.fall[i], "%s: instance %d accessed after test mode fell",
          run, i);
  }

  int rise_most = 0;
  int fall_most = 0;
  for (int i = 0; i < h.num_inst(); ++i) {
    if (!((w.sel >> i) & 1u)) continue;
    rise_most = std::max(rise_most, static_cast<int>(w.rise[i] - w.busy_rise));
    fall_most = std::max(fall_most, static_cast<int>(w.fall[i] - w.done_rise));
  }
  note("%s: o_test_mode from S + %d to D + %d at the latest over %llu cycles, %llu functional writes ignored", run,
       rise_most, fall_most, static_cast<unsigned long long>(w.done_rise - w.busy_rise),
       static_cast<unsigned long long>(w.ignored_writes));

  // Groups take their slots in turn. Slot t reaches the memory in t + FABRIC_LAT + 6 -
  // read_lat, its group drains in e >= t + FABRIC_LAT + 11, and the next group's
  // first slot and done come no earlier than e + 2. So the next group's first access
  // follows the last one of the group before by at least FABRIC_LAT + 13 plus the
  // difference of their read latencies, and done rises at least 7 + read_lat cycles
  // after the last access, which shows as 6 + read_lat edges at the pins.
  const int64_t fabric = h.fabric_lat();
  auto latencies = [&h](uint32_t group, bool lowest) {
    uint32_t pick = lowest ? 3u : 1u;
    for (int i = 0; i < h.num_inst(); ++i) {
      if (!((group >> i) & 1u)) continue;
      pick = lowest ? std::min(pick, h.shape(i).read_lat) : std::max(pick, h.shape(i).read_lat);
    }
    return static_cast<int64_t>(pick);
  };
  uint64_t previous_last = 0;
  uint32_t previous_group = 0;
  std::string gaps;
  for (const uint32_t group : groups) {
    uint64_t first = UINT64_MAX;
    uint64_t last = 0;
    for (int i = 0; i < h.num_inst(); ++i) {
      if (!((group >> i) & 1u) || w.first_access[i] == 0) continue;
      first = std::min(first, w.first_access[i]);
      last = std::max(last, w.last_access[i]);
    }
    if (last == 0) continue;
    check(first > previous_last, "%s: group 0x%02x accessed from %llu, the group before until %llu", run, group,
          static_cast<unsigned long long>(first), static_cast<unsigned long long>(previous_last));
    if (previous_last != 0) {
      const int64_t gap = static_cast<int64_t>(first) - static_cast<int64_t>(previous_last);
      const int64_t least = fabric + 13 + latencies(previous_group, true) - latencies(group, false);
      check(gap >= least, "%s: group 0x%02x first accessed %lld cycles after the group before, at least %lld", run,
            group, static_cast<long long>(gap), static_cast<long long>(least));
      gaps += " " + std::to_string(gap) + " (at least " + std::to_string(least) + ")";
    }
    previous_last = last;
    previous_group = group;
  }
  if (!gaps.empty()) note("%s: group changes between accesses:%s", run, gaps.c_str());
  if (drained_end && previous_last != 0) {
    const int64_t after = static_cast<int64_t>(w.done_rise) - static_cast<int64_t>(previous_last);
    const int64_t least = 6 + latencies(previous_group, true);
    check(after >= least, "%s: o_done rose %lld edges after the last access, at least %lld", run,
          static_cast<long long>(after), static_cast<long long>(least));
    note("%s: o_done %lld edges after the last access, at least %lld", run, static_cast<long long>(after),
         static_cast<long long>(least));
  }
}

// Resumes every stop after `pause` cycles until done, returns the stops
uint32_t resume_stops(Harness& h, uint64_t pause, uint64_t cycles) {
  uint32_t stops = 0;
  const uint64_t limit = h.cycle() + cycles;
  while (h.cycle() < limit && !(h.done() && !h.busy())) {
    if (!(read_ok(h, Master::kApb, kStatus) & kStStopped)) continue;
    ++stops;
    h.clock(pause);
    check(h.resume(Master::kApb).ok(), "RESUME refused at stop %u", stops);
  }
  return stops;
}

void test_mode_endings() {
  auto h = make_harness(904, case_bound(0));
  const int n = h->num_inst();
  auto watch = std::make_shared<ModeWatch>();
  h->add_monitor([watch](Harness& edge) {
    if (watch->armed) sample_modes(edge, *watch);
  });
  auto disarm = [&] {
    h->clock(6);
    watch->armed = false;
    for (int i = 0; i < n; ++i) h->fn(i) = FnDrive{};
    h->clock(2);
  };
  h->mem(1).add_fault(saf(700, 9, true));
  h->mem(6).add_fault(saf(30, 12, true));
  h->mem(3).add_fault(saf(100, 2, true));
  h->mem(4).add_fault(saf(200, 17, false));

  const uint32_t split = 0x4E;  // a budget of 12 gives {1} and {2, 3, 6}
  const RunConfig groups = make_config(*h, mode_of(kSrcUcode), split, write_read(), 12);
  const std::vector<uint64_t> erroring = {element(false, false, kLinear, 0, {kW0}),
                                          element(false, false, kLinear, 0, {kR0}), illegal_opcode()};
  const RunConfig error_config = make_config(*h, mode_of(kSrcUcode), split, erroring, 12);
  const RunConfig stops = make_config(*h, mode_of(kSrcUcode) | stop_bits(0), 0x48, write_read());
  const RunConfig retest = make_config(*h, mode_of(kSrcUcode) | kModeRetest, 0x50, write_read());
  const RunOutcome groups_want = predict(*h, groups);
  check(groups_want.groups.size() == 2, "model: %zu groups, expected 2", groups_want.groups.size());
  arm(*h, case_bound(4 * run_bound(groups_want) + 2 * run_bound(predict(*h, stops)) +
                     3 * run_bound(predict(*h, make_config(*h, mode_of(kSrcUcode), 0x50, write_read())))));

  // Two groups
  load_program(*h, groups);
  watch->start(n, split);
  RunResult result = h->run(spec_of(groups));
  disarm();
  compare_fail_counts(*h, result, groups_want, "two groups");
  check_modes(*h, *watch, groups_want.groups, "two groups", true);

  // Stops after every record, each held for 64 cycles
  const RunOutcome stops_want = predict(*h, stops);
  watch->start(n, stops.inst_sel);
  check(!h->start(spec_of(stops)), "START in stop mode refused");
  const uint32_t stopped = resume_stops(*h, 64, 4 * run_bound(stops_want) + 100000);
  result = h->wait_done(1000, h->cycle());
  disarm();
  compare_fail_counts(*h, result, stops_want, "stop mode");
  check(stopped == stops_want.log.stops && stopped >= 2, "%u stops, model %u", stopped, stops_want.log.stops);
  check_modes(*h, *watch, stops_want.groups, "stop mode", true);

  // Repair and retest
  const RetestPrediction retest_want = predict_retest(*h, retest, applied_words(*h));
  watch->start(n, retest.inst_sel);
  result = h->run(spec_of(retest, 4 * run_bound(retest_want.test.outcome) + 20000));
  disarm();
  compare_fail_counts(*h, result, retest_want.retest.outcome, "retest pass");
  check_modes(*h, *watch, retest_want.retest.outcome.groups, "retest run", true);

  // An error in the first group
  load_program(*h, error_config);
  const RunOutcome error_want = predict(*h, error_config);
  watch->start(n, split);
  result = h->run(spec_of(error_config));
  disarm();
  check(result.err_code == kErrIllegal && error_want.err_code == kErrIllegal, "error run code %u, model %u",
        result.err_code, error_want.err_code);
  compare_fail_counts(*h, result, error_want, "error in the first group");
  check_modes(*h, *watch, error_want.groups, "error ending", false);

  // ABORT once the second group has started
  load_program(*h, groups);
  watch->start(n, split);
  check(!h->start(spec_of(groups)), "START refused");
  check(h->run_until([&] { return watch->first_access[6] != 0; }, 4 * run_bound(groups_want)),
        "the second group never started");
  h->clock(100);
  write_ok(*h, Master::kApb, kCtrl, kAbort);
  check(wait_run_end(*h, 2000), "ABORT did not end the run");
  disarm();
  check((read_ok(*h, Master::kApb, kStatus) & kStAborted) != 0, "aborted not set");
  check_modes(*h, *watch, groups_want.groups, "ABORT ending", false);
}

// CASE 5: REGISTER MAP
// Every word address over APB: the mapped ones read without error, the others are
// refused with PRDATA 0. A write to any unmapped address, with one command bit or
// with every bit set, is refused and changes nothing, so no hole aliases a command
// register. Spot checks of each hole over the TAP.
void test_register_map() {
  auto h = make_harness(905, case_bound(0));
  const std::shared_ptr<Activity> seen = watch_activity(*h);
  const std::map<uint32_t, uint32_t> before = read_map(*h);
  for (const uint32_t addr : {kCtrl, kChainCtrl, kFuseCmd}) {
    check(before.at(addr) == 0, "write-only 0x%03x reads 0x%x", addr, before.at(addr));
  }
  for (uint32_t i = static_cast<uint32_t>(h->num_inst()); i < 32; ++i) {
    check(before.at(kFailCount + i) == 0, "FAIL_COUNT[%u] past the instances reads 0x%x", i, before.at(kFailCount + i));
  }
  for (uint32_t r = static_cast<uint32_t>(h->num_rom()); r < 4; ++r) {
    check(before.at(kRomSig + r) == 0 && before.at(kRomExp + r) == 0, "ROM_SIG or ROM_EXP[%u] past the ROMs not 0", r);
  }

  int wrong = 0;
  int holes = 0;
  for (uint32_t addr = 0; addr < kMapWords; ++addr) {
    const ApbBfm::Transfer item = send(*h, {false, addr});
    const bool good = mapped(addr) ? served(item) && item.rdata == before.at(addr) : rejected(item);
    holes += !mapped(addr);
    if (!good && ++wrong <= 12) {
      check(false, "read of 0x%03x (%s): PSLVERR %d data 0x%08x", addr, mapped(addr) ? "mapped" : "unmapped",
            item.slverr, item.rdata);
    }
  }
  for (uint32_t addr = 0; addr < kMapWords; ++addr) {
    if (mapped(addr)) continue;
    for (const uint32_t value : {0x1u, 0x2u, 0x8u, 0xFFFFFFFFu}) {
      const ApbBfm::Transfer item = send(*h, {true, addr, value});
      if (!rejected(item) && ++wrong <= 12) {
        check(false, "write of 0x%x to unmapped 0x%03x: PSLVERR %d", value, addr, item.slverr);
      }
    }
  }
  h->clock(40);
  expect_quiet(*seen, "writes to unmapped addresses");
  compare_map(read_map(*h), before, "after writes to unmapped addresses");

  for (const uint32_t addr : {0x015u, 0x043u, 0x05Fu, 0x065u, 0x073u, 0x077u, 0x0BFu, 0x0C9u, 0x0E3u, 0x0F0u, 0x180u,
                              0x1FFu}) {
    expect_read_refused(*h, Master::kTap, addr);
    expect_write_refused(*h, Master::kTap, addr, 0x1, "(unmapped)");
  }
  expect_quiet(*seen, "TAP accesses to unmapped addresses");

  // Reserved command bits: no command bit set does nothing, and CHAIN_CTRL looks at
  // bits 3:0 only
  for (const auto& [addr, value] : {std::pair{kCtrl, 0x0u}, std::pair{kCtrl, 0x8u}, std::pair{kChainCtrl, 0x10u},
                                     std::pair{kChainCtrl, 0xF0u}}) {
    check(served(send(*h, {true, addr, value})), "write of 0x%x to 0x%03x refused", value, addr);
  }
  h->clock(20);
  expect_quiet(*seen, "command writes without a command bit");
  compare_map(read_map(*h), before, "after command writes without a command bit");
  check(served(send(*h, {true, kChainCtrl, 0x10u | kCapture})), "CHAIN_CTRL 0x11 refused");
  poll_chain_idle(*h, 100);
  const uint32_t chain_status = read_ok(*h, Master::kApb, kChainStatus);
  check(chain_status == (kChainCaptured | kChainValid), "CHAIN_CTRL 0x11 left CHAIN_STATUS 0x%x, expected a CAPTURE",
        chain_status);
  note("%d unmapped word addresses of %u", holes, kMapWords);
}

// LOG READOUT
// Records read at every stop and at done, resuming each stop at once
struct StopReadout {
  std::vector<LogWords> records;
  uint32_t stops = 0;
  bool ended = false;
};

StopReadout read_out(Harness& h, uint64_t cycles) {
  StopReadout out;
  const uint64_t limit = h.cycle() + cycles;
  while (h.cycle() < limit) {
    const uint32_t status = read_ok(h, Master::kApb, kStatus);
    const bool finished = (status & kStDone) && !(status & kStBusy);
    if (!finished && !(status & kStStopped)) {
      h.clock(32);
      continue;
    }
    const uint32_t count = read_ok(h, Master::kApb, kLogCount);
    for (uint32_t r = 0; r < count && r < kLogRecords; ++r) out.records.push_back(h.read_log_record(Master::kApb, r, 5));
    if (finished) {
      out.ended = true;
      return out;
    }
    ++out.stops;
    check(h.resume(Master::kApb).ok(), "RESUME refused at stop %u", out.stops);
  }
  return out;
}

void compare_records(const StopReadout& seen, const RunOutcome& want, const char* run) {
  check(seen.ended, "%s: run did not end", run);
  check(seen.records.size() == want.fails.size(), "%s: %zu records read over %u stops, model %zu", run,
        seen.records.size(), seen.stops, want.fails.size());
  int shown = 0;
  for (size_t k = 0; k < seen.records.size() && k < want.fails.size(); ++k) {
    if (seen.records[k] == want.fails[k].words() || ++shown > 6) continue;
    check(false, "%s: record %zu is %s, model %s", run, k, FailRecord::from_words(seen.records[k]).text().c_str(),
          want.fails[k].text().c_str());
  }
}

// CASE 6: FAIL LOG OF A REPAIR-AND-RETEST RUN
// The retest pass starts with a clear slot, so at done the log registers and the
// held records describe the retest pass alone, and the sum of FAIL_COUNT equals its
// LOG_TOTAL plus LOG_OVERFLOW. In count mode the test pass overflows the log first.
// In stop mode the host reads the records at every stop of both passes, and
// LOG_TOTAL counts the retest pass's records released by RESUME as well.
void test_retest_log() {
  auto h = make_harness(909, case_bound(0));

  // Instance 2 has one spare row and no column, so fails on two rows leave it
  // unrepairable and come back in the retest pass. Instances 4 and 6 are repaired.
  h->mem(2).add_fault(saf(8, 3, true));
  h->mem(2).add_fault(saf(400, 9, true));
  h->mem(4).add_fault(saf(100, 20, true));
  h->mem(4).add_fault(saf(300, 41, true));
  h->mem(4).add_fault(saf(301, 41, true));
  h->mem(6).add_fault(saf(77, 30, false));
  const uint32_t sel = (1u << 2) | (1u << 4) | (1u << 6);
  const RunConfig counting = make_config(*h, kMarchCm | kModeRetest, sel);
  const RunConfig stopping_at_4 = make_config(*h, kMarchCm | kModeRetest | stop_bits(3), sel);
  arm(*h, case_bound(8 * march_cm_bound(*h, sel) + 4 * kBlankLoad));

  for (const RunConfig& config : {counting, stopping_at_4}) {
    const bool stopping = stop_mode(config.mode);

    // i_por_n drops the repair of the run before, so both passes differ again
    h->set_por_n(false);
    h->clock(4);
    h->set_por_n(true);
    h->clock(4);
    h->wait_repair_load();
    const char* run = stopping ? "stop mode" : "count mode";
    const RetestPrediction want = predict_retest(*h, config, applied_words(*h));
    const RunOutcome& test = want.test.outcome;
    const RunOutcome& retest = want.retest.outcome;
    check(want.test.verdict[2] == RaVerdict::kUnrepairable && !retest.fails.empty() &&
              retest.fails.size() < test.fails.size(),
          "%s model: instance 2 %s, %zu fails in the test pass and %zu in the retest pass", run,
          ra_verdict_name(want.test.verdict[2]), test.fails.size(), retest.fails.size());
    check(stopping || test.log.log_overflow > 0, "%s model: the test pass does not overflow the log", run);
    check(!stopping || (retest.log.stops > 0 && retest.log.log_total > retest.log.log_count),
          "%s model: the retest pass does not stop, so RESUME releases none of its records", run);

    check(!h->start(spec_of(config)), "%s: START refused", run);
    const StopReadout seen = read_out(*h, 4 * march_cm_bound(*h, sel) + 100000);
    const RunResult result = h->collect();
    compare_fail_counts(*h, result, retest, run);

    // Records read at the stops of the test pass, then those of the retest pass
    RunOutcome expected = retest;
    expected.fails = stopping ? std::vector<FailRecord>(test.fails.begin(),
                                                        test.fails.begin() + test.log.stops * stop_records(config.mode))
                              : retest.log.held;
    if (stopping) expected.fails.insert(expected.fails.end(), retest.fails.begin(), retest.fails.end());
    compare_records(seen, expected, run);

    const uint32_t count = read_ok(*h, Master::kApb, kLogCount);
    const uint32_t overflow = read_ok(*h, Master::kApb, kLogOverflow);
    const uint32_t total = read_ok(*h, Master::kApb, kLogTotal);
    check(count == retest.log.log_count && overflow == retest.log.log_overflow && total == retest.log.log_total,
          "%s: LOG_COUNT %u LOG_OVERFLOW %u LOG_TOTAL %u, retest pass %u %u %u", run, count, overflow, total,
          retest.log.log_count, retest.log.log_overflow, retest.log.log_total);
    uint32_t fails = 0;
    for (const uint32_t item : result.fail_count) fails += item;
    check(fails == total + overflow, "%s: FAIL_COUNT sum %u, LOG_TOTAL plus LOG_OVERFLOW %u", run, fails,
          total + overflow);
    check(analysis_valid(*h, 5000), "%s: RA_STATUS.valid did not rise", run);
    note("%s: %zu fails in the test pass, %zu in the retest pass, %zu records read over %u stops", run,
         test.fails.size(), retest.fails.size(), seen.records.size(), seen.stops);
  }
}

// CASE 7: EIGHT OPERATIONS AND LOOP TAGS IN THE LOG
// An element of eight operations, background loops nested two deep with a repeat
// loop inside, the LFSR pattern, and an element after the loops. Stop mode reads out
// every record, which must equal the model's fail list word for word: the operation
// index up to 7, the iteration of the innermost background loop, the pattern and
// walk index, and the LFSR word, which BG_END steps. A second run counts more than
// 256 background iterations, so the tag iteration wraps.
void test_loop_tags() {
  auto h = make_harness(906, case_bound(0));
  h->mem(3).add_fault(saf(100, 2, true));
  h->mem(3).add_fault("<^/0> 300:5");
  h->mem(6).add_fault(saf(200, 33, false));
  const std::vector<uint64_t> nested = {
      element(false, false, kLinear, 0, {kW0, kR0, kW1, kR1, kSkip1, kIdleOp, kW0, kR0}),
      bg_begin((1u << kChecker) | (1u << kWalkOnes) | (1u << kLfsr), 2),
      rep_begin(1),
      element(true, true, kLinear, 0, {kW1, kR1}),
      rep_end(),
      bg_begin(1u << kWalkZeros, 1),
      element(false, false, kComplement, 0, {kW0, kR0}),
      bg_end(),
      element(false, false, kLinear, 0, {kW1, kR1}),
      bg_end(),
      element(false, true, kPow2, 1, {kW0, kR0}),
      end()};
  const RunConfig first = make_config(*h, mode_of(kSrcUcode) | stop_bits(15), 0x48, nested);
  const RunOutcome first_want = predict(*h, first);

  // The walking patterns give 129 iterations each, 258 in all
  const std::vector<uint64_t> long_loop = {bg_begin((1u << kWalkOnes) | (1u << kWalkZeros), 128),
                                           element(false, false, kLinear, 0, {kW0, kR0}), bg_end(), end()};
  const RunConfig second = make_config(*h, mode_of(kSrcUcode) | stop_bits(15), 0x40, long_loop);
  arm(*h, case_bound(run_bound(first_want) + run_bound(predict(*h, second))));

  bool op7 = false, inner = false, lfsr = false, after = false;
  for (const FailRecord& fail : first_want.fails) {
    op7 |= fail.op == 7;
    inner |= fail.bg.pattern == kWalkZeros && fail.iter != 0;
    lfsr |= fail.bg.pattern == kLfsr;
    after |= fail.pc == 10 && fail.bg.pattern == kSolid && fail.bg.lfsr != kLfsrSeed;
  }
  check(op7 && inner && lfsr && after && first_want.err_code == 0,
        "model: records at op 7 %d, inner loop %d, LFSR pattern %d, after the loops %d, code %u", op7, inner, lfsr,
        after, first_want.err_code);
  load_program(*h, first);
  check(!h->start(spec_of(first)), "START refused");
  const StopReadout first_seen = read_out(*h, 4 * run_bound(first_want) + 200000);
  compare_records(first_seen, first_want, "nested loops");
  const RunResult first_result = h->collect();
  compare_fail_counts(*h, first_result, first_want, "nested loops");
  check(first_result.steps == first_want.steps, "nested loops: STEPS %u, model %u", first_result.steps,
        first_want.steps);
  note("nested loops: %zu records over %u stops", first_seen.records.size(), first_seen.stops);

  const RunOutcome second_want = predict(*h, second);
  bool wrapped = false;
  for (const FailRecord& fail : second_want.fails) wrapped |= fail.bg.pattern == kWalkZeros && fail.bg.walk >= 127;
  check(wrapped, "model: no record from a background iteration past 255");
  load_program(*h, second);
  check(!h->start(spec_of(second)), "START refused");
  const StopReadout second_seen = read_out(*h, 4 * run_bound(second_want) + 400000);
  compare_records(second_seen, second_want, "258 background iterations");
  compare_fail_counts(*h, h->collect(), second_want, "258 background iterations");
  note("258 background iterations: %zu records over %u stops", second_seen.records.size(), second_seen.stops);
}

// CASE 8: GROUPS AT BUDGET 0 AND OVERWEIGHT OF UNSELECTED INSTANCES
// With a budget of 0 every instance is over it, so each selected one runs alone in
// instance order and OVERWEIGHT holds all of them. An instance over the budget that
// is not selected is not flagged.
void test_budget_edges() {
  auto h = make_harness(907, case_bound(0));
  h->mem(2).add_fault(saf(11, 4, true));
  h->mem(3).add_fault(saf(400, 6, true));
  h->mem(6).add_fault(saf(90, 21, false));
  const uint32_t sel = 0x4C;
  const RunConfig config = make_config(*h, mode_of(kSrcUcode), sel, write_read(), 0);
  const RunOutcome want = predict(*h, config);
  arm(*h, case_bound(2 * run_bound(want)));
  check(want.groups == std::vector<uint32_t>({0x04, 0x08, 0x40}) && want.overweight == sel,
        "model: %zu groups, OVERWEIGHT 0x%x", want.groups.size(), want.overweight);
  load_program(*h, config);
  check(!h->start(spec_of(config)), "START refused");
  std::vector<uint32_t> seen;
  while (h->busy() || seen.empty()) {
    const uint32_t group = read_ok(*h, Master::kApb, kGroup);
    if (!h->busy()) break;
    if (seen.empty() || seen.back() != group) seen.push_back(group);
    h->clock(64);
  }
  const RunResult result = h->wait_done(2 * run_bound(want), h->cycle());
  compare_fail_counts(*h, result, want, "budget 0");
  check(seen == want.groups, "budget 0: GROUP showed %zu groups in order, expected 3", seen.size());
  check(read_ok(*h, Master::kApb, kOverweight) == sel && (result.status & kStOverweight),
        "budget 0: OVERWEIGHT 0x%x STATUS 0x%08x", read_ok(*h, Master::kApb, kOverweight), result.status);

  // Instance 5 (weight 24) over a budget of 20
  write_ok(*h, Master::kApb, kToggleBudget, 20);
  write_ok(*h, Master::kApb, kInstSel, h->all_inst_mask() & ~(1u << 5));
  h->clock(h->num_inst() + 4);
  check(read_ok(*h, Master::kApb, kOverweight) == 0 && !(read_ok(*h, Master::kApb, kStatus) & kStOverweight),
        "instance 5 unselected: OVERWEIGHT 0x%x", read_ok(*h, Master::kApb, kOverweight));
  write_ok(*h, Master::kApb, kInstSel, h->all_inst_mask());
  h->clock(h->num_inst() + 4);
  check(read_ok(*h, Master::kApb, kOverweight) == (1u << 5) && (read_ok(*h, Master::kApb, kStatus) & kStOverweight),
        "instance 5 selected: OVERWEIGHT 0x%x", read_ok(*h, Master::kApb, kOverweight));
}

// CASE 9: LOAD ATTEMPTS SATURATE AT 15
// With FUSE_RETRY[3:0] = 15 a load can take 16 attempts, which the 4-bit field
// shows as 15, whether the last attempt is good or corrupt.
void test_attempts_saturate() {
  auto h = make_harness(908, case_bound(0));
  const std::vector<fuse::InstSpares> spares = fuse_spares(*h);
  const uint32_t length = chain_length(*h);
  uint64_t rng = 0xA77Eull;
  fuse::Image image;
  image.append(random_segment(*h, rng));
  const fuse::LoadResult good = fuse::load(image.raw, spares);
  fuse::LoadResult corrupt = good;
  corrupt.image = fuse::LoadResult::Class::kCorrupt;
  arm(*h, case_bound(3 * fuse::load_cycles(corrupt, 1, 15, length)));
  set_fuse_timing(*h, 1, 2, 15);
  h->fuse().array = image.raw;

  struct Case {
    uint32_t bad_reads;
    uint32_t attempts;
    bool applied;
  };
  for (const Case item : {Case{14, 15, true}, Case{15, 15, true}, Case{16, 15, false}}) {
    h->fuse().read_errors[1] = {0x3, item.bad_reads};
    write_ok(*h, Master::kApb, kFuseCmd, kCmdLoad);
    check(fuse_quiet(*h, 2 * fuse::load_cycles(corrupt, 1, 15, length)), "LOAD did not end");
    const uint32_t status = read_ok(*h, Master::kApb, kFuseStatus);
    const bool applied = (status & (1u << 5)) != 0;
    const bool corrupt = (status & (1u << 3)) != 0;
    check(attempts_of(status) == item.attempts && applied == item.applied && corrupt == !item.applied &&
              result_of(status) == (item.applied ? kResOk : kResCorrupt),
          "%u bad reads of word 1: FUSE_STATUS 0x%04x, expected %u attempts, %s", item.bad_reads, status,
          item.attempts, item.applied ? "applied" : "corrupt");
    h->fuse().read_errors.clear();
  }
}

// CASE 10: TCK WHILE I_TRST_N IS LOW
// The TAP ignores TCK while i_trst_n is low, whatever TMS does, and o_tdo_en stays
// low. The first edge after the release moves the controller out of
// Test-Logic-Reset, so TMS 0 and a DR scan read IDCODE. Each pattern below would
// leave a controller that followed TMS away from Test-Logic-Reset.
void test_trst_holds_tap() {
  uint64_t tdo_enabled = 0;
  bool held = false;
  auto h = make_harness(910, case_bound(0));
  h->add_monitor([&](Harness& edge) { tdo_enabled += held && edge.dut().o_tdo_en; });
  const std::vector<std::vector<bool>> patterns = {{false, true, true, false}, {true, false, false, true, false},
                                                   {false, true, false, false, false, false}};
  for (const std::vector<bool>& pattern : patterns) {
    check(h->tap().reg_access(false, kId, 0).ok(), "REGACC read ahead of i_trst_n");
    h->set_trst_n(false);
    held = true;
    for (const bool tms : pattern) h->tap().push(tms, true);
    h->tap().wait_queue();

    // Released between two TCK edges, with TMS 0 queued for the next one
    h->tap().push(false, false);
    h->set_trst_n(true);
    held = false;
    h->tap().wait_queue();
    const uint32_t id = static_cast<uint32_t>(h->tap().dr_scan(0, 32));
    check(id == kIdcode, "after %zu TCK with i_trst_n low: DR scan reads 0x%08x, expected IDCODE", pattern.size(), id);
    h->tap().reset_tms();
  }
  check(tdo_enabled == 0, "o_tdo_en high in %llu cycles with i_trst_n low", static_cast<unsigned long long>(tdo_enabled));
}

// CASE 11: COMMAND WRITES WITH RESERVED BITS
// CTRL acts on bits 2:0, CHAIN_CTRL and FUSE_CMD on bits 3:0. A write with more
// than one of those bits set is refused and changes nothing. The other bits are
// ignored, so one command bit acts whatever else is set, and none does nothing.
// A status read posted right behind each write sees a rotation, a run or a fuse
// command still busy. CAPTURE and UPDATE are busy for fewer cycles than two
// accesses lie apart, so the read right behind sees them finished.
struct Probe {
  ApbBfm::Transfer write;
  ApbBfm::Transfer status;
};

Probe probe(Harness& h, uint32_t addr, uint32_t value, uint32_t status_addr) {
  const size_t write = h.apb().post({true, addr, value});
  const size_t status = h.apb().post({false, status_addr});
  h.apb().wait_idle();
  return {h.apb().results()[write], h.apb().results()[status]};
}

// Refused, or accepted without a command, with the status as before
void expect_no_command(Harness& h, uint32_t addr, const std::vector<uint32_t>& values, bool accepted,
                       uint32_t status_addr, const char* name) {
  const uint32_t before = read_ok(h, Master::kApb, status_addr);
  for (const uint32_t value : values) {
    const Probe seen = probe(h, addr, value, status_addr);
    const bool answered = accepted ? served(seen.write) : rejected(seen.write);
    check(answered && served(seen.status) && seen.status.rdata == before,
          "%s 0x%08x: %s expected, PSLVERR %d, status 0x%x right behind, 0x%x before", name, value,
          accepted ? "accepted" : "refused", seen.write.slverr, seen.status.rdata, before);
  }
}

// Accepted over APB and seen finished right behind
void expect_finished(Harness& h, uint32_t addr, uint32_t value, uint32_t status_addr, uint32_t want,
                     const char* name) {
  const Probe seen = probe(h, addr, value, status_addr);
  check(served(seen.write) && served(seen.status) && seen.status.rdata == want,
        "%s 0x%08x: PSLVERR %d, status 0x%x right behind, 0x%x expected", name, value, seen.write.slverr,
        seen.status.rdata, want);
}

// Accepted over APB and seen busy right behind
void expect_command(Harness& h, uint32_t addr, uint32_t value, uint32_t status_addr, uint32_t busy,
                    const char* name) {
  const Probe seen = probe(h, addr, value, status_addr);
  check(served(seen.write) && served(seen.status) && (seen.status.rdata & busy),
        "%s 0x%08x: PSLVERR %d, status 0x%x right behind, busy expected", name, value, seen.write.slverr,
        seen.status.rdata);
}

const std::vector<uint32_t> kTwoOfFour = {0x3u, 0x5u, 0x6u, 0x9u, 0xAu, 0xCu, 0xFu, 0x13u, 0x8000001Cu, 0xFFFFFFF6u,
                                          0xFFFFFFFFu};
const std::vector<uint32_t> kNoneOfFour = {0x10u, 0x80000000u, 0xFFFFFFF0u};

void chain_bits(ChainBench& bench) {
  Harness& h = *bench.h;
  const int n = h.num_inst();
  const uint32_t length = chain_length(h);
  const std::vector<RaVerdict> none(n, RaVerdict::kNotRun);
  const std::vector<RepairWord> zero(n);

  // Nothing captured yet, so the status stays 0 throughout
  expect_no_command(h, kChainCtrl, kTwoOfFour, false, kChainStatus, "CHAIN_CTRL");
  expect_no_command(h, kChainCtrl, kNoneOfFour, true, kChainStatus, "CHAIN_CTRL");
  expect_write_refused(h, Master::kTap, kChainCtrl, 0xFFFFFFFAu, "(two command bits)");
  check(h.tap().reg_access(true, kChainCtrl, 0x70u).ok(), "CHAIN_CTRL 0x70 via TAP refused");
  bench.expect_registers("CHAIN_CTRL writes with no single command bit");

  bench.model.capture(false, none, zero);
  expect_finished(h, kChainCtrl, 0xFFFFFFF1u, kChainStatus, bench.model.status(), "CAPTURE");
  poll_chain_idle(h, 4 * chain::kCaptureBusy);
  bench.expect_registers("CAPTURE written as 0xFFFFFFF1");

  const RepairWord word = random_repair(h.shape(5), bench.rng);
  write_ok(h, Master::kApb, kChainInst, 5);
  write_window(h, Master::kApb, word);
  bench.model.write_inst(5);
  bench.model.write_window(word);
  expect_command(h, kChainCtrl, 0x000000F8u, kChainStatus, kChainBusy, "REPLACE");
  poll_chain_idle(h, 4 * chain::rotation_busy(length));
  bench.model.replace();
  bench.expect_registers("REPLACE of instance 5 written as 0xF8");

  write_ok(h, Master::kApb, kChainInst, 2);
  bench.model.write_inst(2);
  check(h.tap().reg_access(true, kChainCtrl, 0x80000012u).ok(), "SHIFT 0x80000012 via TAP refused");
  poll_chain_idle(h, 4 * chain::rotation_busy(length));
  bench.model.shift();
  bench.expect_registers("SHIFT of instance 2 written as 0x80000012");
  write_ok(h, Master::kApb, kChainInst, 5);
  bench.model.write_inst(5);
  expect_command(h, kChainCtrl, 0x22u, kChainStatus, kChainBusy, "SHIFT");
  poll_chain_idle(h, 4 * chain::rotation_busy(length));
  bench.model.shift();
  bench.expect_registers("SHIFT of instance 5 written as 0x22");

  // With the chain valid and captured, two command bits still change nothing
  expect_no_command(h, kChainCtrl, kTwoOfFour, false, kChainStatus, "CHAIN_CTRL after the REPLACE");
  bench.expect_registers("two command bits after the REPLACE");
  bench.expect_applied("two command bits after the REPLACE");

  check(bench.model.update(), "model: UPDATE refused");
  expect_finished(h, kChainCtrl, 0xFFFFFFF4u, kChainStatus, bench.model.status(), "UPDATE");
  poll_chain_idle(h, 4 * chain::kUpdateBusy);
  bench.expect_registers("UPDATE written as 0xFFFFFFF4");
  bench.expect_applied("UPDATE written as 0xFFFFFFF4");
}

void fuse_bits(ChainBench& bench) {
  Harness& h = *bench.h;
  const uint32_t length = chain_length(h);
  set_fuse_timing(h, 1, 2, 0);
  fuse::Image image;
  image.append(random_segment(h, bench.rng));
  const fuse::LoadResult loaded = fuse::load(image.raw, fuse_spares(h));
  check(loaded.image == fuse::LoadResult::Class::kGood, "model: image not good (%s)", loaded.reason.c_str());
  h.fuse().array = image.raw;
  const uint64_t senses = h.fuse().sense_reads;

  expect_no_command(h, kFuseCmd, kTwoOfFour, false, kFuseStatus, "FUSE_CMD");
  expect_no_command(h, kFuseCmd, kNoneOfFour, true, kFuseStatus, "FUSE_CMD");
  expect_write_refused(h, Master::kTap, kFuseCmd, 0x8000000Cu, "(two command bits)");
  check(h.tap().reg_access(true, kFuseCmd, 0xF0u).ok(), "FUSE_CMD 0xF0 via TAP refused");
  h.clock(20);
  check(h.fuse().sense_reads == senses, "the fuse macro was sensed after FUSE_CMD writes with no single command");

  // READ of word 1
  // The sense strobe is stretched so that the READ still runs when the read right
  // behind it is performed, six cycles after the READ is accepted
  write_ok(h, Master::kApb, kFuseAddr, 1);
  set_fuse_timing(h, 20, 2, 0);
  expect_command(h, kFuseCmd, 0xFFFFFFF8u, kFuseStatus, kFsBusy, "READ");
  check(fuse_quiet(h, 2000), "READ written as 0xFFFFFFF8 did not end");
  set_fuse_timing(h, 1, 2, 0);
  const uint32_t rdata = read_ok(h, Master::kApb, kFuseRdata);
  const uint32_t status = read_ok(h, Master::kApb, kFuseStatus);
  check(rdata == static_cast<uint32_t>(image.raw[1]) && result_of(status) == kResOk,
        "READ written as 0xFFFFFFF8: FUSE_RDATA 0x%08x, word 1 holds 0x%08x, result %u", rdata,
        static_cast<uint32_t>(image.raw[1]), result_of(status));

  // LOAD, which applies the image
  expect_command(h, kFuseCmd, 0x80000001u, kFuseStatus, kFsBusy, "LOAD");
  check(fuse_quiet(h, 4 * fuse::load_cycles(loaded, 1, 0, length)), "LOAD written as 0x80000001 did not end");
  bench.model.load_clear();
  bench.model.load_good(loaded.applied);
  const uint32_t after_load = read_ok(h, Master::kApb, kFuseStatus);
  check((after_load & kFsApplied) && result_of(after_load) == kResOk,
        "LOAD written as 0x80000001: FUSE_STATUS 0x%04x, expected applied and ok", after_load);
  bench.expect_registers("LOAD written as 0x80000001");
  bench.expect_applied("LOAD written as 0x80000001");

  // RECOVER over a good image has nothing to do
  check(h.tap().reg_access(true, kFuseCmd, 0x00000054u).ok(), "RECOVER 0x54 via TAP refused");
  check(fuse_quiet(h, 4 * fuse::load_cycles(loaded, 1, 0, length)), "RECOVER written as 0x54 did not end");
  const uint32_t after_recover = read_ok(h, Master::kApb, kFuseStatus);
  check(result_of(after_recover) == kResNothing, "RECOVER written as 0x54: result %u, expected nothing to do",
        result_of(after_recover));
  bench.expect_applied("RECOVER written as 0x54");
}

// The run ends aborted, with busy clear
void expect_aborted(Harness& h, const char* when) {
  check(wait_run_end(h, 2000), "%s: the run did not end", when);
  const uint32_t status = read_ok(h, Master::kApb, kStatus);
  check((status & (kStDone | kStAborted | kStBusy)) == (kStDone | kStAborted), "%s: STATUS 0x%08x", when, status);
}

void ctrl_bits(Harness& h) {
  const std::vector<uint32_t> two_of_three = {0x3u, 0x5u, 0x6u, 0x7u, 0xBu, 0xFu, 0x80000003u, 0xFFFFFFFBu,
                                              0xFFFFFFFDu, 0xFFFFFFFEu, 0xFFFFFFFFu};
  const std::vector<uint32_t> none_of_three = {0x8u, 0x10u, 0xFFFFFFF8u};
  const std::shared_ptr<Activity> seen = watch_activity(h);

  // One fail on instance 3
  h.mem(3).add_fault(saf(40, 2, true));
  const RunConfig config = make_config(h, mode_of(kSrcUcode), 1u << 3, write_read());
  load_program(h, config);
  write_ok(h, Master::kApb, kInstSel, config.inst_sel);
  write_ok(h, Master::kApb, kMode, config.mode);
  write_ok(h, Master::kApb, kIrqStatus, 0xF);

  // Idle: no run starts, and an ABORT with other bits set is the ABORT that does nothing
  expect_no_command(h, kCtrl, two_of_three, false, kStatus, "CTRL");
  expect_no_command(h, kCtrl, none_of_three, true, kStatus, "CTRL");
  expect_no_command(h, kCtrl, {0xFFFFFFFAu, 0x0000000Au}, true, kStatus, "CTRL.ABORT while idle");
  expect_write_refused(h, Master::kTap, kCtrl, 0x80000005u, "(two command bits)");
  check(h.tap().reg_access(true, kCtrl, 0xF8u).ok(), "CTRL 0xF8 via TAP refused");
  h.clock(20);
  expect_quiet(*seen, "CTRL writes with no single command bit");
  check(read_ok(h, Master::kApb, kIrqStatus) == 0, "IRQ_STATUS set by CTRL writes with no single command bit");

  // START with other bits set, over both hosts
  RunOutcome want = predict(h, config);
  expect_command(h, kCtrl, 0x9u, kStatus, kStBusy, "START");
  compare_fail_counts(h, h.wait_done(4 * run_bound(want), h.cycle()), want, "START written as 0x9");
  want = predict(h, config);
  check(h.tap().reg_access(true, kCtrl, 0xFFFFFFF9u).ok(), "START 0xFFFFFFF9 via TAP refused");
  compare_fail_counts(h, h.wait_done(4 * run_bound(want), h.cycle()), want, "START written as 0xFFFFFFF9");

  // ABORT with other bits set, after writes with two command bits that the run ignores
  const RunSpec long_run = spec_of(make_config(h, kMarchCm, 1u << 7));
  check(!h.start(long_run), "START of March C- on instance 7 refused");
  h.clock(200);
  for (const uint32_t value : {0xFFFFFFFBu, 0x3u, 0x6u, 0xEu, 0x7u}) {
    check(rejected(send(h, {true, kCtrl, value})), "CTRL 0x%08x while busy not refused", value);
  }
  const uint32_t running = read_ok(h, Master::kApb, kStatus);
  check((running & (kStBusy | kStDone | kStAborted)) == kStBusy, "STATUS 0x%08x after refused CTRL writes", running);
  check(served(send(h, {true, kCtrl, 0xFFFFFFFAu})), "ABORT 0xFFFFFFFA refused");
  expect_aborted(h, "ABORT written as 0xFFFFFFFA");
  check(!h.start(long_run), "START of March C- on instance 7 refused");
  h.clock(200);
  check(h.tap().reg_access(true, kCtrl, 0x8000000Au).ok(), "ABORT 0x8000000A via TAP refused");
  expect_aborted(h, "ABORT written as 0x8000000A");

  // RESUME with other bits set, at each of two stops
  h.mem(3).add_fault(saf(300, 6, true));
  const RunConfig stopping = make_config(h, mode_of(kSrcUcode) | stop_bits(0), 1u << 3, write_read());
  want = predict(h, stopping);
  check(want.log.stops == 2 && want.fails.size() == 2, "model: %u stops and %zu fails, expected 2 and 2",
        want.log.stops, want.fails.size());
  check(!h.start(spec_of(stopping)), "START in stop mode refused");
  const uint64_t limit = 4 * run_bound(want) + 20000;
  for (uint32_t stop = 0; stop < 2 && stop < want.fails.size(); ++stop) {
    check(h.run_until([&h] { return (read_ok(h, Master::kApb, kStatus) & kStStopped) != 0; }, limit),
          "stop %u not reached", stop);
    const LogWords record = h.read_log_record(Master::kApb, 0);
    check(record == want.fails[stop].words(), "stop %u: record %s, model %s", stop,
          FailRecord::from_words(record).text().c_str(), want.fails[stop].text().c_str());
    for (const uint32_t value : {0xFFFFFFFEu, 0x5u, 0x6u, 0x7u}) {
      check(rejected(send(h, {true, kCtrl, value})), "CTRL 0x%08x at stop %u not refused", value, stop);
    }
    const uint32_t stopped = read_ok(h, Master::kApb, kStatus);
    check((stopped & (kStBusy | kStStopped | kStAborted)) == (kStBusy | kStStopped) &&
              read_ok(h, Master::kApb, kLogCount) == 1,
          "stop %u: STATUS 0x%08x after refused CTRL writes", stop, stopped);
    if (stop == 0) check(served(send(h, {true, kCtrl, 0xFFFFFFFCu})), "RESUME 0xFFFFFFFC refused");
    if (stop == 1) check(h.tap().reg_access(true, kCtrl, 0x0000000Cu).ok(), "RESUME 0xC via TAP refused");
  }
  const RunResult result = h.wait_done(limit, h.cycle());
  compare_fail_counts(h, result, want, "stop mode resumed with other CTRL bits set");
  check((result.status & kStAborted) == 0, "stop mode run aborted, STATUS 0x%08x", result.status);
  const uint32_t total = read_ok(h, Master::kApb, kLogTotal);
  check(total == want.log.log_total, "stop mode: LOG_TOTAL %u, model %u", total, want.log.log_total);
}

void test_command_bits() {
  ChainBench bench(911);
  Harness& h = *bench.h;
  const uint32_t length = chain_length(h);
  arm(h, case_bound(4 * chain::rotation_busy(length) + 8 * fuse::attempt_cycles(1, 1, length) +
                    march_cm_bound(h, 1u << 3)));
  chain_bits(bench);
  fuse_bits(bench);
  ctrl_bits(h);
}

// CASE 12: FUNCTIONAL PORTS ABOVE THE WIDTH
// With the mux in its functional position each memory output equals its
// functional input, with the bits above the instance's packed address width and
// above its data width cleared. Traffic sets those bits of i_fn_addr, i_fn_wdata
// and i_fn_wmask on every instance, first with no run and then beside a March C-
// on two instances, whose functional ports must be ignored. o_fn_rdata passes
// i_mem_rdata whole, random bits above the width included.
struct MaskWatch {
  bool active = false;
  uint64_t rng = 0xF1A5ull;
  uint64_t edges = 0;
  std::vector<FnDrive> driven;
  std::vector<uint64_t> compared;    // cycles compared, per instance
  std::vector<uint64_t> high_addr;   // of those, cycles with an address bit above aw driven
  std::vector<uint64_t> high_data;   // with a data or mask bit above the width driven
  std::vector<uint64_t> high_rdata;  // with a bit above the width on o_fn_rdata
  std::map<std::string, uint64_t> wrong;
  std::string first_wrong;
};

FnDrive wide_drive(const InstShape& shape, uint64_t& rng) {
  FnDrive drive;
  const uint64_t pick = splitmix(rng);
  drive.ce = (pick & 1) != 0;
  drive.we = (pick & 2) != 0;
  const uint32_t bank = static_cast<uint32_t>((pick >> 8) % shape.banks);
  const uint32_t row = static_cast<uint32_t>((pick >> 16) % shape.rows);
  const uint32_t col = static_cast<uint32_t>((pick >> 32) % shape.colmux);
  const uint32_t above = static_cast<uint32_t>(splitmix(rng)) << shape.aw();
  drive.addr = (shape.pack(bank, row, col) | above) & 0xFFFFu;
  for (uint64_t& part : drive.wdata.w) part = splitmix(rng);
  for (uint64_t& part : drive.wmask.w) part = splitmix(rng);
  if ((pick >> 40) % 8 == 0) {
    drive.wdata = DataWord::ones(kPortDataW);
    drive.wmask = DataWord::ones(kPortDataW);
  }
  drive.wdata = drive.wdata & DataWord::ones(kPortDataW);
  drive.wmask = drive.wmask & DataWord::ones(kPortDataW);
  return drive;
}

void sample_masks(Harness& edge, MaskWatch& w) {
  Vcmb_tb_top& dut = edge.dut();
  auto count = [&](bool bad, const char* what, int inst) {
    if (!bad) return;
    if (w.wrong[what]++ == 0 && w.first_wrong.empty()) {
      w.first_wrong = std::string(what) + " on instance " + std::to_string(inst) + " in cycle " +
                      std::to_string(edge.cycle());
    }
  };
  count(!wide_equal(dut.o_fn_rdata, dut.i_mem_rdata), "o_fn_rdata not i_mem_rdata", -1);
  for (int i = 0; i < edge.num_inst(); ++i) {
    const InstShape& shape = edge.shape(i);
    const DataWord ones = DataWord::ones(static_cast<int>(shape.width));
    if (((edge.fn_rdata(i) & ~ones) & DataWord::ones(kPortDataW)).any()) ++w.high_rdata[i];
    const MemPort& port = edge.mem_port(i);
    if (w.edges > 0 && !port.test_mode) {
      const FnDrive& was = w.driven[i];
      const uint32_t addr_mask = (1u << shape.aw()) - 1;
      ++w.compared[i];
      w.high_addr[i] += (was.addr & ~addr_mask) != 0;
      w.high_data[i] += (((was.wdata | was.wmask) & ~ones) & DataWord::ones(kPortDataW)).any();
      count(port.ce != was.ce || port.we != was.we, "o_mem_ce or o_mem_we not the functional input", i);
      count(port.addr != (was.addr & addr_mask), "o_mem_addr not i_fn_addr within aw", i);
      count(port.wdata != (was.wdata & ones), "o_mem_wdata not i_fn_wdata within the width", i);
      count(port.wmask != (was.wmask & ones), "o_mem_wmask not i_fn_wmask within the width", i);
    }
    w.driven[i] = wide_drive(shape, w.rng);
    edge.fn(i) = w.driven[i];
  }
  ++w.edges;
}

void check_masks(Harness& h, MaskWatch& w, const char* when) {
  for (const auto& [what, cycles] : w.wrong) {
    check(false, "%s: %s in %llu instance cycles over %llu cycles", when, what.c_str(),
          static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(w.edges));
  }
  if (!w.first_wrong.empty()) note("%s: first wrong cycle: %s", when, w.first_wrong.c_str());
  for (int i = 0; i < h.num_inst(); ++i) {
    const bool narrow = h.shape(i).width < kPortDataW;
    check(w.compared[i] > 0 && w.high_addr[i] > 0 && (w.high_data[i] > 0 || !narrow) &&
              (w.high_rdata[i] > 0 || !narrow),
          "%s: instance %d compared in %llu cycles, %llu with address bits above aw, %llu with data bits above "
          "the width, %llu with o_fn_rdata bits above the width",
          when, i, static_cast<unsigned long long>(w.compared[i]), static_cast<unsigned long long>(w.high_addr[i]),
          static_cast<unsigned long long>(w.high_data[i]), static_cast<unsigned long long>(w.high_rdata[i]));
  }
  w.wrong.clear();
  w.first_wrong.clear();
  w.edges = 0;
  for (auto* counts : {&w.compared, &w.high_addr, &w.high_data, &w.high_rdata}) {
    std::fill(counts->begin(), counts->end(), 0);
  }
}

void test_functional_masks() {
  auto h = make_harness(912, case_bound(0));
  const int n = h->num_inst();
  const uint32_t sel = (1u << 0) | (1u << 5);
  const uint64_t bound = march_cm_bound(*h, sel);
  arm(*h, case_bound(2 * bound + 4000));
  auto watch = std::make_shared<MaskWatch>();
  for (auto* counts : {&watch->compared, &watch->high_addr, &watch->high_data, &watch->high_rdata}) {
    counts->assign(n, 0);
  }
  watch->driven.assign(n, FnDrive{});
  h->add_monitor([watch](Harness& edge) {
    if (watch->active) sample_masks(edge, *watch);
  });
  auto stop = [&] {
    watch->active = false;
    for (int i = 0; i < n; ++i) h->fn(i) = FnDrive{};
    h->clock(4);
  };
  h->high_bits = Harness::HighBits::kRandom;

  // No run
  watch->active = true;
  h->clock(2000);
  stop();
  check_masks(*h, *watch, "no run");

  // March C- on instances 0 and 5 beside the traffic
  const RunConfig config = make_config(*h, kMarchCm, sel);
  const RunOutcome want = predict(*h, config);
  watch->active = true;
  const RunResult result = h->run(spec_of(config, 2 * bound));
  h->clock(8);
  stop();
  compare_fail_counts(*h, result, want, "March C- beside wide functional traffic");
  check_masks(*h, *watch, "beside a run");
  h->high_bits = Harness::HighBits::kZero;
}

// CASE 13: O_IRQ BETWEEN CLOCK EDGES
// o_irq is a function of registers only. With i_clk held high, every input that
// the testbench drives is changed and the model evaluated without an edge, with
// o_irq low and high and with IRQ_EN set and clear. o_irq must keep its value.
// TCK is toggled only while i_trst_n is low, so the TAP takes no step, and the
// core resets fall and rise again between two edges, where they must not act.
// The inputs are then put back, and the block carries on as before.
struct InputPin {
  std::function<void()> save;
  std::function<void()> restore;
  std::function<void(uint64_t&)> scramble;
};

template <typename T>
std::enable_if_t<std::is_integral_v<T>> scramble_bits(T& signal, int width, uint64_t& rng) {
  set_pin(signal, 0, width, splitmix(rng));
}

template <std::size_t W>
void scramble_bits(VlWide<W>& signal, int width, uint64_t& rng) {
  for (std::size_t word = 0; word < W; ++word) {
    const int left = width - 32 * static_cast<int>(word);
    uint32_t bits = static_cast<uint32_t>(splitmix(rng));
    if (left <= 0) bits = 0;
    else if (left < 32) bits &= (1u << left) - 1;
    signal[word] = bits;
  }
}

template <typename T>
InputPin input_pin(T& signal, int width) {
  auto saved = std::make_shared<T>(signal);
  return {[&signal, saved] { *saved = signal; }, [&signal, saved] { signal = *saved; },
          [&signal, width](uint64_t& rng) { scramble_bits(signal, width, rng); }};
}

// Data and control inputs, clocks and resets aside
std::vector<InputPin> data_inputs(Harness& h) {
  Vcmb_tb_top& dut = h.dut();
  const int n = h.num_inst();
  const int r = h.num_rom();
  return {input_pin(dut.i_psel, 1),           input_pin(dut.i_penable, 1),
          input_pin(dut.i_pwrite, 1),         input_pin(dut.i_paddr, 12),
          input_pin(dut.i_pwdata, 32),        input_pin(dut.i_pstrb, 4),
          input_pin(dut.i_pprot, 3),          input_pin(dut.i_tms, 1),
          input_pin(dut.i_tdi, 1),            input_pin(dut.i_fuse_rdata, 39),
          input_pin(dut.i_fn_ce, n),          input_pin(dut.i_fn_we, n),
          input_pin(dut.i_fn_addr, n * 16),   input_pin(dut.i_fn_wdata, n * kPortDataW),
          input_pin(dut.i_fn_wmask, n * kPortDataW), input_pin(dut.i_mem_rdata, n * kPortDataW),
          input_pin(dut.i_rom_rdata, r * kPortDataW), input_pin(dut.i_fn_rom_ce, r),
          input_pin(dut.i_fn_rom_addr, r * 16)};
}

struct IrqShake {
  uint64_t evaluations = 0;
  uint64_t changes = 0;
  uint64_t passed = 0;  // evaluations in which o_fn_rdata differed from its held value
  std::string first;
};

void shake_inputs(Harness& h, uint64_t& rng, const std::string& when) {
  Vcmb_tb_top& dut = h.dut();
  check(h.apb().idle() && h.tap().idle_queue(), "%s: a bus model is active", when.c_str());
  const bool level = dut.o_irq;
  const auto fn_rdata = dut.o_fn_rdata;
  IrqShake shake;
  auto evaluate = [&](const char* step) {
    dut.eval();
    ++shake.evaluations;
    shake.passed += !wide_equal(dut.o_fn_rdata, fn_rdata);
    if (dut.o_irq == level) return;
    if (shake.changes++ == 0) shake.first = step;
  };

  std::vector<InputPin> pins = data_inputs(h);
  for (InputPin& pin : pins) pin.save();
  const uint8_t tck = dut.i_tck;
  const uint8_t trst_n = dut.i_trst_n;
  const uint8_t rst_n = dut.i_rst_n;
  const uint8_t por_n = dut.i_por_n;

  // One input at a time, then all together
  for (InputPin& pin : pins) {
    for (int k = 0; k < 8; ++k) {
      pin.scramble(rng);
      evaluate("one data input changed");
    }
    pin.restore();
    evaluate("one data input restored");
  }
  for (int k = 0; k < 32; ++k) {
    for (InputPin& pin : pins) pin.scramble(rng);
    evaluate("every data input changed");
  }

  // An APB write in its access phase to IRQ_STATUS and to IRQ_EN
  for (const std::pair<uint32_t, uint32_t> write : {std::pair{kIrqStatus, 0xFu}, std::pair{kIrqEn, 0x0u},
                                                   std::pair{kIrqEn, 0xFu}}) {
    dut.i_psel = 1;
    dut.i_penable = 1;
    dut.i_pwrite = 1;
    dut.i_paddr = write.first << 2;
    dut.i_pwdata = write.second;
    dut.i_pstrb = 0xF;
    evaluate("an APB write in its access phase");
  }

  // TCK edges while the TAP is held in reset
  dut.i_trst_n = 0;
  evaluate("i_trst_n low");
  for (int k = 0; k < 8; ++k) {
    dut.i_tms = static_cast<uint8_t>(splitmix(rng) & 1);
    dut.i_tdi = static_cast<uint8_t>(splitmix(rng) & 1);
    dut.i_tck = !dut.i_tck;
    evaluate("TCK toggled with i_trst_n low");
  }
  dut.i_tck = tck;
  evaluate("TCK restored with i_trst_n low");
  dut.i_trst_n = trst_n;
  evaluate("i_trst_n restored");

  // Core resets low and high again between two edges
  for (int k = 0; k < 4; ++k) {
    dut.i_rst_n = (k & 1) != 0;
    dut.i_por_n = (k & 2) != 0;
    for (InputPin& pin : pins) pin.scramble(rng);
    evaluate("a core reset changed between edges");
  }
  dut.i_rst_n = rst_n;
  dut.i_por_n = por_n;
  for (InputPin& pin : pins) pin.restore();
  evaluate("every input restored");

  check(shake.changes == 0, "%s: o_irq left %d in %llu of %llu evaluations without an edge, first after %s",
        when.c_str(), level, static_cast<unsigned long long>(shake.changes),
        static_cast<unsigned long long>(shake.evaluations), shake.first.c_str());

  // o_fn_rdata is a wire from i_mem_rdata, so it shows that the evaluations reached the model
  check(shake.passed > 0 && wide_equal(dut.o_fn_rdata, fn_rdata),
        "%s: o_fn_rdata followed i_mem_rdata in %llu of %llu evaluations, and %s its held value at the end",
        when.c_str(), static_cast<unsigned long long>(shake.passed),
        static_cast<unsigned long long>(shake.evaluations), wide_equal(dut.o_fn_rdata, fn_rdata) ? "has" : "lost");

  // The TAP was reset by i_trst_n, so the bus model walks it back to Run-Test/Idle
  h.tap().forget_ir();
  h.tap().reset_tms();
}

// o_irq as IRQ_STATUS & IRQ_EN give it, then the inputs shaken
void shake_at(Harness& h, uint64_t& rng, bool want, const std::string& when) {
  const uint32_t status = read_ok(h, Master::kApb, kIrqStatus);
  const uint32_t enable = read_ok(h, Master::kApb, kIrqEn);
  check(((status & enable) != 0) == want && h.irq() == want,
        "%s: IRQ_STATUS 0x%x IRQ_EN 0x%x o_irq %d, expected o_irq %d", when.c_str(), status, enable, h.irq(), want);
  shake_inputs(h, rng, when);
  h.clock(4);
  check(read_ok(h, Master::kApb, kIrqStatus) == status && read_ok(h, Master::kApb, kIrqEn) == enable &&
            h.irq() == want,
        "%s: IRQ_STATUS 0x%x IRQ_EN 0x%x o_irq %d after the inputs were put back", when.c_str(),
        read_ok(h, Master::kApb, kIrqStatus), read_ok(h, Master::kApb, kIrqEn), h.irq());
}

void test_irq_registers_only() {
  auto h = make_harness(913, case_bound(0));
  uint64_t rng = 0x1E0ull;
  h->mem(3).add_fault(saf(40, 2, true));
  h->mem(3).add_fault(saf(300, 6, true));
  const RunConfig stopping = make_config(*h, mode_of(kSrcUcode) | stop_bits(0), 1u << 3, write_read());
  const RunOutcome stop_want = predict(*h, stopping);
  const uint64_t long_bound = march_cm_bound(*h, 1u << 7);
  arm(*h, case_bound(2 * long_bound + 4 * run_bound(stop_want)));
  check((read_ok(*h, Master::kApb, kIrqStatus) & kIrqFuse) != 0, "IRQ_STATUS.fuse not set by the power-on load");

  // The fuse event of the power-on load, masked and enabled
  shake_at(*h, rng, false, "fuse event, IRQ_EN 0");
  write_ok(*h, Master::kApb, kIrqEn, 0xF);
  shake_at(*h, rng, true, "fuse event, IRQ_EN 0xF");
  write_ok(*h, Master::kApb, kIrqStatus, 0xF);
  shake_at(*h, rng, false, "IRQ_STATUS clear, IRQ_EN 0xF");

  // In the middle of a run
  const RunConfig long_run = make_config(*h, kMarchCm, 1u << 7);
  const RunOutcome long_want = predict(*h, long_run);
  check(!h->start(spec_of(long_run)), "START of March C- on instance 7 refused");
  h->clock(long_bound / 2);
  shake_at(*h, rng, false, "March C- running, IRQ_EN 0xF");
  compare_fail_counts(*h, h->wait_done(2 * long_bound, h->cycle()), long_want, "March C- after the shake");
  shake_at(*h, rng, true, "done event, IRQ_EN 0xF");

  // Stopped, with only the stopped event enabled
  write_ok(*h, Master::kApb, kIrqStatus, 0xF);
  write_ok(*h, Master::kApb, kIrqEn, kIrqStopped);
  load_program(*h, stopping);
  check(!h->start(spec_of(stopping)), "START in stop mode refused");
  check(h->run_until([&] { return (read_ok(*h, Master::kApb, kStatus) & kStStopped) != 0; },
                     4 * run_bound(stop_want) + 20000),
        "stop not reached");
  shake_at(*h, rng, true, "stopped event, IRQ_EN 0x4");
  write_ok(*h, Master::kApb, kIrqEn, kIrqDone);
  shake_at(*h, rng, false, "stopped event, IRQ_EN 0x1");
  while (h->busy()) {
    if (read_ok(*h, Master::kApb, kStatus) & kStStopped) check(h->resume(Master::kApb).ok(), "RESUME refused");
  }
  const RunResult result = h->collect();
  compare_fail_counts(*h, result, stop_want, "stop mode after the shakes");
  shake_at(*h, rng, true, "done event after stops, IRQ_EN 0x1");
}

int run_suite(int argc, char** argv) {
  const std::vector<Case> cases = {
      {"apb_strobes", test_apb_strobes},
      {"replace_meets_writes", test_replace_meets_writes},
      {"reset_values", test_reset_values},
      {"test_mode_endings", test_mode_endings},
      {"register_map", test_register_map},
      {"retest_log", test_retest_log},
      {"loop_tags", test_loop_tags},
      {"budget_edges", test_budget_edges},
      {"attempts_saturate", test_attempts_saturate},
      {"trst_holds_tap", test_trst_holds_tap},
      {"command_bits", test_command_bits},
      {"functional_masks", test_functional_masks},
      {"irq_registers_only", test_irq_registers_only},
  };
  CaseHooks hooks;
  hooks.before = [] { harness_assertions = 0; };
  hooks.after = [] {
    check(harness_assertions == 0, "%llu assertion errors", static_cast<unsigned long long>(harness_assertions));
  };
  return run_selected(Arguments(argc, argv).names(), cases, {}, hooks);
}

}  // namespace
}  // namespace cmb::test

// SUITE

int main(int argc, char** argv) { return cmb::test::run_suite(argc, argv); }

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "cmb_fault_list.h"
#include "cmb_harness.h"

using namespace cmb;

namespace {

std::string fault_of(const std::vector<CampaignFault>& faults, uint32_t run, uint32_t inst) {
  for (const auto& f : faults)
    if (f.run == run && f.inst == inst) return f.text;
  return "none";
}

// Every address mode, order, background, loop kind, hammer and op kind in one program
std::vector<uint64_t> mixed_program() {
  const Op w0{kWrite, 0}, w1{kWrite, 1}, r0{kRead, 0}, r1{kRead, 1};
  const Op skip{kReadNoCompare, 0}, idle{kIdle, 0};
  return {bg_begin(0xFF, 2),
          element(false, false, kComplement, 0, {w0}),
          element(true, true, kComplement, 0, {r0, w1}, 1),
          element(false, true, kLinear, 0, {r1, skip, idle, w0}),
          element(true, false, kPow2, 3, {r0}),
          bg_end(),
          rep_begin(1),
          element(false, true, kPow2, 1, {w1, r1}),
          pause(5),
          element(true, false, kLinear, 0, {r1, w0, r0}),
          rep_end(),
          end()};
}

constexpr uint32_t kMixedRuns = 8;

// One worker: the runs r with r % jobs == worker, results as text lines. Runs past the
// built-in ones repeat the first fault maps under the mixed program, odd maps in
// several groups and map 7 with a step budget that ends the run early.
int worker(int worker_index, int jobs, uint32_t first, uint32_t last, int fd) {
  Harness h(0xCA3Full + static_cast<uint64_t>(worker_index));
  h.reset_all();
  std::vector<InstShape> shapes;
  for (int i = 0; i < h.num_inst(); i++) shapes.push_back(h.shape(i));
  auto faults = make_campaign(shapes, kCampaignSeed, kCampaignFaults);
  const uint32_t builtin_runs = campaign_runs(faults);
  last = std::min(last, builtin_runs + kMixedRuns);
  const std::vector<uint64_t> program = mixed_program();

  for (uint32_t r = first; r < last; r++) {
    if (static_cast<int>(r % static_cast<uint32_t>(jobs)) != worker_index) continue;
    const bool mixed = r >= builtin_runs;
    const uint32_t map = mixed ? r - builtin_runs : r;

    // Faults go into the harness memories, the model runs on copies taken just before start
    for (int i = 0; i < h.num_inst(); i++) h.mem(i).clear_faults();
    for (const auto& f : faults)
      if (f.run == map) h.mem(static_cast<int>(f.inst)).add_fault(f.text);
    if (mixed && h.load_ucode(program)) {
      emit(fd, "run " + std::to_string(r) + ": microcode load refused");
      emit(fd, "DISAGREE " + std::to_string(r) + " 0");
      continue;
    }
    std::vector<MemModel> copies;
    std::vector<MemModel*> pointers;
    copies.reserve(shapes.size());
    for (int i = 0; i < h.num_inst(); i++) copies.push_back(h.mem(i));
    for (auto& c : copies) pointers.push_back(&c);
    RefModel model(shapes);
    RunConfig config;
    config.mode = mixed ? 2u : 0u;  // MODE.src microcode or built-in set
    config.inst_sel = h.all_inst_mask();
    if (mixed && (map & 1)) config.toggle_budget = 16;
    if (mixed && map == 7) config.step_budget = 40;
    for (size_t k = 0; k < program.size(); k++) config.ucode[k] = program[k];
    RunOutcome want = model.run(config, pointers);

    RunSpec spec;
    spec.mode = config.mode;
    spec.inst_sel = config.inst_sel;
    spec.toggle_budget = config.toggle_budget;
    spec.step_budget = config.step_budget;
    uint64_t asserts_before = h.assertion_errors();
    RunResult seen = h.run(spec);
    int disagreements = 0;
    char line[512];
    if (h.assertion_errors() != asserts_before) {
      std::snprintf(line, sizeof line, "run %u: %llu assertion errors", r,
                    static_cast<unsigned long long>(h.assertion_errors() - asserts_before));
      emit(fd, line);
      disagreements++;
    }
    if (seen.timeout || seen.start_refused || seen.err_code != want.err_code || seen.steps != want.steps) {
      std::snprintf(line, sizeof line, "run %u: timeout %d refused %d err %u (expected %u) steps %u (expected %u)", r,
                    seen.timeout, seen.start_refused, seen.err_code, want.err_code, seen.steps, want.steps);
      emit(fd, line);
      disagreements++;
    }
    for (int i = 0; i < h.num_inst(); i++) {
      uint32_t want_count = want.fail_count[i];
      uint32_t seen_count = i < static_cast<int>(seen.fail_count.size()) ? seen.fail_count[i] : 0xFFFFFFFF;
      bool want_fail = (want.inst_fail >> i) & 1;
      bool seen_fail = (seen.inst_fail >> i) & 1;
      if (want_count == seen_count && want_fail == seen_fail) continue;
      std::snprintf(line, sizeof line, "run %u%s inst %d fault '%s': expected count %u fail %d, seen count %u fail %d",
                    r, mixed ? " (mixed program)" : "", i, fault_of(faults, map, static_cast<uint32_t>(i)).c_str(),
                    want_count, want_fail, seen_count, seen_fail);
      emit(fd, line);
      disagreements++;
    }
    int detected = 0;
    for (int i = 0; i < h.num_inst(); i++) detected += (seen.inst_fail >> i) & 1;
    emit(fd, std::string(disagreements ? "DISAGREE " : "AGREE ") + std::to_string(r) + " " +
                 std::to_string(detected) + " " + std::to_string(seen.wall_cycles));
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  int jobs = 8;
  uint32_t first = 0;
  uint32_t last = 0xFFFFFFFF;
  for (int k = 1; k < argc; k++) {
    std::string a = argv[k];
    if (a == "--jobs" && k + 1 < argc) jobs = std::max(1, std::atoi(argv[++k]));
    else if (a == "--runs" && k + 2 < argc) {
      first = static_cast<uint32_t>(std::atoi(argv[++k]));
      last = static_cast<uint32_t>(std::atoi(argv[++k]));
    }
  }
  auto begin = std::chrono::steady_clock::now();

  const std::vector<WorkerOutput> outputs =
      run_workers(jobs, [&](int j, int fd) { return worker(j, jobs, first, last, fd); });

  int passed = 0;
  int failed = 0;
  uint64_t cycles = 0;
  uint64_t failing_instances = 0;
  auto account = [&](const std::string& line) {
    unsigned run = 0, detected = 0;
    unsigned long long wall = 0;
    if (std::sscanf(line.c_str() + line.find(' ') + 1, "%u %u %llu", &run, &detected, &wall) == 3) {
      failing_instances += detected;
      cycles += wall;
    }
  };
  for (size_t j = 0; j < outputs.size(); j++) {
    for (const std::string& line : outputs[j].lines) {
      if (line.rfind("AGREE ", 0) == 0) {
        passed++;
        account(line);
      } else if (line.rfind("DISAGREE ", 0) == 0) {
        failed++;
        account(line);
        std::printf("FAIL campaign_run_%s", line.c_str() + 9);
      } else {
        std::fputs(line.c_str(), stdout);
        if (line.rfind("worker exception", 0) == 0) failed++;
      }
    }
    if (!outputs[j].ok) {
      std::printf("worker %zu ended abnormally\n", j);
      failed++;
    }
  }
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  std::printf("%d runs agree, %d disagree, %llu failing instances in the RTL, %llu cycles, %.1f s on %d workers\n",
              passed, failed, static_cast<unsigned long long>(failing_instances),
              static_cast<unsigned long long>(cycles), seconds, jobs);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

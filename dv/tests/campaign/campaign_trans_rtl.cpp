#include <chrono>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <vector>

#include "cmb_fault_list.h"
#include "cmb_harness.h"
#include "cmb_transparent.h"

using namespace cmb;

namespace {

constexpr uint32_t kStatusReg = 0x004;
constexpr uint32_t kFailCountReg = 0x020;

__attribute__((format(printf, 2, 3))) void emitf(int fd, const char* format, ...) {
  char line[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(line, sizeof(line), format, args);
  va_end(args);
  emit(fd, line);
}

uint32_t turnaround(const std::vector<InstShape>& shapes) {
  uint32_t read_lat = 1;
  for (const InstShape& shape : shapes) read_lat = std::max(read_lat, shape.read_lat);
  return read_lat + 1;
}

// One worker: the runs r with r % jobs == worker. Each run loads fresh memories
// with the run's faults into the harness, predicts on copies, and reports one
// line per fault and one verdict line.
int worker(int worker_index, int jobs, uint32_t first, uint32_t last, int fd) {
  Harness h(0x7C4Full + static_cast<uint64_t>(worker_index));
  h.reset_all();
  std::vector<InstShape> shapes;
  for (int i = 0; i < h.num_inst(); ++i) shapes.push_back(h.shape(i));
  const std::vector<CampaignFault> faults = make_campaign(shapes, kCampaignSeed, kCampaignFaults);
  last = std::min(last, campaign_runs(faults));
  const uint32_t all = h.all_inst_mask();
  uint32_t overweight = 0;
  const size_t groups = RefModel::form_groups(shapes, all, 0xFFFF, &overweight).size();
  uint32_t depth = 0;
  for (const InstShape& shape : shapes) depth = std::max(depth, shape.depth);
  const uint64_t budget = (14ull + 4 * turnaround(shapes)) * depth + 128;

  for (uint32_t r = first; r < last; ++r) {
    if (static_cast<int>(r % static_cast<uint32_t>(jobs)) != worker_index) continue;
    const std::vector<MemModel> start = trans_campaign_memories(shapes, faults, r);
    for (int i = 0; i < h.num_inst(); ++i) h.mem(i) = start[i];

    // Expected values
    std::vector<MemModel> ends = start;
    std::vector<TransSignatures> want;
    uint32_t want_fail = 0;
    for (int i = 0; i < h.num_inst(); ++i) {
      want.push_back(transparent_march(ends[i]));
      if (want.back().differ()) want_fail |= 1u << i;
    }
    std::vector<MemModel> copies = start;
    std::vector<MemModel*> pointers;
    for (MemModel& copy : copies) pointers.push_back(&copy);
    RunConfig config;
    config.mode = kModeTransMarchC;
    const RunOutcome model = RefModel(shapes).run(config, pointers);
    std::vector<MemModel> model_ends = copies;
    copies = start;
    config.mode = builtin_mode(kAlgMarchC);
    const RunOutcome march = RefModel(shapes).run(config, pointers);

    RunSpec spec;
    spec.mode = trans_march_mode();
    spec.inst_sel = all;
    spec.timeout_cycles = 4 * budget * groups + 20000;
    const uint64_t asserts_before = h.assertion_errors();
    const RunResult seen = h.run(spec);

    int disagreements = 0;
    auto disagree = [&](const std::string& text) {
      emit(fd, "run " + std::to_string(r) + ": " + text);
      ++disagreements;
    };
    char text[512];
    if (h.assertion_errors() != asserts_before) {
      disagree(std::to_string(h.assertion_errors() - asserts_before) + " assertion errors");
    }
    const uint32_t status = seen.status & 0x00000F3Cu;  // done, fail, error, aborted, err_code
    const uint32_t want_status = 0x4u | (want_fail ? 0x8u : 0u);
    if (seen.timeout || seen.start_refused || status != want_status) {
      std::snprintf(text, sizeof(text), "timeout %d refused %d STATUS 0x%08x, expected run bits 0x%x", seen.timeout,
                    seen.start_refused, seen.status, want_status);
      disagree(text);
    }
    if (seen.steps != 12 * groups) {
      disagree("STEPS " + std::to_string(seen.steps) + ", expected " + std::to_string(12 * groups));
    }
    if (seen.run_cycles > budget * groups) {
      disagree("RUN_CYCLES " + std::to_string(seen.run_cycles) + " past the budget " + std::to_string(budget * groups));
    }
    // The reference model against the access-by-access prediction
    if (model.inst_fail != want_fail || model.steps != 12 * groups || model.err_code != 0 || model.aborted) {
      std::snprintf(text, sizeof(text), "model INST_FAIL 0x%08x STEPS %u err %u aborted %d, prediction 0x%08x %zu",
                    model.inst_fail, model.steps, model.err_code, model.aborted, want_fail, 12 * groups);
      disagree(text);
    }
    for (int i = 0; i < h.num_inst(); ++i) {
      for (uint32_t lane = 0; lane < kTransLanes; ++lane) {
        const bool used = lane < want[i].pred.size();
        if (model.sig_pred[i][lane] == (used ? want[i].pred[lane] : 0) &&
            model.sig_test[i][lane] == (used ? want[i].test[lane] : 0)) {
          continue;
        }
        std::snprintf(text, sizeof(text), "inst %d lane %u: model signatures 0x%08x 0x%08x, prediction 0x%08x 0x%08x",
                      i, lane, model.sig_pred[i][lane], model.sig_test[i][lane], used ? want[i].pred[lane] : 0,
                      used ? want[i].test[lane] : 0);
        disagree(text);
      }
      std::string difference;
      if (!same_contents(ends[i], model_ends[i], &difference)) {
        disagree("inst " + std::to_string(i) + " at the end of the model run: " + difference);
      }
    }

    // The RTL
    if (seen.inst_fail != want_fail) {
      std::snprintf(text, sizeof(text), "INST_FAIL 0x%08x, expected 0x%08x", seen.inst_fail, want_fail);
      disagree(text);
    }
    for (int i = 0; i < h.num_inst(); ++i) {
      const uint32_t count = i < static_cast<int>(seen.fail_count.size()) ? seen.fail_count[i] : 0xFFFFFFFFu;
      const uint32_t want_count = (want_fail >> i) & 1u;
      if (count != want_count) {
        disagree("FAIL_COUNT[" + std::to_string(i) + "] " + std::to_string(count) + ", expected " +
                 std::to_string(want_count));
      }
      // Lanes past the width are read in the first run of each worker only, to keep the runs short
      const uint32_t lanes = r < static_cast<uint32_t>(jobs) ? kTransLanes : static_cast<uint32_t>(want[i].pred.size());
      for (uint32_t lane = 0; lane < lanes; ++lane) {
        const bool used = lane < want[i].pred.size();
        const uint32_t pred = h.reg_read(sig_pred_addr(i, lane));
        const uint32_t test = h.reg_read(sig_test_addr(i, lane));
        const uint32_t want_pred = used ? want[i].pred[lane] : 0;
        const uint32_t want_test = used ? want[i].test[lane] : 0;
        if (pred != want_pred || test != want_test) {
          std::snprintf(text, sizeof(text), "inst %d lane %u: SIG_PRED 0x%08x SIG_TEST 0x%08x, expected 0x%08x 0x%08x",
                        i, lane, pred, test, want_pred, want_test);
          disagree(text);
        }
      }
      std::string difference;
      if (!same_contents(ends[i], h.mem(i), &difference)) disagree("inst " + std::to_string(i) + " at the end: " + difference);
    }

    for (const CampaignFault& f : faults) {
      if (f.run != r) continue;
      emitf(fd, "FAULT %u %u %s %d %d %d %d %s", r, f.inst, f.kind.c_str(), shapes[f.inst].ecc ? 1 : 0,
            (seen.inst_fail >> f.inst) & 1, static_cast<int>((want_fail >> f.inst) & 1),
            march.fail_count[f.inst] > 0 ? 1 : 0, f.text.c_str());
    }
    emitf(fd, "%s %u %llu", disagreements ? "DISAGREE" : "AGREE", r, static_cast<unsigned long long>(seen.run_cycles));
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  int jobs = 8;
  uint32_t first = 0;
  uint32_t last = 0xFFFFFFFF;
  for (int k = 1; k < argc; ++k) {
    const std::string word = argv[k];
    if (word == "--jobs" && k + 1 < argc) {
      jobs = std::max(1, std::atoi(argv[++k]));
    } else if (word == "--runs" && k + 2 < argc) {
      first = static_cast<uint32_t>(std::atoi(argv[++k]));
      last = static_cast<uint32_t>(std::atoi(argv[++k]));
    }
  }
  const auto begin = std::chrono::steady_clock::now();

  const std::vector<WorkerOutput> outputs =
      run_workers(jobs, [&](int j, int fd) { return worker(j, jobs, first, last, fd); });

  struct Count {
    int total = 0;
    int march = 0;
    int rtl = 0;
  };
  std::map<std::string, Count> by_kind;
  int agree = 0;
  int disagree = 0;
  int faults = 0;
  int march = 0;
  int detected = 0;
  int misses = 0;
  int wdf_misses = 0;  // write disturb misses outside the listed classes
  int failed = 0;
  uint64_t cycles = 0;
  for (size_t j = 0; j < outputs.size(); ++j) {
    for (const std::string& line : outputs[j].lines) {
      const char* buffer = line.c_str();
      unsigned run = 0;
      unsigned inst = 0;
      int ecc = 0;
      int rtl = 0;
      int model = 0;
      int march_hit = 0;
      int text_at = 0;
      char kind[16] = "";
      unsigned long long run_cycles = 0;
      if (std::sscanf(buffer, "FAULT %u %u %15s %d %d %d %d %n", &run, &inst, kind, &ecc, &rtl, &model, &march_hit,
                      &text_at) == 7) {
        const std::string fault = line.substr(static_cast<size_t>(text_at));
        Count& count = by_kind[kind];
        ++faults;
        ++count.total;
        count.march += march_hit;
        count.rtl += rtl;
        march += march_hit;
        detected += rtl;
        if (march_hit && !rtl) {
          const bool allowed = trans_miss_allowed(kind, ecc != 0);
          std::printf("miss run %u inst %u %-5s%s %s%s", run, inst, kind, ecc ? " ecc" : "",
                      fault.substr(0, fault.size() - 1).c_str(), allowed ? "\n" : "  not a listed class\n");
          if (!allowed) ++(std::string(kind) == "WDF" ? wdf_misses : misses);
        }
      } else if (std::sscanf(buffer, "AGREE %u %llu", &run, &run_cycles) == 2) {
        ++agree;
        cycles += run_cycles;
      } else if (std::sscanf(buffer, "DISAGREE %u %llu", &run, &run_cycles) == 2) {
        ++disagree;
        cycles += run_cycles;
      } else {
        std::fputs(buffer, stdout);
        if (line.rfind("worker exception", 0) == 0) ++failed;
      }
    }
    if (!outputs[j].ok) {
      std::printf("worker %zu ended abnormally\n", j);
      ++failed;
    }
  }

  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  std::printf("%-5s %6s %9s %12s\n", "class", "faults", "March C-", "transparent");
  for (const auto& [kind, count] : by_kind) {
    std::printf("%-5s %6d %9d %12d\n", kind.c_str(), count.total, count.march, count.rtl);
  }
  std::printf("transparent March C- detects %d of %d faults (%.2f %%), March C- %d (%.2f %%)\n", detected, faults,
              faults ? 100.0 * detected / faults : 0.0, march, faults ? 100.0 * march / faults : 0.0);
  std::printf("%d runs agree, %d disagree, %llu cycles, %.1f s on %d workers\n", agree, disagree,
              static_cast<unsigned long long>(cycles), seconds, jobs);

  const bool complete = faults == kCampaignFaults;
  std::printf("%s trans_campaign_model_agrees (%d runs disagree%s)\n", disagree || failed || !complete ? "FAIL" : "PASS",
              disagree, complete ? "" : ", faults missing");
  std::printf("%s trans_campaign_misses (%d outside the listed classes)\n", misses ? "FAIL" : "PASS", misses);
  std::printf("%s trans_campaign_wdf_misses (%d)\n", wdf_misses ? "FAIL" : "PASS", wdf_misses);
  const int failures = (disagree || failed || !complete) + (misses != 0) + (wdf_misses != 0);
  std::printf("%d passed, %d failed\n", 3 - failures, failures);
  return failures ? 1 : 0;
}

#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "cmb_mem_model.h"
#include "cmb_ref_model.h"

namespace cmb {

struct CampaignFault {
  uint32_t run;
  uint32_t inst;
  std::string kind;
  std::string text;
};

constexpr uint64_t kCampaignSeed = 0x5EED0C0E5FE1Dull;
constexpr int kCampaignFaults = 5000;

// One fault per instance and run, instances filled in order
std::vector<CampaignFault> make_campaign(const std::vector<InstShape>& shapes, uint64_t seed, int count);
uint32_t campaign_runs(const std::vector<CampaignFault>& faults);

// Built-in set over every instance, each memory carrying its own faults of one run
RunOutcome model_run(const std::vector<InstShape>& shapes, const std::vector<CampaignFault>& faults, uint32_t run);

// WORKER POOL
// Each worker writes whole lines into its own pipe. run_workers forks jobs
// workers, each running worker(index, write end), reads every pipe while the
// workers run and returns the lines of each worker (line ends kept) in worker
// order. Under a make job server a worker past the first starts only once it
// holds a job slot, so the pool shares make's slots with the suites beside it.
// The runs and seed of a worker must depend on its index alone, because its
// start time does not.
struct WorkerOutput {
  std::vector<std::string> lines;
  bool ok = false;  // started and exited with status 0
};

void emit(int fd, const std::string& line);
std::vector<WorkerOutput> run_workers(int jobs, const std::function<int(int, int)>& worker);

}  // namespace cmb

#pragma once

#include <sys/types.h>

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
// Each worker writes whole lines into its own pipe. spawn_workers forks jobs
// workers, each running worker(index, write end), and returns the read end and
// pid of each, or false when a pipe cannot be made.
void emit(int fd, const std::string& line);
bool spawn_workers(int jobs, const std::function<int(int, int)>& worker, std::vector<int>* fds,
                   std::vector<pid_t>* pids);

}  // namespace cmb

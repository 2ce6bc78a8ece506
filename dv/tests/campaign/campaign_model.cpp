#include <cstdio>
#include <map>
#include <string>

#include "cmb_fault_list.h"

using namespace cmb;

int main(int argc, char** argv) {
  std::string cfg = argc > 1 ? argv[1] : "dv/cfg/campaign/cmb_cfg_pkg.sv";
  auto shapes = load_cfg_pkg(cfg);
  auto faults = make_campaign(shapes, kCampaignSeed, kCampaignFaults);
  uint32_t runs = campaign_runs(faults);

  std::map<std::string, std::pair<int, int>> by_kind;  // detected, total
  int detected = 0;
  for (uint32_t r = 0; r < runs; r++) {
    RunOutcome out = model_run(shapes, faults, r);
    for (const auto& f : faults) {
      if (f.run != r) continue;
      bool hit = out.fail_count[f.inst] > 0;
      by_kind[f.kind].second++;
      if (hit) {
        by_kind[f.kind].first++;
        detected++;
      } else {
        std::printf("miss run %u inst %u %-5s %s\n", r, f.inst, f.kind.c_str(), f.text.c_str());
      }
    }
  }

  for (const auto& [kind, count] : by_kind)
    std::printf("%-5s %4d of %4d detected\n", kind.c_str(), count.first, count.second);
  double coverage = 100.0 * detected / static_cast<double>(faults.size());
  std::printf("coverage %.2f %% (%d of %zu faults, %u runs of the built-in set)\n", coverage, detected,
              faults.size(), runs);
  bool ok = coverage >= 99.0;
  std::printf("%s campaign_coverage\n", ok ? "PASS" : "FAIL");
  std::printf("%d passed, %d failed\n", ok ? 1 : 0, ok ? 0 : 1);
  return ok ? 0 : 1;
}

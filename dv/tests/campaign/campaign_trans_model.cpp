#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "cmb_fault_list.h"
#include "cmb_transparent.h"

using namespace cmb;

int main(int argc, char** argv) {
  const std::string cfg = argc > 1 ? argv[1] : "dv/cfg/campaign/cmb_cfg_pkg.sv";
  const std::vector<InstShape> shapes = load_cfg_pkg(cfg);
  const std::vector<CampaignFault> faults = make_campaign(shapes, kCampaignSeed, kCampaignFaults);
  const uint32_t runs = campaign_runs(faults);

  struct Count {
    int total = 0;
    int march = 0;
    int transparent = 0;
  };
  std::map<std::string, Count> by_kind;
  int march = 0;
  int transparent = 0;
  int misses = 0;
  int wdf_misses = 0;  // write disturb misses outside the listed classes
  int restored_errors = 0;
  int disagreements = 0;
  for (uint32_t r = 0; r < runs; ++r) {
    std::vector<MemModel> start = trans_campaign_memories(shapes, faults, r);

    // Transparent March C- and March C- on copies, every instance in one run
    std::vector<MemModel> copies = start;
    std::vector<MemModel*> pointers;
    for (MemModel& copy : copies) pointers.push_back(&copy);
    RunConfig config;
    config.mode = kModeTransMarchC;
    const RunOutcome model = RefModel(shapes).run(config, pointers);
    const std::vector<MemModel> model_ends = copies;
    copies = start;
    config.mode = builtin_mode(kAlgMarchC);
    const RunOutcome reference = RefModel(shapes).run(config, pointers);

    for (uint32_t i = 0; i < shapes.size(); ++i) {
      MemModel mem = start[i];
      const TransSignatures sig = transparent_march(mem);
      const bool hit = sig.differ();

      // The reference model against the access-by-access prediction
      bool same = ((model.inst_fail >> i) & 1u) == (hit ? 1u : 0u) && same_contents(mem, model_ends[i]);
      for (uint32_t lane = 0; lane < kTransLanes; ++lane) {
        const bool used = lane < sig.pred.size();
        same = same && model.sig_pred[i][lane] == (used ? sig.pred[lane] : 0) &&
               model.sig_test[i][lane] == (used ? sig.test[lane] : 0);
      }
      if (!same) {
        std::printf("run %u inst %u: the reference model and the prediction differ\n", r, i);
        ++disagreements;
      }
      const CampaignFault* fault = nullptr;
      for (const CampaignFault& f : faults) {
        if (f.run == r && f.inst == i) fault = &f;
      }
      if (fault == nullptr) {
        std::string difference;
        if (hit || !same_contents(start[i], mem, &difference)) {
          std::printf("run %u inst %u without a fault: %s\n", r, i, hit ? "signatures differ" : difference.c_str());
          ++restored_errors;
        }
        continue;
      }
      const bool march_hit = reference.fail_count[i] > 0;
      Count& count = by_kind[fault->kind];
      ++count.total;
      count.march += march_hit;
      count.transparent += hit;
      march += march_hit;
      transparent += hit;
      if (march_hit && !hit) {
        const bool allowed = trans_miss_allowed(fault->kind, shapes[i].ecc);
        std::printf("miss run %u inst %u %-5s%s %s%s\n", r, i, fault->kind.c_str(), shapes[i].ecc ? " ecc" : "",
                    fault->text.c_str(), allowed ? "" : "  not a listed class");
        if (!allowed) ++(fault->kind == "WDF" ? wdf_misses : misses);
      }
    }
  }

  std::printf("%-5s %6s %9s %12s\n", "class", "faults", "March C-", "transparent");
  for (const auto& [kind, count] : by_kind) {
    std::printf("%-5s %6d %9d %12d\n", kind.c_str(), count.total, count.march, count.transparent);
  }
  const double total = static_cast<double>(faults.size());
  std::printf("transparent March C- detects %d of %zu faults (%.2f %%), March C- %d (%.2f %%)\n", transparent,
              faults.size(), 100.0 * transparent / total, march, 100.0 * march / total);

  int failed = 0;
  std::printf("%s trans_campaign_misses (%d outside the listed classes)\n", misses ? "FAIL" : "PASS", misses);
  failed += misses != 0;
  std::printf("%s trans_campaign_wdf_misses (%d)\n", wdf_misses ? "FAIL" : "PASS", wdf_misses);
  failed += wdf_misses != 0;
  std::printf("%s trans_campaign_restored (%d instances without a fault changed)\n",
              restored_errors ? "FAIL" : "PASS", restored_errors);
  failed += restored_errors != 0;
  std::printf("%s trans_campaign_model_agrees (%d instances differ)\n", disagreements ? "FAIL" : "PASS",
              disagreements);
  failed += disagreements != 0;
  std::printf("%d passed, %d failed\n", 4 - failed, failed);
  return failed ? 1 : 0;
}

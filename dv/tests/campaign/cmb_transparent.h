#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "cmb_mem_model.h"
#include "cmb_ref_model.h"

namespace cmb {

constexpr uint32_t kModeTransparent = 1u << 17;
constexpr uint32_t kAlgTransMarchCm = 4;
constexpr uint32_t kTransSeed = 0xFFFFFFFFu;
constexpr uint32_t kTransPoly = 0x04C11DB7u;
constexpr uint32_t kTransLanes = 5;

// Register words of instance i
constexpr uint32_t kTransBase = 0x200;
constexpr uint32_t sig_pred_addr(uint32_t inst, uint32_t lane) { return kTransBase + 16 * inst + lane; }
constexpr uint32_t sig_test_addr(uint32_t inst, uint32_t lane) { return kTransBase + 16 * inst + 8 + lane; }
constexpr uint32_t tstate_addr(uint32_t inst) { return kTransBase + 16 * inst + 15; }
constexpr uint32_t kContentLost = 1u << 0;

uint32_t trans_lanes(uint32_t width);
uint32_t misr_step(uint32_t value, uint32_t data);

struct TransSignatures {
  std::vector<uint32_t> pred;  // one per lane
  std::vector<uint32_t> test;
  bool differ() const { return pred != test; }
};

// Transparent run of the built-in transparent March C- on one instance, access by
// access in the order its wrapper issues them. The memory keeps the end state.
// Instances of a group do not interact, so each is predicted on its own.
TransSignatures transparent_march(MemModel& mem, uint32_t byte_mask = 0x3FFFF);

// Mode of that run
constexpr uint32_t trans_march_mode() { return 1u | (kAlgTransMarchCm << 2) | kModeTransparent; }

// Classes of fault that transparent March C- may miss where March C- detects them:
// single-cell faults of an ECC instance, coupling faults whose two cells need
// a given pair of values, and write disturb faults
bool trans_miss_allowed(const std::string& kind, bool ecc);

// Word-by-word compare of the main array, the first difference in text
bool same_contents(const MemModel& a, const MemModel& b, std::string* first_difference = nullptr);

}  // namespace cmb

namespace cmb {

struct CampaignFault;

// Memories of one campaign run: fresh models with seeded random contents, then
// the run's faults
std::vector<MemModel> trans_campaign_memories(const std::vector<InstShape>& shapes,
                                              const std::vector<CampaignFault>& faults, uint32_t run);

}  // namespace cmb

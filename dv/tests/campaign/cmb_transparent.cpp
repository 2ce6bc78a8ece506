#include "cmb_transparent.h"

#include <cstdio>

#include "cmb_fault_list.h"

namespace cmb {

uint32_t trans_lanes(uint32_t width) { return (width + 31) / 32; }

uint32_t misr_step(uint32_t value, uint32_t data) {
  return ((value << 1) ^ ((value >> 31) ? kTransPoly : 0u)) ^ data;
}

namespace {

struct Element {
  bool down;
  bool row_fast;
  uint32_t mode;
  uint32_t pow_bit;
  std::vector<Op> ops;
};

Element decode(uint64_t word) {
  Element e;
  e.down = (word >> 43) & 1;
  e.row_fast = (word >> 42) & 1;
  e.mode = (word >> 40) & 3;
  e.pow_bit = (word >> 36) & 15;
  const uint32_t last_op = (word >> 33) & 7;
  for (uint32_t j = 0; j <= last_op; ++j) {
    const uint32_t op = (word >> (3 * j)) & 7;
    e.ops.push_back({op >> 1, op & 1});
  }
  return e;
}

// ROM entries 1 to 5 of March C-
std::vector<Element> trans_elements() {
  const std::vector<uint64_t>& march = builtin_algorithms()[0];
  std::vector<Element> elements;
  for (size_t k = 1; k < march.size() && (march[k] >> 44) == kElement; ++k) elements.push_back(decode(march[k]));
  return elements;
}

void step_lanes(std::vector<uint32_t>& lanes, const Bits& data) {
  for (size_t k = 0; k < lanes.size(); ++k) {
    lanes[k] = misr_step(lanes[k], static_cast<uint32_t>(data.field(static_cast<int>(32 * k), 32)));
  }
}

}  // namespace

TransSignatures transparent_march(MemModel& mem, uint32_t byte_mask) {
  const InstShape& shape = mem.shape();
  const int width = static_cast<int>(shape.width);
  const Bits ones = Bits::ones(width);
  Bits bytes;
  for (int b = 0; b < width; ++b) bytes.set(b, (byte_mask >> (b / 8)) & 1);
  const Bits write_mask = shape.byte_write ? bytes : ones;

  TransSignatures sig;
  sig.pred.assign(trans_lanes(shape.width), kTransSeed);
  sig.test.assign(trans_lanes(shape.width), kTransSeed);
  const std::vector<Element> elements = trans_elements();
  const uint64_t length = own_length(shape, kLinear);

  // The background is solid, so the mask of pol 1 is every bit of the width
  auto mask_of = [&](uint32_t pol) { return pol ? ones : Bits{}; };

  // PREDICTION PASS
  for (const Element& e : elements) {
    for (uint64_t k = 0; k < length; ++k) {
      const int64_t addr = element_address(shape, e.mode, e.down, e.row_fast, e.pow_bit, k);
      if (addr < 0) continue;
      for (const Op& op : e.ops) {
        if (op.kind != kRead) continue;
        const Bits data = mem.read(static_cast<uint32_t>(addr), false) & ones;
        step_lanes(sig.pred, (data ^ mask_of(op.pol)) & bytes);
      }
    }
  }

  // TEST PASS
  for (const Element& e : elements) {
    for (uint64_t k = 0; k < length; ++k) {
      const int64_t addr = element_address(shape, e.mode, e.down, e.row_fast, e.pow_bit, k);
      if (addr < 0) continue;
      Bits content;
      for (const Op& op : e.ops) {
        if (op.kind == kRead || op.kind == kReadNoCompare) {
          const Bits data = mem.read(static_cast<uint32_t>(addr), false) & ones;
          content = data ^ mask_of(op.pol);
          if (op.kind == kRead) step_lanes(sig.test, data & bytes);
        } else if (op.kind == kWrite) {
          mem.write(static_cast<uint32_t>(addr), content ^ mask_of(op.pol), write_mask);
        } else {
          mem.idle(1);
        }
      }
    }
  }
  return sig;
}

bool trans_miss_allowed(const std::string& kind, bool ecc) {
  if (kind == "CFin" || kind == "CFid" || kind == "CFst" || kind == "WDF") return true;
  const bool single_cell = kind == "SAF" || kind == "TF" || kind == "SOF" || kind == "RDF" || kind == "DRDF" ||
                           kind == "WDF";
  return ecc && single_cell;
}

bool same_contents(const MemModel& a, const MemModel& b, std::string* first_difference) {
  const InstShape& shape = a.shape();
  const uint32_t words = uint32_t(1) << shape.aw();
  for (uint32_t addr = 0; addr < words; ++addr) {
    if (!shape.in_range(addr)) continue;
    for (uint32_t bit = 0; bit < shape.width; ++bit) {
      if (a.peek(addr, bit) == b.peek(addr, bit)) continue;
      if (first_difference) {
        char text[96];
        std::snprintf(text, sizeof(text), "word 0x%x bit %u is %d, expected %d", addr, bit, b.peek(addr, bit),
                      a.peek(addr, bit));
        *first_difference = text;
      }
      return false;
    }
  }
  return true;
}

std::vector<MemModel> trans_campaign_memories(const std::vector<InstShape>& shapes,
                                              const std::vector<CampaignFault>& faults, uint32_t run) {
  std::vector<MemModel> mems;
  for (uint32_t i = 0; i < shapes.size(); ++i) {
    mems.emplace_back(shapes[i]);
    uint64_t seed = (uint64_t(run) << 32) ^ (uint64_t(i) << 8) ^ 0x7A3C5E11D2B4F609ull;
    seed ^= seed >> 29;
    seed *= 0xBF58476D1CE4E5B9ull;
    seed ^= seed >> 32;
    mems.back().fill_random(seed | 1u);
  }
  for (const CampaignFault& f : faults) {
    if (f.run == run) mems[f.inst].add_fault(f.text);
  }
  return mems;
}

}  // namespace cmb

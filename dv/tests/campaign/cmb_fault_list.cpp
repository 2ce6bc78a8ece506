#include "cmb_fault_list.h"

#include <unistd.h>

#include <algorithm>
#include <memory>

namespace cmb {

namespace {

struct Random {
  uint64_t state;
  uint64_t next() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  }
  uint32_t below(uint32_t n) { return static_cast<uint32_t>(next() % n); }
};

struct CellPick {
  uint32_t addr;
  uint32_t bit;
};

std::string cell_text(const CellPick& c) { return std::to_string(c.addr) + ":" + std::to_string(c.bit); }

CellPick random_cell(const InstShape& s, Random& rng) {
  uint32_t word = static_cast<uint32_t>(element_address(s, kLinear, false, false, 0, rng.below(s.depth)));
  return {word, rng.below(s.width)};
}

// Physically adjacent cell: next row, or next physical column through the scramble maps
bool neighbour(const InstShape& s, const CellPick& c, Random& rng, CellPick& out) {
  uint32_t bank, row, col;
  s.unpack(c.addr, bank, row, col);
  int step = (rng.next() & 1) ? 1 : -1;
  if (rng.next() & 1) {
    int next = static_cast<int>(row) + step;
    if (next < 0 || next >= static_cast<int>(s.rows)) return false;
    out = {s.pack(bank, static_cast<uint32_t>(next), col), c.bit};
    return true;
  }
  int physical = s.bit_map[c.bit] * static_cast<int>(s.colmux) + s.col_map[col] + step;
  if (physical < 0) return false;
  uint32_t want_bit = static_cast<uint32_t>(physical) / s.colmux;
  uint32_t want_col = static_cast<uint32_t>(physical) % s.colmux;
  for (uint32_t b = 0; b < s.width; b++) {
    if (s.bit_map[b] != want_bit) continue;
    for (uint32_t k = 0; k < s.colmux; k++) {
      if (s.col_map[k] != want_col) continue;
      out = {s.pack(bank, row, k), b};
      return true;
    }
  }
  return false;
}

std::string make_fault(const InstShape& s, Random& rng, std::string& kind) {
  uint32_t roll = rng.below(100);
  CellPick a = random_cell(s, rng);

  // Single cell
  if (roll < 15) {
    kind = "SAF";
    return std::string(rng.next() & 1 ? "<x/1> " : "<x/0> ") + cell_text(a);
  }
  if (roll < 30) {
    kind = "TF";
    return std::string(rng.next() & 1 ? "<^/0> " : "<v/1> ") + cell_text(a);
  }
  if (roll < 35) {
    kind = "SOF";
    return "<x/L> " + cell_text(a);
  }
  if (roll < 38) {
    kind = "RDF";
    return "<r/~> " + cell_text(a);
  }
  if (roll < 45) {
    kind = "DRDF";
    return "<rr/~> " + cell_text(a);
  }
  if (roll < 50) {
    kind = "WDF";
    return std::string(rng.next() & 1 ? "<00/1> " : "<11/0> ") + cell_text(a);
  }

  // Address decoder
  if (roll < 55) {
    uint32_t b = a.addr;
    while (b == a.addr) b = random_cell(s, rng).addr;
    uint32_t which = rng.below(3);
    kind = "AF";
    if (which == 0) return "AF none " + std::to_string(a.addr);
    return std::string(which == 1 ? "AF alias " : "AF multi ") + std::to_string(a.addr) + " " + std::to_string(b);
  }
  if (roll < 60) {
    kind = "ADOF";
    for (;;) {
      uint32_t bit = rng.below(s.aw());
      if (s.in_range(a.addr ^ (1u << bit))) return "ADOF " + std::to_string(a.addr) + " " + std::to_string(bit);
      a = random_cell(s, rng);
    }
  }

  // Two cells, mostly physical neighbours
  CellPick v;
  bool near = rng.below(10) < 6;
  for (;;) {
    if (near ? neighbour(s, a, rng, v) : true) {
      if (!near) v = random_cell(s, rng);
      if (v.addr != a.addr || v.bit != a.bit) break;
    }
    a = random_cell(s, rng);
  }
  std::string cells = " " + cell_text(a) + " " + cell_text(v);
  if (roll < 70) {
    kind = "CFin";
    return std::string(rng.next() & 1 ? "<^/~>" : "<v/~>") + cells;
  }
  static const char* const kIdempotent[] = {"<^/0>", "<^/1>", "<v/0>", "<v/1>"};
  static const char* const kState[] = {"<0/0>", "<0/1>", "<1/0>", "<1/1>"};
  if (roll < 85) {
    kind = "CFid";
    return kIdempotent[rng.below(4)] + cells;
  }
  kind = "CFst";
  return kState[rng.below(4)] + cells;
}

}  // namespace

std::vector<CampaignFault> make_campaign(const std::vector<InstShape>& shapes, uint64_t seed, int count) {
  std::vector<CampaignFault> list;
  Random rng{seed};
  uint32_t n = static_cast<uint32_t>(shapes.size());
  for (int i = 0; i < count; i++) {
    CampaignFault f;
    f.run = static_cast<uint32_t>(i) / n;
    f.inst = static_cast<uint32_t>(i) % n;
    f.text = make_fault(shapes[f.inst], rng, f.kind);
    list.push_back(f);
  }
  return list;
}

uint32_t campaign_runs(const std::vector<CampaignFault>& faults) {
  uint32_t runs = 0;
  for (const auto& f : faults) runs = std::max(runs, f.run + 1);
  return runs;
}

RunOutcome model_run(const std::vector<InstShape>& shapes, const std::vector<CampaignFault>& faults, uint32_t run) {
  std::vector<std::unique_ptr<MemModel>> mems;
  std::vector<MemModel*> ptrs;
  for (const auto& s : shapes) {
    mems.push_back(std::make_unique<MemModel>(s));
    ptrs.push_back(mems.back().get());
  }
  for (const auto& f : faults)
    if (f.run == run) mems[f.inst]->add_fault(f.text);
  RefModel ref(shapes);
  RunConfig cfg;
  cfg.mode = 0;
  return ref.run(cfg, ptrs);
}

void emit(int fd, const std::string& line) {
  const std::string text = line + "\n";
  size_t done = 0;
  while (done < text.size()) {
    const ssize_t n = write(fd, text.data() + done, text.size() - done);
    if (n <= 0) return;
    done += static_cast<size_t>(n);
  }
}

bool spawn_workers(int jobs, const std::function<int(int, int)>& worker, std::vector<int>* fds,
                   std::vector<pid_t>* pids) {
  for (int j = 0; j < jobs; ++j) {
    int pipe_fd[2];
    if (pipe(pipe_fd) != 0) return false;
    const pid_t pid = fork();
    if (pid == 0) {
      close(pipe_fd[0]);
      int rc = 1;
      try {
        rc = worker(j, pipe_fd[1]);
      } catch (const std::exception& error) {
        emit(pipe_fd[1], std::string("worker exception: ") + error.what());
      }
      close(pipe_fd[1]);
      _exit(rc);
    }
    close(pipe_fd[1]);
    fds->push_back(pipe_fd[0]);
    pids->push_back(pid);
  }
  return true;
}

}  // namespace cmb

#include "cmb_fault_list.h"

#include <fcntl.h>
#include <poll.h>
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cerrno>
#include <cstdio>
#include <cstdlib>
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

namespace {

// MAKE JOB SERVER
// MAKEFLAGS names a fifo (fifo:PATH) or a pipe (R,W). Each token read is one
// more job slot, and the recipe's own slot needs none. The read side is opened
// afresh and nonblocking, so a token taken by another job between poll and read
// cannot stall the pool while its workers wait on full pipes.
class JobSlots {
 public:
  JobSlots() {
    const char* flags = std::getenv("MAKEFLAGS");
    if (!flags) return;
    const std::string text = flags;
    const std::string key = "--jobserver-auth=";
    const size_t at = text.find(key);
    if (at == std::string::npos) return;
    const std::string auth = text.substr(at + key.size(), text.find(' ', at) - at - key.size());
    if (auth.rfind("fifo:", 0) == 0) {
      read_fd_ = open(auth.substr(5).c_str(), O_RDONLY | O_NONBLOCK);
      write_fd_ = open(auth.substr(5).c_str(), O_WRONLY | O_NONBLOCK);
      own_write_ = true;
    } else {
      int read_end = -1;
      int write_end = -1;
      if (std::sscanf(auth.c_str(), "%d,%d", &read_end, &write_end) != 2) return;
      if (fcntl(read_end, F_GETFD) < 0 || fcntl(write_end, F_GETFD) < 0) return;
      read_fd_ = open(("/proc/self/fd/" + std::to_string(read_end)).c_str(), O_RDONLY | O_NONBLOCK);
      write_fd_ = write_end;
    }
    if (read_fd_ < 0 || write_fd_ < 0) close_all();
  }
  ~JobSlots() { close_all(); }
  JobSlots(const JobSlots&) = delete;
  JobSlots& operator=(const JobSlots&) = delete;

  bool active() const { return read_fd_ >= 0; }
  int fd() const { return read_fd_; }
  bool take(char* token) { return read(read_fd_, token, 1) == 1; }
  void give(char token) {
    while (write(write_fd_, &token, 1) < 0 && errno == EINTR) {
    }
  }

 private:
  int read_fd_ = -1;
  int write_fd_ = -1;
  bool own_write_ = false;
  void close_all() {
    if (read_fd_ >= 0) close(read_fd_);
    if (own_write_ && write_fd_ >= 0) close(write_fd_);
    read_fd_ = -1;
    write_fd_ = -1;
  }
};

struct Running {
  pid_t pid = -1;
  int fd = -1;
  bool token = false;  // holds a job server token, else the recipe's own slot
  char token_value = 0;
  std::string partial;
};

}  // namespace

std::vector<WorkerOutput> run_workers(int jobs, const std::function<int(int, int)>& worker) {
  JobSlots slots;
  std::vector<WorkerOutput> outputs(static_cast<size_t>(std::max(jobs, 0)));
  std::vector<Running> running(outputs.size());
  int next = 0;
  int active = 0;

  // Forks worker `next` into a slot, a failed start leaves its output not ok
  auto start = [&](bool token, char token_value) {
    Running& slot = running[static_cast<size_t>(next)];
    slot.token = token;
    slot.token_value = token_value;
    const int index = next++;
    int pipe_fd[2];
    if (pipe(pipe_fd) != 0) return false;
    const pid_t pid = fork();
    if (pid < 0) {
      close(pipe_fd[0]);
      close(pipe_fd[1]);
      return false;
    }
    if (pid == 0) {
      close(pipe_fd[0]);
      int rc = 1;
      try {
        rc = worker(index, pipe_fd[1]);
      } catch (const std::exception& error) {
        emit(pipe_fd[1], std::string("worker exception: ") + error.what());
      }
      close(pipe_fd[1]);
      _exit(rc);
    }
    close(pipe_fd[1]);
    slot.pid = pid;
    slot.fd = pipe_fd[0];
    ++active;
    return true;
  };

  // A slot freed by a worker goes to the next one, or back to make
  auto hand_on = [&](bool token, char token_value) {
    while (next < jobs) {
      if (start(token, token_value)) return;
    }
    if (token) slots.give(token_value);
  };

  // Without a job server every worker starts at once
  if (!slots.active()) {
    while (next < jobs) start(false, 0);
  } else if (jobs > 0) {
    hand_on(false, 0);
  }

  while (active > 0) {
    std::vector<pollfd> waiting;
    std::vector<size_t> owner;
    for (size_t j = 0; j < running.size(); ++j) {
      if (running[j].fd < 0) continue;
      waiting.push_back({running[j].fd, POLLIN, 0});
      owner.push_back(j);
    }
    const bool want_slot = slots.active() && next < jobs;
    if (want_slot) waiting.push_back({slots.fd(), POLLIN, 0});
    if (poll(waiting.data(), waiting.size(), -1) < 0) {
      if (errno == EINTR) continue;
      break;
    }

    if (want_slot && (waiting.back().revents & POLLIN)) {
      char token = 0;
      if (slots.take(&token)) hand_on(true, token);
    }
    for (size_t k = 0; k < owner.size(); ++k) {
      if (!waiting[k].revents) continue;
      Running& slot = running[owner[k]];
      char buffer[4096];
      const ssize_t count = read(slot.fd, buffer, sizeof buffer);
      if (count < 0 && errno == EINTR) continue;
      if (count > 0) {
        slot.partial.append(buffer, static_cast<size_t>(count));
        size_t from = 0;
        for (size_t end = slot.partial.find('\n'); end != std::string::npos; end = slot.partial.find('\n', from)) {
          outputs[owner[k]].lines.push_back(slot.partial.substr(from, end + 1 - from));
          from = end + 1;
        }
        slot.partial.erase(0, from);
        continue;
      }

      // End of output, the worker has exited or is exiting
      if (!slot.partial.empty()) outputs[owner[k]].lines.push_back(slot.partial);
      close(slot.fd);
      slot.fd = -1;
      int status = 0;
      while (waitpid(slot.pid, &status, 0) < 0 && errno == EINTR) {
      }
      outputs[owner[k]].ok = WIFEXITED(status) && WEXITSTATUS(status) == 0;
      --active;
      hand_on(slot.token, slot.token_value);
    }
  }
  return outputs;
}

}  // namespace cmb

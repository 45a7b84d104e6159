// Delay unit harness: drives setup and periods from a stimulus file, streams requests

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <vector>

#include "Vtb_delay_top.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr int kLanes = 32;
constexpr int kSlots = 8;
constexpr int kDescWords = 24;
constexpr int kElemWords = 256;
constexpr int kDecoyWait = 100;
constexpr uint32_t kHeader = 0xA5A5A5A5u;
constexpr uint32_t kTrailer = 0x5A5A5A5Au;

struct Line {
  int depth, holdoff, period, entry, set, position, idle, drop, decoy;
  int t_start[4];
  uint32_t desc[kDescWords];
  uint32_t elem[kElemWords];
  bool ready = false;
  int setup_cycles = -1;
};

struct Period {
  int line;
  bool valid, first, drop;
  int n;
};

Vtb_delay_top* top = nullptr;
uint64_t cycle = 0;
int errors = 0;

void fail(const char* what, long a = 0, long b = 0) {
  if (errors < 20) fprintf(stderr, "harness: cycle %lu: %s (%ld, %ld)\n",
                           (unsigned long)cycle, what, a, b);
  errors++;
}

// Background setup job for one line
struct SetupJob {
  enum Phase { kIdle, kLineTab, kWrite, kRead, kDecoyDesc, kDecoyWait, kDesc, kWait };
  Phase phase = kIdle;
  int line = -1;
  int step = 0;
  uint64_t request_cycle = 0;
  int writes = 0;
};

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    fprintf(stderr, "usage: harness STIMULUS\n");
    return 2;
  }
  FILE* stim = fopen(argv[1], "r");
  if (!stim) {
    fprintf(stderr, "harness: cannot open %s\n", argv[1]);
    return 2;
  }

  // Read the stimulus
  int count = 0;
  if (fscanf(stim, " lines %d", &count) != 1) {
    fprintf(stderr, "harness: bad stimulus header\n");
    return 2;
  }
  std::vector<Line> lines(count);
  for (auto& l : lines) {
    int got = fscanf(stim, " line %d %d %d %d %d %d %d %d %d", &l.depth, &l.holdoff,
                     &l.period, &l.entry, &l.set, &l.position, &l.idle, &l.drop, &l.decoy);
    got += fscanf(stim, " tstart %d %d %d %d", &l.t_start[0], &l.t_start[1], &l.t_start[2],
                  &l.t_start[3]);
    if (fscanf(stim, " desc") != 0) return 2;
    for (auto& w : l.desc) got += fscanf(stim, " %x", &w);
    if (fscanf(stim, " elem") != 0) return 2;
    for (auto& w : l.elem) got += fscanf(stim, " %x", &w);
    if (got != 13 + kDescWords + kElemWords) {
      fprintf(stderr, "harness: bad line record\n");
      return 2;
    }
  }
  fclose(stim);

  // Period schedule
  std::vector<Period> periods;
  std::vector<size_t> first_output(count);
  for (int i = 0; i < count; i++) {
    for (int k = 0; k < lines[i].idle; k++) periods.push_back({i, false, false, false, 0});
    for (int k = 0; k < lines[i].drop; k++) periods.push_back({i, true, true, true, 0});
    first_output[i] = periods.size();
    for (int n = 0; n < lines[i].depth; n++) periods.push_back({i, true, n == 0, false, n});
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto model = std::make_unique<Vtb_delay_top>(context.get());
  top = model.get();
  // Inputs change with the falling edge, so the rising edge samples them settled
  auto tick = [&]() {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
  };
  auto tock = [&]() { cycle++; };

  // Reset
  top->clk = 0;
  top->rst_n = 0;
  top->eval();
  for (int k = 0; k < 4; k++) {
    tick();
    tock();
  }
  top->rst_n = 1;
  top->eval();

  SetupJob job;
  size_t next_period = 0;
  uint64_t next_start = cycle + 16;
  int start_job_for = 0;
  int out_line = -1;
  int prev_line = -1;
  int prev_slot = -1;
  bool prev_out = false;
  std::vector<uint32_t> records;
  std::vector<int> clamp_count(count, 0);
  std::deque<std::pair<int, uint64_t>> flush_at;
  int flushed = 0;
  std::vector<std::vector<uint32_t>> pending(count);
  const uint64_t watchdog = 50000000ull;

  while (flushed < count) {
    if (cycle > watchdog) {
      fail("cycle watchdog expired");
      break;
    }

    // Default inputs
    top->tab_valid = 0;
    top->tab_write = 0;
    top->desc_we = 0;
    top->setup_valid = 0;
    top->lt_we = 0;
    top->per_start = 0;

    // Start the setup job of the next line
    if (job.phase == SetupJob::kIdle && start_job_for < count) {
      bool go = start_job_for == 0 ||
                (next_period > first_output[start_job_for - 1]);
      if (go) {
        job = SetupJob();
        job.line = start_job_for++;
        job.phase = SetupJob::kLineTab;
        top->position = lines[job.line].position;
      }
    }

    // Setup job step
    Line* jl = job.line >= 0 ? &lines[job.line] : nullptr;
    switch (job.phase) {
      case SetupJob::kIdle:
        break;
      case SetupJob::kLineTab:
        top->lt_we = 1;
        top->lt_entry = jl->entry;
        top->lt_beam = job.step;
        top->lt_t_start = jl->t_start[job.step] & 0xffff;
        if (++job.step == 4) {
          job.phase = SetupJob::kWrite;
          job.step = 0;
        }
        break;
      case SetupJob::kWrite:
        top->tab_valid = 1;
        top->tab_write = 1;
        top->tab_index = job.step;
        top->tab_wdata = jl->elem[job.step];
        if (++job.step == kElemWords) {
          job.phase = SetupJob::kRead;
          job.step = 0;
        }
        break;
      case SetupJob::kRead:
        if (job.step < kElemWords) {
          top->tab_valid = 1;
          top->tab_index = job.step;
        }
        if (++job.step > kElemWords) {
          job.phase = jl->decoy ? SetupJob::kDecoyDesc : SetupJob::kDesc;
          job.step = 0;
        }
        break;
      case SetupJob::kDecoyDesc:
      case SetupJob::kDesc:
        if (job.step < kDescWords) {
          top->desc_we = 1;
          top->desc_addr = job.step;
          // The decoy differs in scale and origins, so its constants are all wrong
          uint32_t word = jl->desc[job.step];
          if (job.phase == SetupJob::kDecoyDesc && (job.step == 2 || job.step >= 8))
            word = word * 3u + 12345u;
          top->desc_data = word;
          job.step++;
        } else {
          top->setup_valid = 1;
          top->setup_set = jl->set;
          job.request_cycle = cycle;
          job.writes = 0;
          job.phase = job.phase == SetupJob::kDecoyDesc ? SetupJob::kDecoyWait : SetupJob::kWait;
          job.step = 0;
        }
        break;
      case SetupJob::kDecoyWait:
        if (++job.step == kDecoyWait) {
          job.phase = SetupJob::kDesc;
          job.step = 0;
        }
        break;
      case SetupJob::kWait:
        break;
    }

    // Period starts
    if (next_period < periods.size() && cycle >= next_start) {
      const Period& p = periods[next_period];
      const Line& l = lines[p.line];
      bool need_ready = p.valid && !p.drop;
      if (need_ready && !l.ready) {
        if (p.line > 0) fail("setup not done at the first output of line", p.line);
        next_start = cycle + 1;
      } else {
        top->per_start = 1;
        top->per_valid = p.valid;
        top->per_first = p.first;
        top->per_drop = p.drop;
        top->per_entry = p.drop ? (l.entry + 4) & 7 : l.entry;
        top->per_n = p.n;
        top->per_m = p.n + l.holdoff;
        top->per_set = l.set;
        top->holdoff = l.holdoff;
        next_period++;
        next_start = cycle + l.period;
      }
    }

    tick();

    // Element table read-back, registered at this edge
    if (top->tab_valid && !top->tab_write && jl) {
      if (top->tab_rdata != jl->elem[top->tab_index])
        fail("element table read-back", top->tab_index, top->tab_rdata);
    }

    // Context writes and setup completion
    if (job.phase == SetupJob::kWait || job.phase == SetupJob::kDecoyWait) {
      if (top->ctx_wr_valid) {
        int index = top->ctx_wr_lane * kSlots + top->ctx_wr_slot;
        if (index != job.writes) fail("context written out of order", index, job.writes);
        job.writes++;
      }
      if (top->setup_done) {
        if (job.phase == SetupJob::kDecoyWait) fail("abandoned setup completed");
        long measured = (long)(cycle + 1 - job.request_cycle);
        if (top->setup_cycles != measured) fail("setup cycle count", top->setup_cycles, measured);
        if (top->setup_done_set != jl->set) fail("setup done for the wrong set");
        if (job.writes != kLanes * kSlots) fail("context writes per setup", job.writes);
        jl->ready = true;
        jl->setup_cycles = top->setup_cycles;
        job.phase = SetupJob::kIdle;
        job.line = -1;
      }
    }

    // Lane slots and requests
    bool out = false;
    if (top->slot_valid) {
      int expect = (prev_slot >= 0 && prev_slot != kSlots - 1) ? prev_slot + 1 : 0;
      if ((int)top->slot_idx != expect) fail("slot order", top->slot_idx, expect);
      prev_slot = top->slot_idx;
      out = top->slot_out;
      if (out && top->slot_n == 0 && top->slot_idx == 0) out_line++;
      for (int e = 0; e < kLanes; e++) {
        uint32_t word = top->req_words[e];
        bool valid = word >> 31;
        if (valid != out) fail("request valid disagrees with the slot", e, valid);
        if (out && out_line >= 0 && out_line < count) pending[out_line].push_back(word);
      }
      if (out && out_line >= 0 && out_line < count &&
          (int)pending[out_line].size() == lines[out_line].depth * kSlots * kLanes) {
        flush_at.push_back({out_line, cycle + 3});
      }
    } else {
      if (prev_slot >= 0 && prev_slot != kSlots - 1) fail("slot run cut short", prev_slot);
      prev_slot = -1;
      for (int e = 0; e < kLanes; e++)
        if (top->req_words[e] >> 31) fail("request without a slot", e);
    }

    // Clamp events follow their slot by one cycle
    if (top->clamp_evt) {
      if (prev_out && prev_line >= 0) {
        clamp_count[prev_line]++;
      } else {
        fail("clamp event outside an output slot");
      }
    }
    prev_out = out;
    prev_line = out ? out_line : -1;

    tock();

    // Stream finished lines
    while (!flush_at.empty() && flush_at.front().second <= cycle) {
      int i = flush_at.front().first;
      flush_at.pop_front();
      uint32_t head[4] = {kHeader, (uint32_t)i, (uint32_t)lines[i].depth,
                          (uint32_t)lines[i].setup_cycles};
      fwrite(head, 4, 4, stdout);
      fwrite(pending[i].data(), 4, pending[i].size(), stdout);
      uint32_t tail[4] = {kTrailer, (uint32_t)clamp_count[i], (uint32_t)errors, 0};
      fwrite(tail, 4, 4, stdout);
      fflush(stdout);
      std::vector<uint32_t>().swap(pending[i]);
      flushed++;
      if (i % 100 == 0 || i == count - 1)
        fprintf(stderr, "harness: line %d streamed at cycle %lu\n", i, (unsigned long)cycle);
    }
  }

  top->final();
#if VM_COVERAGE
  // Write line and branch coverage to the working folder, or to +verilator+coverage+file+
  context->coveragep()->write();
#endif
  fprintf(stderr, "harness: %lu cycles, %d harness errors\n", (unsigned long)cycle, errors);
  return errors ? 1 : 0;
}

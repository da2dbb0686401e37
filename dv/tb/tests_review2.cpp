#include <cstdio>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kLeaveBase = 0x000000600000ull;
constexpr int kAcquirer = 62;  // clear of the writers' ids
constexpr uint64_t kAcquireLimit = 8;

// Sixteen write-through writes whose Bs are held, so every write buffer entry stays busy.
std::vector<uint64_t> fill_write_buffer(Harness& h) {
  std::vector<uint64_t> held;
  uint8_t data[kChunkBytes];
  for (int k = 0; k < 16; ++k) {
    uint64_t line = line_of(kWtBase) + 1 + uint64_t(k);
    h.model.track_line(line, false);
    h.mem->hold_write_line(line);
    held.push_back(line);
    random_chunk(h, data);
    transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 4 * k + 1, data);
  }
  return held;
}

}  // namespace

// ACQUIRE DURING THE CLEAN WALK'S WRITE BUFFER HOLD
// A region with one dirty line in set 0 leaves write-back while every write buffer entry waits
// for a held B, so the walk's first visit finds no entry and holds S0. A DIE acquire with no
// fill pending is then accepted, and it must be answered within 8 cycles of its acceptance
// with the response port free. A second run without the walk checks the same acquire.
BZM_TEST(acquire_in_visit_hold) {
  standard_setup(h);
  h.response_stall = 0.0;
  for (int walk = 1; walk >= 0 && !h.stop(); --walk) {
    if (walk) {
      h.program_region(6, kLeaveBase, kLeaveBase + kRegionSpan - 1, kPolicyWb);
      uint64_t dirty = line_of(kLeaveBase);
      h.model.track_line(dirty, false);
      uint8_t data[kChunkBytes];
      random_chunk(h, data);
      transact(h, kOpWrite, kScopeDie, line_addr(dirty), ~0ull, 0, data);
    }
    std::vector<uint64_t> held = fill_write_buffer(h);
    h.run(50);
    if (walk) {
      h.program_region(6, kLeaveBase, kLeaveBase + kRegionSpan - 1, kPolicyWt);
      h.run(200);
      if (!(h.apb_read(kRegCtrl) & kCtrlCleanBusy)) TB_ERROR("the clean walk ended with every write buffer entry busy");
    }

    int acquirer = kAcquirer + walk;
    int tag = post(h, kOpAcquire, kScopeDie, 0, 0, acquirer);
    h.run(300);
    int key = Harness::key(acquirer, tag);
    if (!h.accept_cycle.count(key)) {
      TB_ERROR("%s: the acquire was not accepted in 300 cycles", walk ? "walk" : "no walk");
    } else if (!h.answer_cycle.count(key)) {
      TB_ERROR("%s: the acquire accepted at %llu is unanswered 300 cycles later", walk ? "walk" : "no walk",
               (unsigned long long)h.accept_cycle[key]);
    } else {
      uint64_t wait = h.answer_cycle[key] - h.accept_cycle[key];
      if (wait > kAcquireLimit)
        TB_ERROR("%s: the acquire was answered %llu cycles after its acceptance", walk ? "walk" : "no walk",
                 (unsigned long long)wait);
    }
    for (uint64_t line : held) h.mem->release_write_line(line);
    h.wait_response(acquirer, tag);
    h.drain();
  }
}

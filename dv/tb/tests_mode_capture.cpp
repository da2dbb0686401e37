#include <algorithm>
#include <cstdio>

#include "regs.h"
#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kHeldCycles = 300;  // the DIE fill is held this long after the acquire is free to go
constexpr uint64_t kAcquireBound = 8;
constexpr int kReleases = 6;

// Counted cycles from the later of acceptance and `ready_from` to the answer, leaving out those
// in which another fence answer is taken.
uint64_t counted_from(Harness& h, int key, uint64_t ready_from) {
  uint64_t start = std::max(h.accept_cycle[key], ready_from), answer = h.answer_cycle[key];
  uint64_t others = 0;
  for (uint64_t cycle : fence_answers) others += cycle > start && cycle < answer;
  return answer - start - others;
}

}  // namespace

// MERGE MODE OF AN ACQUIRE TAKEN AT ACCEPTANCE
// A DIE read of a held line keeps a DIE fill pending. With i_rsp_ready low, six releases
// without counted writes fill the response port's output register and the fence engine's
// acknowledgment queue at T2, so a DEVICE acquire accepted behind them waits in the port stage
// while CTRL.MERGE_MODE is written. An acquire accepted in conservative mode (or code 3) must
// still wait for the DIE fill after the write to scoped, and one accepted in scoped mode must
// not wait for it after the write to conservative, but be answered within 8 cycles once
// i_rsp_ready is high again.
BZM_TEST(acquire_mode_at_acceptance) {
  int round = 0;
  for (int accept_mode : {int(kModeConservative), int(kModeScoped), 3}) {
    if (h.stop()) break;
    int later_mode = accept_mode == kModeScoped ? kModeConservative : kModeScoped;
    bool waits = accept_mode != kModeScoped;
    fixed_memory_setup(h, 20);
    h.request_idle = 0.0;
    h.apb_write(kRegCtrl, uint32_t(accept_mode) | uint32_t(kPolicyWb) << 4);
    watch_fence_answers(h);

    uint64_t line = line_of(kWbBase) + 5000 + uint64_t(round++);
    h.model.track_line(line, false);
    h.mem->hold_line(line);
    uint64_t issued = h.mem->ar_count;
    int read = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 1);
    if (!wait_ar(h, issued + 1)) break;

    h.response_stall = 1.0;
    int releases[kReleases];
    for (int k = 0; k < kReleases; ++k) releases[k] = post(h, kOpRelease, kScopeDevice, 0, 0, 20 + k);
    int acquire = post(h, kOpAcquire, kScopeDevice, 0, 0, 30);
    int key = Harness::key(30, acquire);
    if (!wait_accepted(h, 30, acquire, 200)) {
      TB_ERROR("mode %d: the acquire behind a full acknowledgment queue was not accepted", accept_mode);
      break;
    }
    h.run(10);
    h.apb_write(kRegCtrl, uint32_t(later_mode) | uint32_t(kPolicyWb) << 4);
    h.run(4);

    h.response_stall = 0.0;
    uint64_t ready_from = h.cycle;
    h.run(kHeldCycles);
    if (waits && answered(h, 30, acquire))
      TB_ERROR("mode %d: acquire accepted before the write to mode %d answered @%llu with the DIE fill still held",
               accept_mode, later_mode, (unsigned long long)h.answer_cycle[key]);
    if (!waits) {
      if (!answered(h, 30, acquire)) {
        TB_ERROR("mode %d: acquire accepted before the write to mode %d still waits with the DIE fill held",
                 accept_mode, later_mode);
      } else {
        uint64_t delay = counted_from(h, key, ready_from);
        TB_INFO("mode %d: acquire answered %llu counted cycles after i_rsp_ready rose", accept_mode,
                (unsigned long long)delay);
        if (delay > kAcquireBound)
          TB_ERROR("mode %d: acquire with an empty wait answered %llu counted cycles after it was free, bound %llu",
                   accept_mode, (unsigned long long)delay, (unsigned long long)kAcquireBound);
      }
    }

    h.mem->release_line(line);
    result(h, 1, read);
    for (int k = 0; k < kReleases; ++k) result(h, 20 + k, releases[k]);
    result(h, 30, acquire);
    h.drain();
  }
}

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

// WRITE ACROSS A FETCHED AND A VALID SECTOR
// Sector 1 of an absent write-back line is written whole. W0 allocates an entry that fetches
// sector 0, whose fill is held and fails. W then covers bytes 16 to 47, so it touches the fetched
// sector 0 and the valid sector 1. W must not be answered before the fill ends. A write answered
// with an error must have no effect, so a read of sector 1 after W's answer, and memory after the
// eviction of the set, show W's bytes exactly when W was answered OKAY.
BZM_TEST(write_spans_valid_sector) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  uint64_t line = line_of(kWbBase) + 650;
  uint64_t addr = line_addr(line);
  h.model.track_line(line, false);
  constexpr uint64_t kSectorOne = 0xFFFFFFFF00000000ull;
  constexpr uint64_t kSpan = 0x0000FFFFFFFF0000ull;  // bytes 16-47
  uint8_t whole[kChunkBytes], first[kChunkBytes], span[kChunkBytes];
  random_chunk(h, whole);
  random_chunk(h, first);
  random_chunk(h, span);
  expect_error(transact(h, kOpWrite, kScopeDie, addr, kSectorOne, 0, whole), false, "sector 1 write");

  h.mem->hold_line(line);
  h.mem->force_read_error(line, kRespSlvErr);
  int first_tag = post(h, kOpWrite, kScopeDie, addr, 0xFFull, 4, first);
  h.run(40);
  int span_tag = post(h, kOpWrite, kScopeDie, addr, kSpan, 8, span);
  h.run(100);
  if (answered(h, 8, span_tag)) TB_ERROR("the write across the valid sector was answered before the fill ended");

  h.mem->release_line(line);
  expect_error(result(h, 4, first_tag), true, "write whose fill fails");
  Response written = result(h, 8, span_tag);
  uint8_t expected[kChunkBytes];
  for (int i = 0; i < kChunkBytes; ++i) expected[i] = (!written.error && i >= 32 && i < 48) ? span[i] : whole[i];
  Response later = transact(h, kOpRead, kScopeDie, addr, kSectorOne, 12);
  expect_error(later, false, "read of sector 1 after the write's answer");
  expect_bytes(later, kSectorOne, expected, "read of sector 1 after the write's answer");

  for (int k = 1; k <= 20 && !h.stop(); ++k) {
    uint64_t other = line + uint64_t(k) * kSets;
    h.model.track_line(other, false);
    post(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 16 + (k & 3));
  }
  h.drain();
  int wrong = 0;
  for (int i = 32; i < 64; ++i) wrong += h.mem->peek(addr + uint64_t(i)) != expected[i];
  if (wrong) TB_ERROR("after the eviction %d bytes of sector 1 in memory differ (write answered %s)", wrong,
                      written.error ? "with error" : "OKAY");
}

// ACQUIRES DURING THE CLEAN WALK
// A region with 512 dirty lines leaves write-back, so the walk visits every set and writes
// back through a busy write buffer, while wide acquires advance the epoch and bring scrubber
// visits. Acquires at DEVICE and SYSTEM scope follow each other with gaps of 0 to 6 cycles,
// first 256 before the region change and then until CLEAN_BUSY clears. No fill is pending,
// so every acquire must be answered within 8 cycles of its acceptance.
BZM_TEST(acquire_during_walk) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.program_region(6, kLeaveBase, kLeaveBase + kRegionSpan - 1, kPolicyWb);
  write_dirty_lines(h, kLeaveBase, 512, 16);

  for (int walk = 0; walk < 2 && !h.stop(); ++walk) {
    const char* phase = walk ? "during the walk" : "before the walk";
    if (walk) {
      h.program_region(6, kLeaveBase, kLeaveBase + kRegionSpan - 1, kPolicyWt);
      if (!(h.apb_read(kRegCtrl) & kCtrlCleanBusy)) {
        TB_ERROR("CLEAN_BUSY is clear right after the region left write-back");
        return;
      }
    }
    int acquires = 0, late = 0;
    uint64_t worst = 0, start = h.cycle;
    while (!h.stop() && h.cycle - start < 60000) {
      int id = 32 + 4 * (acquires % 8);
      int tag = post(h, kOpAcquire, acquires & 1 ? kScopeSystem : kScopeDevice, 0, 0, id);
      if (!h.wait_response(id, tag, nullptr, 2000)) {
        TB_ERROR("%s: acquire %d is unanswered 2000 cycles after it was offered", phase, acquires);
        break;
      }
      int key = Harness::key(id, tag);
      uint64_t wait = h.answer_cycle[key] - h.accept_cycle[key];
      worst = wait > worst ? wait : worst;
      late += wait > kAcquireLimit;
      ++acquires;
      h.run(uint64_t(h.rng.range(0, 6)));
      if (!walk && acquires == 256) break;
      if (walk && acquires % 32 == 0 && !(h.apb_read(kRegCtrl) & kCtrlCleanBusy)) break;
    }
    TB_INFO("%s: %d acquires, worst %llu cycles from acceptance to answer", phase, acquires,
            (unsigned long long)worst);
    if (acquires < 256) TB_ERROR("%s: only %d acquires were answered", phase, acquires);
    if (late)
      TB_ERROR("%s: %d of %d acquires were answered later than 8 cycles after acceptance, worst %llu", phase, late,
               acquires, (unsigned long long)worst);
  }
  h.drain();
}

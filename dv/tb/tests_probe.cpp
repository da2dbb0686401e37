#include <cstdio>
#include <cstring>

#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kProbeBase = 0x000000900000ull;
constexpr int kProbeRegion = 7;
constexpr uint64_t kWrittenBytes = 0xFFull;  // bytes 0-7 of the upper half, inside sector 2
constexpr int kWriter = 4;
constexpr int kStreamer = 40;  // another group

// When the no-allocate entry's fill returns, relative to the write and the final read
enum Timing {
  kHeldPastRead,  // held until the final read is answered or has waited 400 cycles
  kBeforeWrite,  // returned before the write is sent
  kWhileWritePending,  // returned while the write waits in the allocating entry
  kReadBeforeAnswer,  // both fills held until the final read has been sent
};

struct Variant {
  int stream_scope;
  int read_scope;  // of the writer's final read of the upper half
  Timing timing;
  bool same_requester = false;  // the writer also sends the streaming read
  bool alloc_first = false;  // kReadBeforeAnswer: the allocating fill returns first
};

const char* scope_name(int scope) { return scope == kScopeDie ? "DIE" : scope == kScopeDevice ? "DEVICE" : "SYSTEM"; }

bool answered_within(Harness& h, int id, int tag, int limit) {
  for (int i = 0; i < limit && !h.stop(); ++i) {
    if (answered(h, id, tag)) return true;
    h.tick();
  }
  return answered(h, id, tag);
}

void set_policy(Harness& h, int policy) {
  h.apb_write(region_reg(kProbeRegion, kRegRegionCtrl), 1u | uint32_t(policy) << 4);
}

// One round on a fresh line of the probe region, which starts as streaming.
void stale_merge_round(Harness& h, uint64_t line, const Variant& v, const char* name) {
  h.model.track_line(line, false);
  uint64_t base = line_addr(line);
  uint64_t upper = base + 64;
  int streamer = v.same_requester ? kWriter : kStreamer;
  uint8_t data[kChunkBytes] = {};
  for (int i = 0; i < kChunkBytes; ++i) data[i] = uint8_t(h.mem->peek(upper + uint64_t(i)) ^ uint8_t(h.rng.range(1, 255)));

  // streaming read of the upper half opens a no-allocate entry, whose fill is held
  int stream = post(h, kOpRead, v.stream_scope, upper, ~0ull, streamer);
  int noalloc = wait_line_ar(h, line, 2000);
  if (noalloc < 0) {
    TB_ERROR("%s: the streaming read allocated no entry", name);
    return;
  }
  h.mem->hold_read_id(noalloc);
  uint64_t noalloc_addr = h.mem->last_ar_addr;
  int noalloc_beats = h.mem->last_ar_beats;

  set_policy(h, kPolicyWb);
  h.run(2);

  // DEVICE read of the lower half allocates an entry of the whole line
  int lower = post(h, kOpRead, kScopeDevice, base, ~0ull, kWriter);
  int alloc = wait_line_ar(h, line, 2000);
  if (alloc < 0) {
    TB_ERROR("%s: the DEVICE read of the lower half allocated no entry", name);
    h.mem->release_read_id(noalloc);
    return;
  }
  uint64_t alloc_addr = h.mem->last_ar_addr;
  int alloc_beats = h.mem->last_ar_beats;

  bool hold_alloc = v.timing == kWhileWritePending || v.timing == kReadBeforeAnswer;
  if (hold_alloc) h.mem->hold_read_id(alloc);

  bool stream_done = false;
  if (v.timing == kBeforeWrite) {
    h.mem->release_read_id(noalloc);
    expect_error(result(h, streamer, stream), false, "streaming read");
    stream_done = true;
  }

  // partial write-back write of sector 2
  uint32_t merges = h.apb_read(kRegCntMerge);
  int write = post(h, kOpWrite, kScopeDie, upper, kWrittenBytes, kWriter, data);
  bool write_early = false;
  if (hold_alloc) {
    h.run(60);
    write_early = answered(h, kWriter, write);
  }
  if (v.timing == kWhileWritePending) {
    h.mem->release_read_id(noalloc);
    expect_error(result(h, streamer, stream), false, "streaming read");
    stream_done = true;
    h.run(20);
    h.mem->release_read_id(alloc);
  }
  bool write_waited = false;
  if (v.timing == kHeldPastRead && !answered_within(h, kWriter, write, 1500)) {
    // the write waits for the held entry, so the round cannot show a merge past it
    write_waited = true;
    h.mem->release_read_id(noalloc);
  }
  uint32_t write_merges = 0;
  int read = -1;
  bool early = false;
  uint32_t read_merges = 0;
  bool after_first = false;  // answered while only the fill returned first had returned
  if (v.timing == kReadBeforeAnswer) {
    // the read follows the write in its group, with neither fill returned
    write_merges = h.apb_read(kRegCntMerge) - merges;
    merges = h.apb_read(kRegCntMerge);
    read = post(h, kOpRead, v.read_scope, upper, ~0ull, kWriter);
    early = answered_within(h, kWriter, read, 200);
    read_merges = h.apb_read(kRegCntMerge) - merges;
    h.mem->release_read_id(v.alloc_first ? alloc : noalloc);
    after_first = answered_within(h, kWriter, read, 200);
    h.mem->release_read_id(v.alloc_first ? noalloc : alloc);
  }
  expect_error(result(h, kWriter, write), false, "partial write-back write");
  if (v.timing != kReadBeforeAnswer) write_merges = h.apb_read(kRegCntMerge) - merges;
  expect_error(result(h, kWriter, lower), false, "DEVICE read of the lower half");

  // the writer's read of the upper half, accepted after the write's answer
  if (v.timing != kReadBeforeAnswer) {
    merges = h.apb_read(kRegCntMerge);
    read = post(h, kOpRead, v.read_scope, upper, ~0ull, kWriter);
    early = answered_within(h, kWriter, read, 400);
    read_merges = h.apb_read(kRegCntMerge) - merges;
    h.mem->release_read_id(noalloc);
  }
  Response rsp = result(h, kWriter, read);
  char what[160];
  std::snprintf(what, sizeof what, "%s: %s read of the written sector", name, scope_name(v.read_scope));
  expect_error(rsp, false, what);
  expect_bytes(rsp, kWrittenBytes, data, what);
  bool seen = true;
  for (int i = 0; i < 8; ++i) seen = seen && rsp.data[i] == data[i];
  if (!stream_done) expect_error(result(h, streamer, stream), false, "streaming read");

  const char* answer = early ? "answered with the fills held" : "answered after a release";
  if (v.timing == kReadBeforeAnswer && !early && after_first)
    answer = v.alloc_first ? "answered after the allocating fill alone" : "answered after the no-allocate fill alone";
  std::printf("%s: no-allocate AR %llx x%d, allocating AR %llx x%d, write merges %u%s%s, read merges %u, %s, %s\n",
              name, (unsigned long long)noalloc_addr, noalloc_beats, (unsigned long long)alloc_addr, alloc_beats,
              write_merges, write_waited ? ", write waited for the held entry" : "",
              write_early ? ", write answered with the fills held" : "", read_merges, answer,
              seen ? "sees the write" : "STALE");

  h.drain();
}

// Each round starts from reset, which leaves the region streaming again without a clean walk.
void run_variants(Harness& h, const std::vector<Variant>& variants) {
  static const char* timings[] = {"held past the read", "returned before the write", "returned while the write waits",
                                  "both held past the read"};
  int round = 0;
  for (const Variant& v : variants) {
    for (int repeat = 0; repeat < 3 && !h.stop(); ++repeat, ++round) {
      char name[160];
      std::snprintf(name, sizeof name, "round %d (%s stream, %s read, %s%s%s)", round, scope_name(v.stream_scope),
                    scope_name(v.read_scope), timings[v.timing], v.same_requester ? ", one requester" : "",
                    v.alloc_first ? ", allocating fill first" : "");
      standard_setup(h);
      h.response_stall = 0.0;
      h.mem->config.snapshot = 1.0;
      h.program_region(kProbeRegion, kProbeBase, kProbeBase + kRegionSpan - 1, kPolicyStream);
      stale_merge_round(h, line_of(kProbeBase) + 1 + uint64_t(round), v, name);
    }
  }
}

}  // namespace

// STALE READ THROUGH A NO-ALLOCATE ENTRY
// A streaming read of the upper half opens a no-allocate entry fetching sectors 2 and 3, whose
// fill is held. The region then becomes write-back, and the writer's DEVICE read of the lower
// half allocates an entry of the whole line, which the writer's partial write of sector 2 may
// join as a write target. Once the write is answered, the writer's read of the upper half must
// return the write's bytes and never merge into the no-allocate entry's older data.
BZM_TEST(noalloc_merge_after_write) {
  run_variants(h, {
                      {kScopeDie, kScopeDie, kHeldPastRead, false},
                      {kScopeDie, kScopeDie, kHeldPastRead, true},
                      {kScopeDevice, kScopeDevice, kHeldPastRead, false},
                      {kScopeDevice, kScopeDie, kHeldPastRead, false},
                      {kScopeDie, kScopeDevice, kHeldPastRead, false},
                  });
}

// The same meeting with the no-allocate fill returned before the write, or while the write
// waits in the allocating entry.
BZM_TEST(noalloc_merge_after_write_timing) {
  run_variants(h, {
                      {kScopeDie, kScopeDie, kBeforeWrite, false},
                      {kScopeDie, kScopeDie, kWhileWritePending, false},
                      {kScopeDevice, kScopeDevice, kWhileWritePending, false},
                      {kScopeDie, kScopeDie, kWhileWritePending, true},
                  });
}

// The writer's read follows its write before the write is answered, with both fills held. One
// group's requests to one line take effect in acceptance order, so the read must return the
// write's bytes whichever fill returns first. The scoreboard binds the read to the write by the
// same rule.
BZM_TEST(noalloc_merge_before_write_answer) {
  run_variants(h, {
                      {kScopeDie, kScopeDie, kReadBeforeAnswer, false, false},
                      {kScopeDie, kScopeDie, kReadBeforeAnswer, false, true},
                      {kScopeDevice, kScopeDevice, kReadBeforeAnswer, false, false},
                      {kScopeDevice, kScopeDie, kReadBeforeAnswer, false, true},
                      {kScopeDie, kScopeDie, kReadBeforeAnswer, true, false},
                  });
}

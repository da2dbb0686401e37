#include <cstdio>
#include <cstring>

#include "tests.h"
#include "traffic.h"

namespace {

constexpr int kReader = 8;  // group 2
constexpr int kLateReader = 24;  // group 6

// Byte masks of the write targets, all inside sector 0
constexpr uint64_t kTargetMasks[3] = {0xFFull, 0xFF00ull, 0xFFFF0000ull};
constexpr int kTargetIds[3] = {16, 17, 18};  // one group, so the writes keep their order
constexpr uint64_t kSectorZero = 0xFFFFFFFFull;

struct Round {
  bool older_fails;
  bool newer_fails;
  int targets;
};

bool answered_within(Harness& h, int id, int tag, int limit) {
  for (int i = 0; i < limit && !h.stop(); ++i) {
    if (answered(h, id, tag)) return true;
    h.tick();
  }
  return answered(h, id, tag);
}

}  // namespace

// WRITE TARGETS HANDED OVER TO A SUPERSEDING FILL
// One to three partial writes of sector 0 of an absent write-back line join the entry O as write
// targets, O's fill is held, and a DEVICE read of the half supersedes O with N, which carries
// the writes' bytes into the line. O is released first, then N. SLVERR is forced on O alone,
// on N alone, or on both. Every write must stay unanswered until N's fill ends and then take
// N's status. When N succeeds, a later read sees every write and memory holds them once the
// set is evicted. When N fails, a later read of the sector gets an error and memory keeps the
// old bytes after the eviction.
BZM_TEST(werr_handover_status) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  const Round rounds[] = {
      {true, false, 1}, {false, true, 1}, {true, true, 1}, {true, false, 3}, {false, true, 3}, {true, true, 3},
  };
  int index = 0;
  for (const Round& round : rounds) {
    if (h.stop()) break;
    uint64_t line = line_of(kWbBase) + 700 + uint64_t(index);
    uint64_t addr = line_addr(line);
    h.model.track_line(line, false);
    uint8_t before[kChunkBytes], data[kChunkBytes], expected[kChunkBytes];
    memory_chunk(h, addr, before);
    random_chunk(h, data);
    std::memcpy(expected, before, sizeof expected);
    uint64_t written = 0;
    char what[128];

    // writes join O
    if (round.older_fails) h.mem->force_read_error(line, kRespSlvErr);
    int tags[3];
    tags[0] = post(h, kOpWrite, kScopeDie, addr, kTargetMasks[0], kTargetIds[0], data);
    int older = wait_line_ar(h, line, 2000);
    if (older < 0) {
      TB_ERROR("round %d: the first write allocated no entry", index);
      break;
    }
    h.mem->hold_read_id(older);
    for (int t = 1; t < round.targets; ++t)
      tags[t] = post(h, kOpWrite, kScopeDie, addr, kTargetMasks[t], kTargetIds[t], data);
    for (int t = 0; t < round.targets; ++t) written |= kTargetMasks[t];
    for (int i = 0; i < kChunkBytes; ++i)
      if (written >> i & 1) expected[i] = data[i];
    h.run(20);

    // N supersedes O
    if (round.newer_fails) h.mem->force_read_error(line, kRespSlvErr);
    int read = post(h, kOpRead, kScopeDevice, addr, ~0ull, kReader);
    int newer = wait_line_ar(h, line, 300);
    if (newer < 0) {
      TB_ERROR("round %d: the DEVICE read allocated no entry past O", index);
      break;
    }
    h.mem->hold_read_id(newer);
    h.run(20);

    h.mem->release_read_id(older);
    for (int t = 0; t < round.targets; ++t)
      if (answered_within(h, kTargetIds[t], tags[t], t == 0 ? 200 : 0))
        TB_ERROR("round %d: write %d was answered while N, which carries its bytes, was held", index, t);
    h.mem->release_read_id(newer);
    for (int t = 0; t < round.targets; ++t) {
      std::snprintf(what, sizeof what, "round %d (O %s, N %s): write %d", index, round.older_fails ? "fails" : "ok",
                    round.newer_fails ? "fails" : "ok", t);
      expect_error(result(h, kTargetIds[t], tags[t]), round.newer_fails, what);
    }
    result(h, kReader, read);

    Response later = transact(h, kOpRead, kScopeDie, addr, kSectorZero, kLateReader);
    std::snprintf(what, sizeof what, "round %d: read of sector 0 after the writes' answers", index);
    expect_error(later, round.newer_fails, what);
    if (!round.newer_fails) expect_bytes(later, written, expected, what);

    for (int k = 1; k <= 20 && !h.stop(); ++k) {
      uint64_t other = line + uint64_t(k) * kSets;
      h.model.track_line(other, false);
      post(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 8 + (k & 3));
    }
    h.drain();
    const uint8_t* kept = round.newer_fails ? before : expected;
    int wrong = 0;
    for (int i = 0; i < kSectorBytes; ++i) wrong += h.mem->peek(addr + uint64_t(i)) != kept[i];
    if (wrong)
      TB_ERROR("round %d: after the eviction %d bytes of sector 0 in memory differ from the %s", index, wrong,
               round.newer_fails ? "old bytes" : "written bytes");
    ++index;
  }
}

#include <cstdio>
#include <cstring>

#include "regs.h"
#include "tests.h"
#include "traffic.h"

namespace {

constexpr int kDropOp = 4;
constexpr uint64_t kFirstBytes = 0xFFull;          // bytes 0-7, sector 0
constexpr uint64_t kSectorZero = 0xFFFFFFFFull;    // sector 0 whole
constexpr int kWriter = 16;                        // group 4
constexpr int kDropper = 17;                       // group 4
constexpr int kOtherGroup = 20;                    // group 5
constexpr int kLateGroup = 24;                     // group 6

bool answered_within(Harness& h, int id, int tag, int limit) {
  for (int i = 0; i < limit && !h.stop(); ++i) {
    if (answered(h, id, tag)) return true;
    h.tick();
  }
  return answered(h, id, tag);
}

void expect_drop_ack(const Response& rsp, bool error, const char* what) {
  if (rsp.op != kRspWriteAck) TB_ERROR("%s: answered with op %d, expected WRITE_ACK", what, rsp.op);
  expect_error(rsp, error, what);
}

// Reads enough other lines of the set that `line` is evicted, then drains.
void evict_set(Harness& h, uint64_t line) {
  for (int k = 1; k <= 20 && !h.stop(); ++k) {
    uint64_t other = line + uint64_t(k) * kSets;
    h.model.track_line(other, false);
    post(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 8 + (k & 3));
  }
  h.drain();
}

int bytes_differing(Harness& h, uint64_t addr, const uint8_t* expected, int first, int count) {
  int differing = 0;
  for (int i = first; i < first + count; ++i) differing += h.mem->peek(addr + uint64_t(i)) != expected[i];
  return differing;
}

}  // namespace

// DROP OF A SECTOR WITH A PENDING FILL
// A partial write W allocates an entry that fetches sector 0 of an absent write-back line, and
// the fill is held. The drop of sector 0, from another group, must wait for the entry, so it is not answered while
// the fill is held. Once W's bytes are in the line, the drop writes the sector back and
// invalidates it. A remote write to the sector after the drop's answer must then survive the
// eviction of the set, since no dirty copy may be left behind.
BZM_TEST(drop_pending_fill) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 40;
  uint64_t line = line_of(kWbBase) + 600;
  uint64_t addr = line_addr(line);
  h.model.track_line(line, false);
  uint8_t data[kChunkBytes];
  random_chunk(h, data);

  int write = post(h, kOpWrite, kScopeDie, addr, kFirstBytes, kWriter, data);
  int entry = wait_line_ar(h, line, 2000);
  if (entry < 0) {
    TB_ERROR("the partial write allocated no entry");
    return;
  }
  h.mem->hold_read_id(entry);
  h.run(5);
  int drop = post(h, kDropOp, kScopeDie, addr, 0x1ull, kLateGroup);
  if (answered_within(h, kLateGroup, drop, 300)) TB_ERROR("the drop was answered while the fill of its sector was held");

  h.mem->release_read_id(entry);
  expect_error(result(h, kWriter, write), false, "partial write");
  expect_drop_ack(result(h, kLateGroup, drop), false, "drop");
  int missing = bytes_differing(h, addr, data, 0, 8);
  if (missing) TB_ERROR("at the drop's answer %d of the write's 8 bytes are not in memory", missing);

  // remote write after the drop, then eviction
  h.model.hand_over(line);
  uint8_t remote[kChunkBytes];
  for (int i = 0; i < kSectorBytes; ++i) {
    remote[i] = uint8_t(h.mem->peek(addr + uint64_t(i)) ^ uint8_t(h.rng.range(1, 255)));
    h.mem->remote_write(h.cycle, addr + uint64_t(i), remote[i], kScopeDevice);
  }
  h.tick();
  evict_set(h, line);
  int overwritten = bytes_differing(h, addr, remote, 0, kSectorBytes);
  if (overwritten) TB_ERROR("evicting the set overwrote %d remote bytes of the dropped sector", overwritten);
}

// DROP OF A SECTOR WITH A WRITE-THROUGH WRITE WAITING FOR ITS B
// Sector 0 of a write-through line is valid, and a partial write W to it has its B held. The
// drop must not be answered before that B. A read of another group accepted behind the drop
// finds sector 0 invalid, so it issues an AR, which waits for W's B, and returns W's bytes.
BZM_TEST(drop_write_through_b) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  uint64_t line = line_of(kWtBase) + 610;
  uint64_t addr = line_addr(line);
  h.model.track_line(line, false);
  expect_error(transact(h, kOpRead, kScopeDie, addr, ~0ull, kOtherGroup), false, "first read");

  uint8_t data[kChunkBytes];
  random_chunk(h, data);
  h.mem->hold_write_line(line);
  uint64_t aw_before = h.mem->aw_count;
  int write = post(h, kOpWrite, kScopeDie, addr, kFirstBytes, kWriter, data);
  h.run(40);
  if (h.mem->aw_count == aw_before) TB_ERROR("the write-through write sent no AW");
  int drop = post(h, kDropOp, kScopeDie, addr, 0x1ull, kDropper);
  int read = post(h, kOpRead, kScopeDie, addr, kSectorZero, kOtherGroup);
  int ar_before = h.mem->ar_per_line[line];
  h.run(300);
  if (answered(h, kDropper, drop)) TB_ERROR("the drop was answered before the B of the earlier write of its sector");
  if (answered(h, kOtherGroup, read)) TB_ERROR("the read behind the drop was answered before the write's B");
  if (h.mem->ar_per_line[line] != ar_before) TB_ERROR("the read behind the drop issued its AR before the write's B");

  h.mem->release_write_line(line);
  expect_drop_ack(result(h, kDropper, drop), false, "drop");
  Response rsp = result(h, kOtherGroup, read);
  expect_error(rsp, false, "read behind the drop");
  expect_bytes(rsp, kFirstBytes, data, "read behind the drop");
  if (h.mem->ar_per_line[line] == ar_before) TB_ERROR("the read behind the drop was served without an AR");
  result(h, kWriter, write);
  h.drain();
}

// READS BEHIND A DROP WITH A WRITE-BACK
// Sector 0 of a write-back line is written whole. The drop's write-back has its B held. Reads
// of the sector from the dropper's group and from another group, accepted after the drop, must
// not be answered and must not read memory before that B. Afterwards both return the written
// bytes from a new fill, and memory holds them.
BZM_TEST(drop_read_behind_writeback) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  uint64_t line = line_of(kWbBase) + 620;
  uint64_t addr = line_addr(line);
  h.model.track_line(line, false);
  uint8_t data[kChunkBytes];
  random_chunk(h, data);
  expect_error(transact(h, kOpWrite, kScopeDie, addr, kSectorZero, kWriter, data), false, "sector write");

  h.mem->hold_write_line(line);
  uint64_t aw_before = h.mem->aw_count;
  int ar_before = h.mem->ar_per_line[line];
  int drop = post(h, kDropOp, kScopeDie, addr, 0x1ull, kDropper);
  int same = post(h, kOpRead, kScopeDie, addr, kSectorZero, kDropper);
  int other = post(h, kOpRead, kScopeDie, addr, kSectorZero, kOtherGroup);
  h.run(300);
  if (h.mem->aw_count == aw_before) TB_ERROR("the drop of a dirty sector sent no AW");
  if (answered(h, kDropper, drop)) TB_ERROR("the drop was answered before the B of its write-back");
  if (answered(h, kDropper, same)) TB_ERROR("the dropper's read was answered before the drop's B");
  if (answered(h, kOtherGroup, other)) TB_ERROR("the other group's read was answered before the drop's B");
  if (h.mem->ar_per_line[line] != ar_before) TB_ERROR("a read behind the drop read memory before the drop's B");

  h.mem->release_write_line(line);
  expect_drop_ack(result(h, kDropper, drop), false, "drop");
  for (int tag : {same, other}) {
    int id = tag == same ? kDropper : kOtherGroup;
    Response rsp = result(h, id, tag);
    expect_error(rsp, false, "read behind the drop");
    expect_bytes(rsp, kSectorZero, data, "read behind the drop");
  }
  if (h.mem->ar_per_line[line] == ar_before) TB_ERROR("the reads behind the drop were served without an AR");
  int missing = bytes_differing(h, addr, data, 0, kSectorBytes);
  if (missing) TB_ERROR("%d bytes of the dropped sector are not in memory", missing);
  h.drain();
}

// DROP OF POISONED SECTORS
// Round 0: a read's fill fails, so sector 0 is poisoned, and a partial write into it is refused
// with an error, which leaves the sector clean. Round 1: a partial write allocates the entry whose
// fill fails, so it is answered with error and its sector is dirty and poisoned. In both rounds
// the drop of sector 0 is answered without error and sends no AW, and a read after it misses and
// returns memory as it was, without the written bytes. Only round 1 counts a poison drop.
BZM_TEST(drop_poisoned_write) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  for (int round = 0; round < 2 && !h.stop(); ++round) {
    uint64_t line = line_of(kWbBase) + 630 + uint64_t(round);
    uint64_t addr = line_addr(line);
    h.model.track_line(line, false);
    uint8_t before[kChunkBytes], data[kChunkBytes];
    memory_chunk(h, addr, before);
    random_chunk(h, data);
    char what[96];

    h.mem->force_read_error(line, kRespSlvErr);
    if (round == 0) {
      expect_error(transact(h, kOpRead, kScopeDie, addr, kSectorZero, kWriter), true, "read of the failed fill");
      std::snprintf(what, sizeof what, "round %d: partial write into the poisoned sector", round);
      expect_error(transact(h, kOpWrite, kScopeDie, addr, kFirstBytes, kWriter, data), true, what);
    } else {
      std::snprintf(what, sizeof what, "round %d: write whose fill fails", round);
      expect_error(transact(h, kOpWrite, kScopeDie, addr, kFirstBytes, kWriter, data), true, what);
    }

    uint32_t drops_before = h.apb_read(kRegCntPoisonDrop);
    uint64_t aw_before = h.mem->aw_count;
    int ar_before = h.mem->ar_per_line[line];
    std::snprintf(what, sizeof what, "round %d: drop of the poisoned sector", round);
    expect_drop_ack(transact(h, kDropOp, kScopeDie, addr, 0x1ull, kDropper), false, what);
    h.run(50);
    if (h.mem->aw_count != aw_before) TB_ERROR("round %d: the drop of a poisoned sector sent an AW", round);
    uint32_t drops = h.apb_read(kRegCntPoisonDrop) - drops_before;
    if (drops != uint32_t(round))
      TB_ERROR("round %d: CNT_POISON_DROP rose by %u, expected %d", round, drops, round);
    if (round == 1 && !(h.apb_read(kRegErrStatus) & kErrPoisonDrop)) TB_ERROR("round 1: ERR_STATUS.POISON_DROP is clear");

    Response rsp = transact(h, kOpRead, kScopeDie, addr, kSectorZero, kOtherGroup);
    std::snprintf(what, sizeof what, "round %d: read after the drop", round);
    expect_error(rsp, false, what);
    expect_bytes(rsp, kSectorZero, before, what);
    if (h.mem->ar_per_line[line] == ar_before) TB_ERROR("round %d: the read after the drop was served without an AR", round);
    if (bytes_differing(h, addr, before, 0, kSectorBytes))
      TB_ERROR("round %d: memory of the dropped sector changed", round);
    h.drain();
  }
}

// DROP BEHIND A READ THAT TAKES THE SECTOR FROM THE ARRAY
// Sector 1 of an absent write-back line is written whole. R1 reads half 0, so its entry E
// fetches sector 0 and R1 will take sector 1 from the array. E's fill is held while a drop of
// sector 1 and a read R2 of sector 1 follow from two other groups. The drop must wait for E,
// R1 must return the written sector 1, and so must R2. Memory holds the sector at the drop's
// answer.
BZM_TEST(drop_behind_read_target) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  // A short B latency, so a drop that did not wait would be answered inside the check's window.
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 40;
  uint64_t line = line_of(kWbBase) + 640;
  uint64_t addr = line_addr(line);
  h.model.track_line(line, false);
  constexpr uint64_t kSectorOne = 0xFFFFFFFF00000000ull;
  uint8_t data[kChunkBytes];
  random_chunk(h, data);
  expect_error(transact(h, kOpWrite, kScopeDie, addr, kSectorOne, kWriter, data), false, "sector 1 write");

  int first = post(h, kOpRead, kScopeDie, addr, ~0ull, kOtherGroup);
  int entry = wait_line_ar(h, line, 2000);
  if (entry < 0) {
    TB_ERROR("the read of half 0 allocated no entry");
    return;
  }
  h.mem->hold_read_id(entry);
  h.run(5);
  int drop = post(h, kDropOp, kScopeDie, addr, 1ull << 32, kDropper);
  h.run(20);
  int second = post(h, kOpRead, kScopeDie, addr, kSectorOne, kLateGroup);
  if (answered_within(h, kDropper, drop, 300)) TB_ERROR("the drop was answered while a read of its sector waited for a fill");

  h.mem->release_read_id(entry);
  Response rsp = result(h, kOtherGroup, first);
  expect_error(rsp, false, "read ordered before the drop");
  expect_bytes(rsp, kSectorOne, data, "read ordered before the drop");
  expect_drop_ack(result(h, kDropper, drop), false, "drop");
  int missing = bytes_differing(h, addr, data, kSectorBytes, kSectorBytes);
  if (missing) TB_ERROR("at the drop's answer %d bytes of sector 1 are not in memory", missing);
  rsp = result(h, kLateGroup, second);
  expect_error(rsp, false, "read of the dropped sector");
  expect_bytes(rsp, kSectorOne, data, "read of the dropped sector");
  h.drain();
}

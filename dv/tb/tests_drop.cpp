#include "harness.h"
#include "tests.h"
#include "traffic.h"

// DROP OF A DIRTY SECTOR
// The drop names sector 0 by one byte. Its answer comes once memory holds the sector, sector 1
// stays dirty in the slice, and a later read of sector 0 misses and returns the written-back bytes.
BZM_TEST(drop_dirty_sector) {
  standard_setup(h);
  uint64_t line = line_of(kWbBase) + 5;
  h.model.track_line(line, false);
  uint64_t addr = line_addr(line);
  uint8_t before[kChunkBytes];
  memory_chunk(h, addr, before);

  uint8_t data[kChunkBytes];
  random_chunk(h, data);
  for (int i = 0; i < kChunkBytes; ++i)
    if (data[i] == before[i]) data[i] = uint8_t(before[i] ^ 0x5A);
  Response write = transact(h, kOpWrite, kScopeDie, addr, ~0ull, 2, data);
  expect_error(write, false, "write-back write");
  uint64_t aw_before = h.mem->aw_count;

  Response drop = transact(h, kOpDrop, kScopeDie, addr, 1ull << 7, 3);
  expect_error(drop, false, "drop of a dirty sector");
  if (drop.op != kRspWriteAck) TB_ERROR("drop answered with op %d, expected WRITE_ACK", drop.op);
  if (h.mem->aw_count != aw_before + 1)
    TB_ERROR("drop of one dirty sector made %llu AXI writes, expected 1",
             (unsigned long long)(h.mem->aw_count - aw_before));
  uint8_t after[kChunkBytes];
  memory_chunk(h, addr, after);
  for (int i = 0; i < kChunkBytes; ++i) {
    uint8_t expected = i < kSectorBytes ? data[i] : before[i];
    if (after[i] != expected) {
      TB_ERROR("memory byte %d is %02x after the drop's answer, expected %02x (%s)", i, after[i], expected,
               i < kSectorBytes ? "written back" : "still dirty in the slice");
      break;
    }
  }

  int tag = post(h, kOpRead, kScopeDie, addr, 0xFFFFFFFFull, 4);
  if (wait_line_ar(h, line) < 0) TB_ERROR("read after the drop was not served from memory");
  Response read = result(h, 4, tag);
  expect_error(read, false, "read after the drop");
  expect_bytes(read, 0xFFFFFFFFull, data, "read of the dropped sector");

  uint64_t ar_seen = h.mem->ar_count;
  Response dirty = transact(h, kOpRead, kScopeDie, addr, 0xFFFFFFFF00000000ull, 5);
  expect_bytes(dirty, 0xFFFFFFFF00000000ull, data, "read of the sector left dirty");
  if (h.mem->ar_count != ar_seen) TB_ERROR("read of the sector left dirty went to memory");
  h.drain();
}

// DROP OF A CLEAN COPY OF A REMOTE LINE
// A DIE read keeps being served from the slice after a remote write until the drop, and the
// first read after the drop's answer returns the remote bytes.
BZM_TEST(drop_remote_refetch) {
  standard_setup(h);
  uint64_t line = line_of(kWtBase) + 9;
  h.model.track_line(line, true);
  uint64_t addr = line_addr(line) + 64;

  Response first = transact(h, kOpRead, kScopeDie, addr, ~0ull, 6);
  expect_error(first, false, "first read");
  uint8_t written[kLineBytes];
  remote_line(h, line, kScopeDevice, written);
  Response stale = transact(h, kOpRead, kScopeDie, addr, ~0ull, 6);
  expect_bytes(stale, ~0ull, first.data, "DIE read served from the slice before the drop");

  uint64_t aw_before = h.mem->aw_count;
  Response drop = transact(h, kOpDrop, kScopeDie, addr, ~0ull, 7);
  expect_error(drop, false, "drop of a clean line");
  if (h.mem->aw_count != aw_before) TB_ERROR("drop of a clean line wrote to memory");

  Response fresh = transact(h, kOpRead, kScopeDie, addr, ~0ull, 6);
  expect_bytes(fresh, ~0ull, written + 64, "read after the drop");
  h.drain();
}

// DROP OF A LINE THAT IS NOT PRESENT
// No AXI traffic, and the answer follows the B of an earlier write-through write of the line.
BZM_TEST(drop_absent_line) {
  standard_setup(h);
  uint64_t line = line_of(kWtBase) + 11;
  h.model.track_line(line, false);
  uint64_t addr = line_addr(line);
  uint64_t ar_before = h.mem->ar_count;
  uint64_t aw_before = h.mem->aw_count;
  Response drop = transact(h, kOpDrop, kScopeDevice, addr, ~0ull, 8);
  expect_error(drop, false, "drop of an absent line");
  if (h.mem->ar_count != ar_before || h.mem->aw_count != aw_before)
    TB_ERROR("drop of an absent line made AXI traffic");

  h.mem->hold_write_line(line);
  uint8_t data[kChunkBytes];
  random_chunk(h, data);
  Response write = transact(h, kOpWrite, kScopeDie, addr + 64, 0xFF00ull, 9, data);
  expect_error(write, false, "write-through write");
  int tag = post(h, kOpDrop, kScopeDie, addr, 1, 10);
  h.run(300);
  if (answered(h, 10, tag)) TB_ERROR("drop answered while an earlier write of its line waits for its B");
  h.mem->release_write_line(line);
  Response late = result(h, 10, tag);
  expect_error(late, false, "drop after the write's B");
  if (h.mem->aw_count != aw_before + 1) TB_ERROR("drop with nothing to write made an AXI write");
  h.drain();
}

// DROPS UNDER RANDOM TRAFFIC
// Every policy, with remote lines, errors off. The mix is also reachable by +drop_mix in any
// random test.
BZM_TEST(rand_drop) {
  standard_setup(h);
  Pool pool;
  add_lines(h, pool, kWbBase, 12, 4, false);
  add_lines(h, pool, kWtBase, 12, 4, false, 8);
  add_lines(h, pool, kUcBase, 8, 4, false, 12);
  add_lines(h, pool, kStreamBase, 8, 4, true, 16);
  TrafficMix mix;
  mix.drop = 10;
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();
  run_traffic(h, pool, 20000, 0.01);
  if (h.model.drops_checked == 0) TB_ERROR("no drop was answered");
}

// DROP OF A POISONED DIRTY SECTOR
// A partial write whose fill fails leaves its sector dirty and poisoned. The sector goes without
// a write and is counted as a poison drop, and the drop has no error.
BZM_TEST(drop_poisoned_sector) {
  standard_setup(h);
  uint64_t line = line_of(kWbBase) + 21;
  h.model.track_line(line, false);
  h.mem->force_read_error(line, kRespSlvErr);
  Response failed = transact(h, kOpWrite, kScopeDie, line_addr(line), 0xFF, 2);
  expect_error(failed, true, "partial write whose fill failed");
  uint64_t aw = h.mem->aw_count;
  Response drop = transact(h, kOpDrop, kScopeDie, line_addr(line), 0xFF, 3);
  expect_error(drop, false, "drop of a poisoned dirty sector");
  if (h.mem->aw_count != aw) TB_ERROR("the poisoned sector was written downstream by the drop");
  h.run(4);
  uint32_t drops = h.apb_read(kRegCntPoisonDrop);
  if (drops != 1) TB_ERROR("CNT_POISON_DROP %u, expected 1", drops);
  if (!(h.apb_read(kRegErrStatus) & kErrPoisonDrop)) TB_ERROR("ERR_STATUS lacks POISON_DROP");
  Response again = transact(h, kOpRead, kScopeDie, line_addr(line), 0xFF, 4);
  expect_error(again, false, "read of the sector after the drop");
  uint8_t memory[kChunkBytes];
  memory_chunk(h, line_addr(line), memory);
  expect_bytes(again, 0xFF, memory, "read of the dropped poisoned sector");
  h.drain();
}

// BRESP ERROR ON A DROP'S WRITE
// The drop is answered with error, the error is counted, the line enters the failed-write
// table, and the requester's next release reports it.
BZM_TEST(drop_write_error) {
  standard_setup(h);
  uint64_t line = line_of(kWbBase) + 23;
  h.model.track_line(line, false);
  transact(h, kOpWrite, kScopeDie, line_addr(line) + 64, ~0ull, 5);
  h.mem->force_write_error(line, kRespSlvErr);
  Response drop = transact(h, kOpDrop, kScopeDie, line_addr(line) + 64, 1ull << 40, 5);
  expect_error(drop, true, "drop whose write had a BRESP error");
  h.run(4);
  if (h.apb_read(kRegCntWrErr) != 1) TB_ERROR("CNT_WR_ERR is not 1 after the drop's failed write");
  if (!(h.apb_read(kRegErrStatus) & kErrWr)) TB_ERROR("ERR_STATUS lacks WR_ERR");
  if ((h.apb_read(kRegFwtCtrl) & 0x1F) != 1) TB_ERROR("the line is not in the failed-write table");
  Response release = transact(h, kOpRelease, kScopeDevice, 0, 0, 5);
  expect_error(release, true, "release after a failed drop");
  Response other = transact(h, kOpRelease, kScopeDevice, 0, 0, 6);
  expect_error(other, false, "release of another requester");
  h.drain();
}

// DROP WRITE-BACK AND THE CLEAN WALK
// A drop writes back a dirty sector of a write-back region whose B is held, and the region
// then leaves write-back. The walk finds nothing dirty, but CLEAN_BUSY must stay set until
// the drop's B.
BZM_TEST(drop_in_clean_walk) {
  standard_setup(h);
  uint64_t base = 0x000000600000ull;
  h.program_region(6, base, base + kRegionSpan - 1, kPolicyWb);
  uint64_t line = line_of(base) + 7;
  h.model.track_line(line, false);
  transact(h, kOpWrite, kScopeDie, line_addr(line), 0xFFFFFFFFull, 12);

  h.mem->hold_write_line(line);
  int tag = post(h, kOpDrop, kScopeDie, line_addr(line), 1, 13);
  h.run(50);
  if (answered(h, 13, tag)) TB_ERROR("drop answered while its write-back waits for its B");
  h.program_region(6, base, base + kRegionSpan - 1, kPolicyWt);
  if (!(h.apb_read(kRegCtrl) & kCtrlCleanBusy)) TB_ERROR("CTRL.CLEAN_BUSY reads 0 right after the region left write-back");
  h.run(10000);
  if (!(h.apb_read(kRegCtrl) & kCtrlCleanBusy))
    TB_ERROR("CTRL.CLEAN_BUSY fell while the drop's write-back waits for its B");
  h.mem->release_write_line(line);
  Response drop = result(h, 13, tag);
  expect_error(drop, false, "drop after its B");
  uint64_t start = h.cycle;
  while ((h.apb_read(kRegCtrl) & kCtrlCleanBusy) && h.cycle - start < 2000 && !h.stop()) h.run(10);
  if (h.apb_read(kRegCtrl) & kCtrlCleanBusy) TB_ERROR("CTRL.CLEAN_BUSY still set 2,000 cycles after the drop's B");
  h.drain();
}

// DROP BEHIND A READ THAT READS THE SECTOR FROM THE ARRAY
// R1 allocates an entry for sector 0 and will read dirty sector 1 from the array at its walk.
// The drop of sector 1 waits for that entry, so R1 gets the written bytes, and a read of
// another group queued behind the drop supersedes nothing.
BZM_TEST(drop_waits_read_target) {
  standard_setup(h);
  uint64_t line = line_of(kWbBase) + 25;
  h.model.track_line(line, false);
  uint64_t addr = line_addr(line);
  uint8_t data[kChunkBytes];
  random_chunk(h, data);
  Response write = transact(h, kOpWrite, kScopeDie, addr, 0xFFFFFFFF00000000ull, 0, data);
  expect_error(write, false, "write of sector 1");

  h.mem->hold_line(line);
  int read_tag = post(h, kOpRead, kScopeDie, addr, ~0ull, 4);
  if (wait_line_ar(h, line) < 0) TB_ERROR("the read of sector 0 made no AXI read");
  int drop_tag = post(h, kOpDrop, kScopeDie, addr, 1ull << 32, 8);
  int late_tag = post(h, kOpRead, kScopeDevice, addr, 0xFFFFFFFF00000000ull, 12);
  h.run(200);
  if (answered(h, 8, drop_tag)) TB_ERROR("drop answered while a read target of its line is pending");
  if (answered(h, 12, late_tag)) TB_ERROR("read behind the queued drop answered before it");
  h.mem->release_line(line);

  Response read = result(h, 4, read_tag);
  expect_error(read, false, "read ordered before the drop");
  expect_bytes(read, 0xFFFFFFFF00000000ull, data, "sector 1 of the read ordered before the drop");
  Response drop = result(h, 8, drop_tag);
  expect_error(drop, false, "drop after the read");
  Response late = result(h, 12, late_tag);
  expect_bytes(late, 0xFFFFFFFF00000000ull, data, "read after the drop");
  uint8_t memory[kChunkBytes];
  memory_chunk(h, addr, memory);
  for (int i = kSectorBytes; i < kChunkBytes; ++i)
    if (memory[i] != data[i]) {
      TB_ERROR("memory byte %d is %02x after the drop, expected %02x", i, memory[i], data[i]);
      break;
    }
  h.drain();
}

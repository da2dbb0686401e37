#include <cstdio>

#include "tests.h"
#include "traffic.h"

constexpr uint64_t kStreamSwitchBase = 0x000000500000ull;  // region 5, starts write-back

// WRITE ANSWERED WITH AN ERROR ACROSS A VALID SECTOR
// A whole-sector write makes sector 0 of a missing line valid and dirty. A partial write W then
// covers bytes of sector 0 and of the invalid sector 1, so it allocates an entry that fetches
// sector 1, and SLVERR is forced on that fill. W is answered with an error, so no later read
// may return its bytes in sector 0, where the earlier write's bytes must stay.
BZM_TEST(write_error_on_valid_sector) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  const int writer = 16, checker = 40;
  uint64_t line = line_of(kWbBase) + 460;
  h.model.track_line(line, false);
  uint64_t addr = line_addr(line);
  uint8_t first[kChunkBytes], second[kChunkBytes];
  random_chunk(h, first);
  random_chunk(h, second);
  for (int i = 0; i < kChunkBytes; ++i)
    if (second[i] == first[i]) second[i] = uint8_t(first[i] + 1);

  uint64_t ars = h.mem->ar_count;
  expect_error(transact(h, kOpWrite, kScopeDie, addr, 0x00000000FFFFFFFFull, writer, first), false,
               "whole-sector write of sector 0");
  if (h.mem->ar_count != ars) TB_ERROR("the whole-sector write of a missing line read the line");

  h.mem->force_read_error(line, kRespSlvErr);
  Response rsp = transact(h, kOpWrite, kScopeDie, addr, 0x000000FF000000FFull, writer, second);
  expect_error(rsp, true, "partial write across sectors 0 and 1 with SLVERR on the fill");
  if (h.mem->ar_count == ars) TB_ERROR("the partial write fetched nothing");

  rsp = transact(h, kOpRead, kScopeDie, addr, 0x00000000FFFFFFFFull, checker);
  expect_error(rsp, false, "read of sector 0 after the failed write");
  expect_bytes(rsp, 0x00000000FFFFFFFFull, first, "read of sector 0 after the failed write");
  h.drain();
}

// WRITE ACROSS A FETCHED AND A VALID SECTOR
// Sector 1 is valid and dirty. W0 allocates an entry that fetches sector 0, whose fill is held
// and then fails. W covers bytes of sectors 0 and 1, so it must wait for the fill instead of
// joining the entry, and a read of sector 1 queues behind it. After the failed fill W covers
// part of the poisoned sector 0, so it is answered with an error, and sector 1 keeps the
// earlier whole-sector write for the queued read and for later reads.
BZM_TEST(write_target_spans_valid_sector) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  const int first_writer = 16, writer = 20, spanning_writer = 24, checker = 40;
  uint64_t line = line_of(kWbBase) + 480;
  h.model.track_line(line, false);
  uint64_t addr = line_addr(line);
  uint8_t whole[kChunkBytes], part[kChunkBytes], spanning[kChunkBytes];
  random_chunk(h, whole);
  random_chunk(h, part);
  random_chunk(h, spanning);
  for (int i = 0; i < kChunkBytes; ++i)
    if (spanning[i] == whole[i]) spanning[i] = uint8_t(whole[i] + 1);

  expect_error(transact(h, kOpWrite, kScopeDie, addr, 0xFFFFFFFF00000000ull, first_writer, whole), false,
               "whole-sector write of sector 1");
  h.mem->force_read_error(line, kRespSlvErr);
  int first = post(h, kOpWrite, kScopeDie, addr, 0xFFull, writer, part);
  int fill = wait_line_ar(h, line, 300);
  if (fill < 0) {
    TB_ERROR("the partial write of sector 0 fetched nothing");
    return;
  }
  h.mem->hold_read_id(fill);
  h.run(5);
  const uint64_t span = 0x0000FFFFFFFF0000ull;  // bytes 16 to 47
  int write = post(h, kOpWrite, kScopeDie, addr, span, spanning_writer, spanning);
  h.run(40);
  if (answered(h, spanning_writer, write)) TB_ERROR("the spanning write was answered before the fill ended");
  int queued = post(h, kOpRead, kScopeDie, addr, 0xFFFFFFFF00000000ull, checker);
  h.run(40);
  if (answered(h, checker, queued)) TB_ERROR("the read of sector 1 passed the waiting write");

  h.mem->release_read_id(fill);
  expect_error(result(h, writer, first), true, "partial write of sector 0 with SLVERR on its fill");
  expect_error(result(h, spanning_writer, write), true, "spanning write after the failed fill");
  const uint8_t* expected = whole;
  Response rsp = result(h, checker, queued);
  expect_error(rsp, false, "read of sector 1 queued behind the spanning write");
  expect_bytes(rsp, 0xFFFFFFFF00000000ull, expected, "read of sector 1 queued behind the spanning write");
  rsp = transact(h, kOpRead, kScopeDie, addr, 0xFFFFFFFF00000000ull, checker);
  expect_error(rsp, false, "read of sector 1 after the spanning write");
  expect_bytes(rsp, 0xFFFFFFFF00000000ull, expected, "read of sector 1 after the spanning write");
  rsp = transact(h, kOpRead, kScopeDie, addr, 0xFFull, checker);
  expect_error(rsp, true, "read of the poisoned sector 0");
  h.drain();
}

// PARTIAL WRITE INTO A POISONED SECTOR
// A read of a missing line fails its fill, which poisons every sector of the line. A whole-sector
// write then clears sector 1. A partial write W covering bytes of the poisoned sector 0 and of
// sector 1 must be answered with an error and write no byte in either sector, and a
// whole-sector write of sector 0 afterwards still clears the poison.
BZM_TEST(write_into_poisoned_sector) {
  standard_setup(h);
  h.response_stall = 0.0;
  const int reader = 8, writer = 16, checker = 40;
  uint64_t line = line_of(kWbBase) + 470;
  h.model.track_line(line, false);
  uint64_t addr = line_addr(line);
  uint8_t whole[kChunkBytes], partial[kChunkBytes], clearing[kChunkBytes];
  random_chunk(h, whole);
  random_chunk(h, partial);
  random_chunk(h, clearing);
  for (int i = 0; i < kChunkBytes; ++i)
    if (partial[i] == whole[i]) partial[i] = uint8_t(whole[i] + 1);

  h.mem->force_read_error(line, kRespSlvErr);
  expect_error(transact(h, kOpRead, kScopeDie, addr, 0xFFull, reader), true, "read whose fill failed");
  expect_error(transact(h, kOpWrite, kScopeDie, addr, 0xFFFFFFFF00000000ull, writer, whole), false,
               "whole-sector write of the poisoned sector 1");

  uint64_t ars = h.mem->ar_count, aws = h.mem->aw_count;
  const uint64_t span = 0x000000FF000000FFull;  // bytes 0 to 7 and 32 to 39
  expect_error(transact(h, kOpWrite, kScopeDie, addr, span, writer, partial), true,
               "partial write into the poisoned sector 0");
  if (h.mem->ar_count != ars || h.mem->aw_count != aws)
    TB_ERROR("the refused write reached memory (%llu AR, %llu AW)",
             (unsigned long long)(h.mem->ar_count - ars), (unsigned long long)(h.mem->aw_count - aws));

  Response rsp = transact(h, kOpRead, kScopeDie, addr, 0xFFFFFFFF00000000ull, checker);
  expect_error(rsp, false, "read of sector 1 after the refused write");
  expect_bytes(rsp, 0xFFFFFFFF00000000ull, whole, "read of sector 1 after the refused write");
  rsp = transact(h, kOpRead, kScopeDie, addr, 0xFFull, checker);
  expect_error(rsp, true, "read of the poisoned sector 0 after the refused write");

  expect_error(transact(h, kOpWrite, kScopeDie, addr, 0xFFFFFFFFull, writer, clearing), false,
               "whole-sector write of the poisoned sector 0");
  rsp = transact(h, kOpRead, kScopeDie, addr, ~0ull, checker);
  expect_error(rsp, false, "read of the half line after the whole-sector writes");
  uint8_t expected[kChunkBytes];
  for (int i = 0; i < kChunkBytes; ++i) expected[i] = i < kSectorBytes ? clearing[i] : whole[i];
  expect_bytes(rsp, ~0ull, expected, "read of the half line after the whole-sector writes");
  h.drain();
}

// WRITE PAST A NO-ALLOCATE COPY
// Sector 0 of a line is left valid and clean, and sector 1 invalid, by a whole-sector write in
// write-back and the clean walk when the region turns streaming. A streaming read R1 of both
// sectors copies sector 0 into its entry and fetches sector 1, whose fill is held. A streaming
// write W of sector 0 follows. A read R2 accepted after W's answer must return W's bytes, and
// would not if it merged into R1's entry with the old copy.
BZM_TEST(write_past_stream_copy) {
  standard_setup(h);
  h.response_stall = 0.0;
  const int first_reader = 8, writer = 16, second_reader = 24;
  h.program_region(5, kStreamSwitchBase, kStreamSwitchBase + kRegionSpan - 1, kPolicyWb);
  uint64_t line = line_of(kStreamSwitchBase) + 230;
  h.model.track_line(line, false);
  uint64_t addr = line_addr(line);
  uint8_t whole[kChunkBytes], written[kChunkBytes];
  random_chunk(h, whole);
  random_chunk(h, written);
  for (int i = 0; i < kChunkBytes; ++i)
    if (written[i] == whole[i]) written[i] = uint8_t(whole[i] + 1);
  expect_error(transact(h, kOpWrite, kScopeDie, addr, 0xFFFFFFFFull, writer, whole), false,
               "whole-sector write of sector 0");
  h.drain();

  h.program_region(5, kStreamSwitchBase, kStreamSwitchBase + kRegionSpan - 1, kPolicyStream);
  uint64_t changed = h.cycle;
  while ((h.apb_read(kRegCtrl) & kCtrlCleanBusy) && !h.stop()) {
    if (h.cycle - changed > 50000) {
      TB_ERROR("CTRL.CLEAN_BUSY still set 50,000 cycles after the region left write-back");
      return;
    }
    h.run(30);
  }

  int first = post(h, kOpRead, kScopeDie, addr, ~0ull, first_reader);
  int fill = wait_line_ar(h, line, 300);
  if (fill < 0) {
    TB_ERROR("the streaming read of sectors 0 and 1 fetched nothing");
    return;
  }
  h.mem->hold_read_id(fill);
  h.run(5);
  int write = post(h, kOpWrite, kScopeDie, addr, 0xFFFFFFFFull, writer, written);
  h.run(60);
  bool early = answered(h, writer, write);
  int second = -1;
  if (early) second = post(h, kOpRead, kScopeDie, addr, ~0ull, second_reader);
  h.run(20);
  h.mem->release_read_id(fill);
  expect_error(result(h, first_reader, first), false, "streaming read R1");
  expect_error(result(h, writer, write), false, "streaming write of sector 0");
  TB_INFO("the write was %s the held fill", early ? "answered during" : "held behind");
  if (!early) second = post(h, kOpRead, kScopeDie, addr, ~0ull, second_reader);
  Response rsp = result(h, second_reader, second);
  expect_error(rsp, false, "streaming read R2 after the write's answer");
  expect_bytes(rsp, 0xFFFFFFFFull, written, "streaming read R2 after the write's answer");
  h.drain();
}

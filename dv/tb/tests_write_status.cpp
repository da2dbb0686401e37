#include <cstdio>

#include "tests.h"
#include "traffic.h"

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

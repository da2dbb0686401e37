#include <vector>

#include "regs.h"
#include "tests.h"
#include "traffic.h"

// CNT_WR_ERR TIMING
// A write-through write gets a BRESP error (SLVERR or DECERR) in cycle t. In two rounds
// CNT_WR_ERR is read with its setup phase in cycle t+1, which must not count the error yet,
// and then in t+3. In two more it is read with its setup in t+2, which must count it.
BZM_TEST(counter_wr_err_timing) {
  standard_setup(h);
  h.response_stall = 0.0;
  for (int round = 0; round < 4 && !h.stop(); ++round) {
    uint64_t line = line_of(kWtBase) + 700 + uint64_t(round);
    h.model.track_line(line, false);
    h.mem->force_write_error(line, round % 2 ? kRespDecErr : kRespSlvErr);
    uint32_t before = h.apb_read(kRegCntWrErr);
    int tag = post(h, kOpWrite, kScopeDevice, line_addr(line), ~0ull, 8);
    uint64_t errors = h.model.write_error_bursts;
    uint64_t start = h.cycle;
    while (h.model.write_error_bursts == errors && !h.stop()) {
      if (h.cycle - start > 2000) {
        TB_ERROR("round %d: no BRESP error within 2000 cycles", round);
        break;
      }
      h.tick();
    }
    if (round < 2) {
      uint32_t early = h.apb_read(kRegCntWrErr);
      if (early != before)
        TB_ERROR("round %d: CNT_WR_ERR read with setup one cycle after the B is %u, expected %u", round, early,
                 before);
    } else {
      h.tick();
    }
    uint32_t count = h.apb_read(kRegCntWrErr);
    if (round >= 2 && count != before + 1)
      TB_ERROR("round %d: CNT_WR_ERR read with setup two cycles after the B is %u, expected %u", round, count,
               before + 1);
    if (round < 2 && count != before + 1)
      TB_ERROR("round %d: CNT_WR_ERR read with setup three cycles after the B is %u, expected %u", round, count,
               before + 1);
    h.wait_response(8, tag);
  }
  h.drain();
}

// PARTIAL WRITE TO A POISONED LINE BEHIND A DROP
// A DIE read of line X fails with SLVERR, so its sectors are poisoned. With every write buffer
// entry held by a write-through write whose B is held, a DROP of the first half of X waits in
// the replay queue for an entry. A write-back SYSTEM write from a third group to the second
// half of X with a partial mask then reaches T2 and is queued behind the drop. Once the Bs are
// released the write is answered with error, and a later read of that half is answered
// with error from the slice, so the poison stays. No assertion may fire on the way.
BZM_TEST(poisoned_write_behind_drop) {
  standard_setup(h);
  h.response_stall = 0.0;
  uint64_t line = line_of(kWbBase) + 77;
  h.model.track_line(line, false);
  h.mem->force_read_error(line, kRespSlvErr);
  Response read = transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 0);
  expect_error(read, true, "read of a line whose fill fails");

  std::vector<uint64_t> held;
  std::vector<std::pair<int, int>> sent;
  for (int k = 0; k < 16; ++k) {
    uint64_t other = line_of(kWtBase) + 900 + uint64_t(k);
    h.model.track_line(other, false);
    h.mem->hold_write_line(other);
    held.push_back(other);
    sent.push_back({16 + k, post(h, kOpWrite, kScopeDie, line_addr(other), ~0ull, 16 + k)});
  }
  h.run(100);
  int drop = post(h, kOpDrop, kScopeDie, line_addr(line), ~0ull, 4);
  h.run(20);
  int write = post(h, kOpWrite, kScopeSystem, line_addr(line) + 64, 0x021150a1410fc021ull, 8);
  h.run(20);
  for (uint64_t other : held) h.mem->release_write_line(other);
  Response written = result(h, 8, write);
  expect_error(written, true, "partial write-back write to a poisoned sector behind a drop");
  result(h, 4, drop);
  for (auto& request : sent) h.wait_response(request.first, request.second);
  uint64_t ars = h.mem->ar_count;
  Response after = transact(h, kOpRead, kScopeDie, line_addr(line) + 64, ~0ull, 9);
  expect_error(after, true, "read of the poisoned half after the refused write");
  if (h.mem->ar_count != ars) TB_ERROR("read of the poisoned half after the refused write went to memory");
  h.drain();
}

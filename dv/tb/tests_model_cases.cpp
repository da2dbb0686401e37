#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kLowSector = 0x00000000FFFFFFFFull;

bool accepted(Harness& h, int id, int tag) { return h.accept_cycle.count(Harness::key(id, tag)) != 0; }

// Reads of fifteen other lines of the set take the other ways, and a sixteenth misses and evicts
// the way taken first under tree-PLRU, which is the line's.
void evict_line(Harness& h, uint64_t line) {
  for (int k = 1; k <= kWays && !h.stop(); ++k) {
    uint64_t other = line + uint64_t(k) * kSets;
    h.model.track_line(other, false);
    expect_error(transact(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 32 + 4 * (k % 8)), false,
                 "read of another line of the set");
  }
}

// Every AW of the test, as its line and first sector, in issue order.
struct AwLog {
  std::vector<std::pair<uint64_t, int>> writes;
  uint64_t seen = 0;
  Harness* harness = nullptr;
  ~AwLog() {
    if (harness) harness->tick_hook = nullptr;
  }
  void attach(Harness& h) {
    harness = &h;
    seen = h.mem->aw_count;
    h.tick_hook = [this, &h](uint64_t) {
      if (h.mem->aw_count == seen) return;
      seen = h.mem->aw_count;
      writes.emplace_back(line_of(h.mem->last_aw_addr), int((h.mem->last_aw_addr >> 5) & 3));
    };
  }
  // First sector of the next AW of the line after the first `from` writes, or -1.
  int find(uint64_t line, size_t from) const {
    for (size_t i = from; i < writes.size(); ++i)
      if (writes[i].first == line) return writes[i].second;
    return -1;
  }
  int wait(Harness& h, uint64_t line, size_t from, uint64_t limit = 2000) const {
    for (uint64_t start = h.cycle; find(line, from) < 0 && h.cycle - start <= limit && !h.stop();) h.tick();
    return find(line, from);
  }
};

struct Beats {
  uint64_t r;
  uint64_t w;
};

// Memory answers in 40 cycles, `line` is tracked and every AW is logged. Returns the beat counts
// that check_counters compares with at the end.
Beats slow_setup(Harness& h, uint64_t line, AwLog& aw) {
  standard_setup(h);
  Beats start{h.mem->r_beats, h.mem->w_beats};
  h.mem->config.latency_min = 40;
  h.mem->config.latency_max = 40;
  h.model.track_line(line, false);
  aw.attach(h);
  return start;
}

// Posts a DIE read of chunk 0 with i_rsp_ready held low and waits for its AR. Returns the tag,
// or -1 after reporting `what`.
int held_die_read(Harness& h, uint64_t line, const char* what) {
  h.response_stall = 1.0;
  int tag = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 4);
  if (wait_line_ar(h, line) < 0) {
    TB_ERROR("%s", what);
    return -1;
  }
  return tag;
}

bool fill_returned(Harness& h, const char* what) {
  return wait_for(h, [&] { return h.mem->reads_in_flight() == 0; }, 400, what);
}

// Neither the DIE read (requester 4) nor the DEVICE read (requester 8) may be answered while
// i_rsp_ready is low. It is raised, and the DIE read must then be answered without error.
bool answers_after_stall(Harness& h, int die, int device, Response& die_rsp, Response& device_rsp) {
  if (answered(h, 4, die) || answered(h, 8, device)) TB_ERROR("a read was answered while i_rsp_ready was low");
  h.response_stall = 0.0;

  if (!h.wait_response(4, die, &die_rsp) || !h.wait_response(8, device, &device_rsp)) return false;
  expect_error(die_rsp, false, "DIE read filled before the failed fill");
  return true;
}

void write_chunk(Harness& h, uint64_t addr, uint64_t mask, uint8_t* data) {
  random_chunk(h, data);
  expect_error(transact(h, kOpWrite, kScopeDie, addr, mask, 0, data), false, "write-back write");
}

}  // namespace

// FAILED FILL OVER A FILLED ENTRY
// Sector 0 of a write-back line is dirty, and the line is evicted with its B held to fail. A DIE
// read of chunk 0 takes sector 0 from the eviction and sectors 1 to 3 from one AR, and fills.
// i_rsp_ready is held low from then on, so its walk cannot answer. A second evicted line is read
// with its R beats held, so its downstream part stays outstanding. A DEVICE read of chunk 0 then
// misses on the line filled at DIE and allocates, and its entry needs sector 1 from memory,
// which the eviction does not hold. It cannot be served from evicted data while the other
// downstream part is outstanding, so it waits for the B. The B fails, the DEVICE read completes
// as a failed fill with error, and the DIE read still returns the evicted and the read bytes.
BZM_TEST(model_case_failed_fill_over_filled) {
  uint64_t line = line_of(kWbBase) + 90;
  uint64_t blocker = line_of(kWbBase) + 91;
  AwLog aw;
  Beats start = slow_setup(h, line, aw);
  h.model.track_line(blocker, false);

  // both lines evicted with their B held
  uint8_t written[kChunkBytes], blocker_written[kChunkBytes], memory[kChunkBytes], blocker_memory[kChunkBytes];
  memory_chunk(h, line_addr(line), memory);
  memory_chunk(h, line_addr(blocker), blocker_memory);
  write_chunk(h, line_addr(line), kLowSector, written);
  h.mem->force_write_error(line, kRespSlvErr);
  h.mem->hold_write_line(line);
  size_t before = aw.writes.size();
  evict_line(h, line);
  if (aw.wait(h, line, before) != 0) {
    TB_ERROR("no eviction of sector 0 of the line");
    return;
  }
  write_chunk(h, line_addr(blocker), kLowSector, blocker_written);
  h.mem->hold_write_line(blocker);
  before = aw.writes.size();
  evict_line(h, blocker);
  if (aw.wait(h, blocker, before) != 0) {
    TB_ERROR("no eviction of sector 0 of the second line");
    return;
  }
  h.run(20);

  // DIE read fills from the eviction and memory
  int die = held_die_read(h, line, "no AXI read of sectors 1 to 3 of the evicted line while its B is held");
  if (die < 0) return;
  if (int((h.mem->last_ar_addr >> 5) & 3) != 1 || h.mem->last_ar_beats != 3)
    TB_ERROR("AR of the evicted line from sector %d, %d beats, expected sectors 1 to 3",
             int((h.mem->last_ar_addr >> 5) & 3), h.mem->last_ar_beats);
  if (!fill_returned(h, "last R beat of the DIE fill")) return;
  h.run(30);

  // the second line's downstream part stays outstanding
  h.mem->hold_line(blocker);
  int held = post(h, kOpRead, kScopeDie, line_addr(blocker), ~0ull, 12);
  if (wait_line_ar(h, blocker) < 0) {
    TB_ERROR("no AXI read of sectors 1 to 3 of the second evicted line");
    return;
  }

  // DEVICE read allocates and waits for the B
  uint32_t allocs = h.apb_read(reg_cnt_alloc(2));
  int ars = h.mem->ar_per_line[line];
  int device = post(h, kOpRead, kScopeDevice, line_addr(line), ~0ull, 8);
  if (!wait_for(h, [&] { return accepted(h, 8, device); }, 400, "acceptance of the DEVICE read")) return;
  h.run(200);
  uint32_t allocated = h.apb_read(reg_cnt_alloc(2)) - allocs;
  if (allocated != 1)
    TB_ERROR("CNT_ALLOC(2) rose by %u for the DEVICE read of the line filled at DIE, expected 1", allocated);
  if (h.mem->ar_per_line[line] != ars) TB_ERROR("the DEVICE read went downstream past the held B");
  if (h.mem->writes_in_flight() == 0) TB_ERROR("a held B was returned");

  // the B fails while the DIE walk is held
  uint64_t errors = h.mem->b_errors;
  h.mem->release_write_line(line);
  if (!wait_for(h, [&] { return h.mem->b_errors != errors; }, 400, "BRESP error of the eviction")) return;
  h.run(100);
  Response die_rsp, device_rsp;
  if (!answers_after_stall(h, die, device, die_rsp, device_rsp)) return;
  expect_bytes(die_rsp, kLowSector, written, "sector 0 taken from the eviction");
  expect_bytes(die_rsp, ~kLowSector, memory, "sector 1 read from memory");
  expect_error(device_rsp, true, "DEVICE read behind the failed write-back");
  if (h.mem->ar_per_line[line] != ars) TB_ERROR("the failed fill went downstream");
  TB_INFO("DEVICE read accepted @%llu, eviction B error @%llu, answers @%llu (DIE) and @%llu (DEVICE)",
          (unsigned long long)h.accept_cycle[Harness::key(8, device)], (unsigned long long)h.mem->last_b_cycle,
          (unsigned long long)h.answer_cycle[Harness::key(4, die)],
          (unsigned long long)h.answer_cycle[Harness::key(8, device)]);

  h.mem->release_line(blocker);
  h.mem->release_write_line(blocker);
  Response held_rsp;
  if (!h.wait_response(12, held, &held_rsp)) return;
  expect_error(held_rsp, false, "read of the second evicted line");
  expect_bytes(held_rsp, kLowSector, blocker_written, "sector 0 of the second line");
  expect_bytes(held_rsp, ~kLowSector, blocker_memory, "sector 1 of the second line");
  h.drain();

  // poisoned or in the failed-write table, the line answers with error
  Response later = transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 16);
  expect_error(later, true, "later DIE read of the line");
  if (h.mem->ar_per_line[line] != ars) TB_ERROR("the later read went downstream");
  h.drain();
  uint32_t status = h.apb_read(kRegErrStatus);
  if (!(status & kErrWr)) TB_ERROR("ERR_STATUS %08x lacks WR_ERR", status);
  if (status & kErrRd) TB_ERROR("ERR_STATUS %08x has RD_ERR, though no read burst failed", status);
  check_counters(h, start.r, start.w);
}

// R ERROR AFTER A FILLED ENTRY
// A write-back line is written in chunk 0, evicted and written to memory. A DIE read fills the
// line from memory, and i_rsp_ready is held low so its walk cannot answer. A DEVICE read of the
// same chunk misses on the line filled at DIE and its fill returns SLVERR. The DEVICE read gets
// an error and the DIE read the written bytes.
BZM_TEST(model_case_read_error_over_filled) {
  uint64_t line = line_of(kWbBase) + 100;
  AwLog aw;
  Beats start = slow_setup(h, line, aw);

  uint8_t written[kChunkBytes];
  write_chunk(h, line_addr(line), ~0ull, written);
  evict_line(h, line);
  if (aw.wait(h, line, 0) != 0) {
    TB_ERROR("no eviction of chunk 0 of the line");
    return;
  }
  h.drain();

  // DIE read fills from memory
  int die = held_die_read(h, line, "no AXI read for the DIE read");
  if (die < 0) return;
  if (!fill_returned(h, "last R beat of the DIE fill")) return;
  h.run(30);

  // DEVICE read fails
  h.mem->force_read_error(line, kRespSlvErr);
  int device = post(h, kOpRead, kScopeDevice, line_addr(line), ~0ull, 8);
  if (wait_line_ar(h, line) < 0) {
    TB_ERROR("no AXI read for the DEVICE read while i_rsp_ready is low");
    return;
  }
  if (!fill_returned(h, "last R beat of the DEVICE fill")) return;
  h.run(100);
  Response die_rsp, device_rsp;
  if (!answers_after_stall(h, die, device, die_rsp, device_rsp)) return;
  expect_bytes(die_rsp, ~0ull, written, "DIE read filled before the failed fill");
  expect_error(device_rsp, true, "DEVICE read whose fill returned SLVERR");
  h.drain();
  uint32_t status = h.apb_read(kRegErrStatus);
  if (!(status & kErrRd)) TB_ERROR("ERR_STATUS %08x lacks RD_ERR", status);
  check_counters(h, start.r, start.w);
}

// READ BEHIND A DROP AND AN EVICTION
// Every sector of a write-back line is dirty. A drop of chunk 1 writes sectors 2 and 3 back and
// its B is held. The line is then evicted with sectors 0 and 1, and that write-back waits behind
// the drop's. Reads of both chunks miss. The eviction is the newest write of the line, but the
// drop's holds sectors 2 and 3, so the reads wait. Once the drop's B is in, they are served from
// the eviction, whose B is still held, and from an AR of sectors 2 and 3 issued after that B.
// Chunk 1 returns the dropped bytes, now in memory, and chunk 0 the evicted ones.
BZM_TEST(model_case_read_behind_drop) {
  uint64_t line = line_of(kWbBase) + 110;
  AwLog aw;
  Beats start = slow_setup(h, line, aw);

  uint8_t low[kChunkBytes], high[kChunkBytes];
  write_chunk(h, line_addr(line), ~0ull, low);
  write_chunk(h, line_addr(line) + 64, ~0ull, high);

  // drop of chunk 1, B held
  h.mem->hold_write_line(line);
  int drop = post(h, kOpDrop, kScopeDie, line_addr(line) + 64, ~0ull, 16);
  if (aw.wait(h, line, 0) != 2) {
    TB_ERROR("no write-back of sectors 2 and 3 for the drop");
    return;
  }
  h.run(20);

  // eviction of sectors 0 and 1 waits behind it
  size_t before = aw.writes.size();
  evict_line(h, line);
  h.run(50);
  if (aw.writes.size() != before) TB_ERROR("an AXI write was issued while the drop's B was held");

  int ars = h.mem->ar_per_line[line];
  int read_high = post(h, kOpRead, kScopeDie, line_addr(line) + 64, ~0ull, 8);
  int read_low = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 12);
  h.run(300);
  if (!accepted(h, 8, read_high) || !accepted(h, 12, read_low)) TB_ERROR("the reads were not accepted");
  if (h.mem->ar_per_line[line] != ars) TB_ERROR("the line was read downstream while the drop's B was held");
  if (answered(h, 8, read_high) || answered(h, 12, read_low))
    TB_ERROR("a read was answered while the drop's B was held");
  if (answered(h, 16, drop)) TB_ERROR("the drop was answered before its B");

  // drop's B in, eviction's B held
  uint64_t bs = h.mem->b_count;
  h.mem->release_write_line(line);
  if (!wait_for(h, [&] { return h.mem->b_count != bs; }, 400, "B of the drop's write-back")) return;
  h.mem->hold_write_line(line);
  uint64_t drop_b = h.cycle;
  if (aw.wait(h, line, before) != 0) {
    TB_ERROR("no eviction of sectors 0 and 1 after the drop's B");
    return;
  }
  Response drop_rsp;
  if (!h.wait_response(16, drop, &drop_rsp)) return;
  expect_error(drop_rsp, false, "drop");
  if (drop_rsp.op != kRspWriteAck) TB_ERROR("drop answered with op %d, expected WRITE_ACK", drop_rsp.op);

  bool served = wait_for(h, [&] { return answered(h, 8, read_high) && answered(h, 12, read_low); }, 2000,
                         "answers of the reads while the eviction's B is held");
  if (served && h.mem->writes_in_flight() == 0) TB_ERROR("the eviction's B was returned before the reads' answers");
  if (h.mem->ar_per_line[line] != ars + 1)
    TB_ERROR("%d AXI reads of the line, expected 1", h.mem->ar_per_line[line] - ars);
  else if (h.mem->last_ar_cycle <= drop_b || int((h.mem->last_ar_addr >> 5) & 3) != 2 || h.mem->last_ar_beats != 2)
    TB_ERROR("AR @%llu of sector %d, %d beats; expected sectors 2 and 3 after the drop's B @%llu",
             (unsigned long long)h.mem->last_ar_cycle, int((h.mem->last_ar_addr >> 5) & 3), h.mem->last_ar_beats,
             (unsigned long long)drop_b);
  TB_INFO("drop B @%llu, AR of sectors 2 and 3 @%llu, reads answered @%llu and @%llu with the eviction's B held",
          (unsigned long long)drop_b, (unsigned long long)h.mem->last_ar_cycle,
          (unsigned long long)h.answer_cycle[Harness::key(8, read_high)],
          (unsigned long long)h.answer_cycle[Harness::key(12, read_low)]);
  h.mem->release_write_line(line);

  Response high_rsp, low_rsp;
  if (!h.wait_response(8, read_high, &high_rsp) || !h.wait_response(12, read_low, &low_rsp)) return;
  expect_error(high_rsp, false, "read of the dropped chunk");
  expect_bytes(high_rsp, ~0ull, high, "read of the dropped chunk");
  expect_error(low_rsp, false, "read of the evicted chunk");
  expect_bytes(low_rsp, ~0ull, low, "read of the evicted chunk");
  h.drain();
  check_counters(h, start.r, start.w);
}

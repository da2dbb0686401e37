#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kLowSector = 0x00000000FFFFFFFFull;

// Ticks until the request is accepted; false when it never is.
bool wait_accept(Harness& h, int id, int tag, uint64_t limit = 2000) {
  uint64_t start = h.cycle;
  while (!h.accept_cycle.count(Harness::key(id, tag))) {
    if (h.stop()) return false;
    if (h.cycle - start > limit) {
      TB_ERROR("id %d tag %d not accepted within %llu cycles", id, tag, (unsigned long long)limit);
      return false;
    }
    h.tick();
  }
  return true;
}

bool wait_aw(Harness& h, uint64_t count, uint64_t limit = 4000) {
  uint64_t start = h.cycle;
  while (h.mem->aw_count < count) {
    if (h.stop()) return false;
    if (h.cycle - start > limit) {
      TB_ERROR("no AXI write within %llu cycles", (unsigned long long)limit);
      return false;
    }
    h.tick();
  }
  return true;
}

// Fills the other fifteen ways of the line's set and reads a sixteenth line, whose victim under
// tree-PLRU is the way the line took first. Returns once the eviction's AW has been seen.
bool evict_line(Harness& h, uint64_t line) {
  for (int k = 1; k < kWays; ++k) {
    uint64_t other = line + uint64_t(k) * kSets;
    h.model.track_line(other, false);
    post(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 32 + 4 * (k % 8));
  }
  h.drain();
  uint64_t aws = h.mem->aw_count;
  uint64_t last = line + uint64_t(kWays) * kSets;
  h.model.track_line(last, false);
  post(h, kOpRead, kScopeDie, line_addr(last), ~0ull, 32);
  return wait_aw(h, aws + 1);
}

// Misses of sixteen new lines of the set, which under tree-PLRU take every way once, so the line
// is evicted even when its write-back cannot send its AW yet.
void evict_line_again(Harness& h, uint64_t line) {
  for (int k = kWays + 1; k <= 2 * kWays && !h.stop(); ++k) {
    uint64_t other = line + uint64_t(k) * kSets;
    h.model.track_line(other, false);
    transact(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 32 + 4 * (k % 8));
  }
}

void check_error_status(Harness& h) {
  uint32_t status = h.apb_read(kRegErrStatus);
  if (!(status & kErrWr)) TB_ERROR("ERR_STATUS %08x lacks WR_ERR after a BRESP error", status);
  if (status & kErrRd) TB_ERROR("ERR_STATUS %08x has RD_ERR, though no read burst failed", status);
}

}  // namespace

// FAILED WRITES AND WAITING READS
// A write-back line with sector 0 dirty is evicted and its B, held, returns SLVERR. The line is
// written again in sector 1 alone and evicted a second time, and that write-back waits behind the
// first. Two reads of the line are accepted while the B is held. The newest eviction holds sector
// 1, but the older one holds sector 0, which the reads' entry must fetch, so the fill cannot be
// forwarded and waits for the failing B. Both reads get an error, the line is never read
// downstream, and it answers later reads with error.
BZM_TEST(evicted_line_reads_fail) {
  standard_setup(h);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  h.mem->config.latency_min = 40;
  h.mem->config.latency_max = 40;
  for (int round = 0; round < 2 && !h.stop(); ++round) {
    uint64_t line = line_of(kWbBase) + 60 + uint64_t(round);
    h.model.track_line(line, false);
    uint8_t data[kChunkBytes];
    random_chunk(h, data);
    expect_error(transact(h, kOpWrite, kScopeDie, line_addr(line), kLowSector, 0, data), false,
                 "full-sector write");
    h.mem->force_write_error(line, kRespSlvErr);
    h.mem->hold_write_line(line);
    if (!evict_line(h, line)) return;
    random_chunk(h, data);
    expect_error(transact(h, kOpWrite, kScopeDie, line_addr(line), ~kLowSector, 0, data), false,
                 "full-sector write of sector 1");
    evict_line_again(h, line);

    // in the second round the reads arrive a while after the second eviction
    if (round == 1) h.run(200);
    int low = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 8);
    int high = post(h, kOpRead, kScopeDie, line_addr(line) + 64, ~0ull, 12);
    if (!wait_accept(h, 8, low) || !wait_accept(h, 12, high)) return;
    h.run(300);
    if (answered(h, 8, low) || answered(h, 12, high))
      TB_ERROR("round %d: a read was answered while the older eviction's B was held", round);
    h.mem->release_write_line(line);
    Response first, second;
    if (!h.wait_response(8, low, &first) || !h.wait_response(12, high, &second)) return;
    expect_error(first, true, "read that waited on a failed eviction");
    expect_error(second, true, "second read that waited on a failed eviction");
    if (h.mem->ar_per_line[line] != 0)
      TB_ERROR("round %d: %d AXI reads of a line whose reads waited on a failed write", round,
               h.mem->ar_per_line[line]);
    h.drain();
    Response later = transact(h, kOpRead, kScopeDie, line_addr(line) + 64, ~0ull, 16);
    expect_error(later, true, "later read of the line");
    if (h.mem->ar_per_line[line] != 0) TB_ERROR("round %d: later read went downstream", round);
  }
  h.drain();
  check_error_status(h);
  uint32_t in_table = h.apb_read(kRegFwtCtrl) & 0x1F;
  if (in_table != 2) TB_ERROR("failed-write table holds %u lines, expected 2", in_table);
  check_counters(h, r_base, w_base);
}

// An uncached read of sectors 2 and 3 is allocated while AR is stalled and waits for issue. A
// write of sector 0 of the same line then goes downstream and fails. When AR resumes the read is
// answered with error and never issued, because its line is in the failed-write table.
BZM_TEST(queued_read_after_failed_write) {
  standard_setup(h);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  h.mem->config.latency_min = 40;
  h.mem->config.latency_max = 40;
  h.mem->config.aw_ready = 1.0;
  h.mem->config.w_ready = 1.0;
  uint64_t line = line_of(kUcBase) + 70;
  uint64_t other = line_of(kWbBase) + 71;
  h.model.track_line(line, false);
  h.model.track_line(other, false);

  h.mem->config.ar_ready = 0.0;
  uint64_t ars = h.mem->ar_count;
  int blocker = post(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 4);
  int read = post(h, kOpRead, kScopeDie, line_addr(line) + 64, ~0ull, 8);
  if (!wait_accept(h, 4, blocker) || !wait_accept(h, 8, read)) return;
  h.run(20);

  h.mem->force_write_error(line, kRespSlvErr);
  uint64_t aws = h.mem->aw_count;
  uint8_t data[kChunkBytes];
  random_chunk(h, data);
  expect_error(transact(h, kOpWrite, kScopeDie, line_addr(line), kLowSector, 0, data), false,
               "uncached write");
  if (!wait_aw(h, aws + 1)) return;
  for (int i = 0; i < 400 && (h.apb_read(kRegFwtCtrl) & 0x1F) == 0 && !h.stop(); ++i) h.tick();
  if ((h.apb_read(kRegFwtCtrl) & 0x1F) != 1) {
    TB_ERROR("the failed write did not enter the failed-write table");
    return;
  }
  if (h.mem->ar_count != ars) TB_ERROR("an AXI read passed while ARREADY was low");
  if (answered(h, 8, read)) TB_ERROR("the uncached read was answered before AR resumed");

  h.mem->config.ar_ready = 1.0;
  Response rsp;
  if (!h.wait_response(8, read, &rsp)) return;
  expect_error(rsp, true, "queued read of a line whose write failed");
  if (h.mem->ar_per_line[line] != 0) TB_ERROR("the queued read of the failed line went downstream");
  Response ok;
  if (!h.wait_response(4, blocker, &ok)) return;
  expect_error(ok, false, "read of another line");
  h.drain();
  check_error_status(h);
  check_counters(h, r_base, w_base);
}

// A line with every sector dirty is evicted and its B fails late. A read accepted before the B is
// served from the eviction and keeps its data, and so does a later hit on the filled line.
BZM_TEST(forwarded_read_failed_write) {
  standard_setup(h);
  h.mem->config.latency_min = 300;
  h.mem->config.latency_max = 300;
  uint64_t line = line_of(kWbBase) + 80;
  h.model.track_line(line, false);
  uint8_t low[kChunkBytes], high[kChunkBytes];
  random_chunk(h, low);
  random_chunk(h, high);
  expect_error(transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 0, low), false, "write");
  expect_error(transact(h, kOpWrite, kScopeDie, line_addr(line) + 64, ~0ull, 0, high), false, "write");
  h.mem->force_write_error(line, kRespSlvErr);
  if (!evict_line(h, line)) return;

  int read = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 8);
  if (!wait_accept(h, 8, read)) return;
  if (h.mem->writes_in_flight() == 0) {
    TB_ERROR("the eviction's B came before the read was accepted");
    return;
  }
  Response rsp;
  if (!h.wait_response(8, read, &rsp)) return;
  expect_error(rsp, false, "read served from the eviction");
  expect_bytes(rsp, ~0ull, low, "read served from the eviction");
  if (h.mem->ar_per_line[line] != 0) TB_ERROR("the read of an evicted line went downstream");
  h.drain();
  Response hit = transact(h, kOpRead, kScopeDie, line_addr(line) + 64, ~0ull, 12);
  expect_error(hit, false, "hit on the line filled from the eviction");
  expect_bytes(hit, ~0ull, high, "hit on the line filled from the eviction");
  h.drain();
}

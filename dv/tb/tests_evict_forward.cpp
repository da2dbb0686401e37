#include "tests.h"
#include "traffic.h"

namespace {

// Sector k of a line as a mask over the chunk that holds it.
uint64_t sector_mask(int sector) { return sector & 1 ? 0xFFFFFFFF00000000ull : 0x00000000FFFFFFFFull; }

uint64_t sector_addr(uint64_t line, int sector) { return line_addr(line) + uint64_t(sector / 2) * 64; }

// Writes random bytes into the sectors of `line` set in `dirty`, and keeps them in `written`.
void write_sectors(Harness& h, uint64_t line, unsigned dirty, std::vector<uint8_t>& written, const char* what) {
  for (int s = 0; s < 4; ++s) {
    if (!(dirty >> s & 1)) continue;
    uint8_t data[kChunkBytes];
    random_chunk(h, data);
    for (int b = 0; b < 32; ++b) written[size_t(s * 32 + b)] = data[(s & 1) * 32 + b];
    expect_error(transact(h, kOpWrite, kScopeDie, sector_addr(line, s), sector_mask(s), 1, data), false, what);
  }
}

// Sixteen lines of `set`, tags 10 to 25, written in the sectors of `dirty`, with their Bs held
// and failing with SLVERR when `error` is set. Returns the bytes of each line.
std::vector<std::vector<uint8_t>> write_set(Harness& h, int set, unsigned dirty, bool error, const char* what) {
  std::vector<std::vector<uint8_t>> written;
  for (int tag = 10; tag <= 25 && !h.stop(); ++tag) {
    uint64_t line = line_of(kWbBase) + uint64_t(set) + uint64_t(tag) * kSets;
    h.model.track_line(line, false);
    written.emplace_back(kLineBytes, 0);
    write_sectors(h, line, dirty, written.back(), what);
    h.mem->hold_write_line(line);
    if (error) h.mem->force_write_error(line, kRespSlvErr);
  }
  return written;
}

void slow_setup(Harness& h) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.latency_min = 40;
  h.mem->config.latency_max = 40;
}

struct Round {
  unsigned dirty;  // sectors written before the eviction
  int read_chunk;  // chunk read after it
  bool error;      // the write-back's B is an error
  int r_error;     // sector whose R beat is an error, or -1
};

// READ AFTER A PARTLY DIRTY EVICTION
// Sixteen lines of one set are written in the same sectors, so each holds those sectors dirty and
// the others invalid. A read of a seventeenth line evicts one of them, and every B of the set is
// held. A read of a chunk of the evicted line is then answered without waiting for the B: the
// dirty sectors come from the eviction and the others from one AR for the first to the last of
// them, issued while the B is held. In the error rounds the B then fails, the read keeps its data
// and the line still hits afterwards.
void run_rounds(Harness& h, const std::vector<Round>& rounds) {
  slow_setup(h);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  int set = 40;
  for (const Round& round : rounds) {
    if (h.stop()) break;
    auto line_at = [&](int tag) { return line_of(kWbBase) + uint64_t(set) + uint64_t(tag) * kSets; };
    auto written = write_set(h, set, round.dirty, round.error, "write of a dirty sector");
    h.drain();

    // the seventeenth line evicts one of the sixteen
    uint64_t aws = h.mem->aw_count;
    uint64_t last = line_at(26);
    h.model.track_line(last, false);
    post(h, kOpRead, kScopeDie, line_addr(last), 0xFF, 2);
    for (int i = 0; i < 400 && h.mem->aw_count == aws && !h.stop(); ++i) h.tick();
    if (h.mem->aw_count == aws) {
      TB_ERROR("dirty %x: no eviction of the set", round.dirty);
      break;
    }
    uint64_t victim = line_of(h.mem->last_aw_addr);
    int index = int((victim - line_at(10)) / kSets);
    if (index < 0 || index > 15 || line_at(10 + index) != victim) {
      TB_ERROR("dirty %x: eviction of line %llx, not one of the set's written lines", round.dirty,
               (unsigned long long)victim);
      break;
    }

    int ars = h.mem->ar_per_line[victim];
    if (round.r_error >= 0) h.mem->force_read_error_sector(victim, round.r_error, kRespSlvErr);
    int read = post(h, kOpRead, kScopeDie, line_addr(victim) + uint64_t(round.read_chunk) * 64, ~0ull, 4);
    Response rsp;
    uint64_t start = h.cycle;
    while (!answered(h, 4, read) && h.cycle - start < 2000 && !h.stop()) h.tick();
    if (!answered(h, 4, read)) {
      TB_ERROR("dirty %x: read of the evicted line not answered while the write-back waits for its B",
               round.dirty);
      for (int tag = 10; tag <= 25; ++tag) h.mem->release_write_line(line_at(tag));
      break;
    }
    if (h.mem->writes_in_flight() == 0) TB_ERROR("dirty %x: the held B was returned", round.dirty);
    TB_INFO("dirty %x: read of the evicted line answered %llu cycles after its acceptance, B held",
            round.dirty, (unsigned long long)(h.cycle - h.accept_cycle[Harness::key(4, read)]));
    int first = 0, last_sector = 3;
    while (first < 4 && (round.dirty >> first & 1)) ++first;
    while (last_sector >= 0 && (round.dirty >> last_sector & 1)) --last_sector;
    int expected_ars = round.dirty == 0xF ? 0 : 1;
    if (h.mem->ar_per_line[victim] - ars != expected_ars)
      TB_ERROR("dirty %x: %d AXI reads of the evicted line, expected %d", round.dirty,
               h.mem->ar_per_line[victim] - ars, expected_ars);
    else if (expected_ars && (line_of(h.mem->last_ar_addr) != victim ||
                              int((h.mem->last_ar_addr >> 5) & 3) != first ||
                              h.mem->last_ar_beats != last_sector - first + 1))
      TB_ERROR("dirty %x: AR of sectors from %d, %d beats, expected sectors %d to %d", round.dirty,
               int((h.mem->last_ar_addr >> 5) & 3), h.mem->last_ar_beats, first, last_sector);

    for (int tag = 10; tag <= 25; ++tag) h.mem->release_write_line(line_at(tag));
    h.wait_response(4, read, &rsp);
    bool failed = round.r_error >= 0;
    expect_error(rsp, failed, "read of the evicted line");
    if (!failed) {
      uint64_t dirty_mask = 0;
      for (int s = 2 * round.read_chunk; s < 2 * round.read_chunk + 2; ++s)
        if (round.dirty >> s & 1) dirty_mask |= sector_mask(s);
      expect_bytes(rsp, dirty_mask, written[size_t(index)].data() + round.read_chunk * 64,
                   "dirty sectors served from the eviction");
    }
    h.drain();

    // the line filled by the read still hits, whatever the B, and after an R error its
    // fetched sectors answer with an error
    int ars_before = h.mem->ar_per_line[victim];
    Response again = transact(h, kOpRead, kScopeDie, line_addr(victim) + uint64_t(1 - round.read_chunk) * 64,
                              ~0ull, 6);
    expect_error(again, failed, failed ? "later read of the poisoned line" : "later read of the evicted line");
    if (h.mem->ar_per_line[victim] != ars_before)
      TB_ERROR("dirty %x: the later read of the filled line went downstream", round.dirty);
    h.drain();
    set += 3;
  }
  check_counters(h, r_base, w_base);
}

}  // namespace

BZM_TEST(evict_forward_partial) {
  run_rounds(h, {{0x3, 0, false, -1},
                 {0x3, 0, true, -1},
                 {0x2, 0, false, -1},
                 {0x9, 1, true, -1},
                 {0x4, 1, false, -1},
                 {0xF, 0, true, -1},
                 {0x1, 1, false, -1}});
}

// R ERROR ON A DROPPED BEAT
// The same reads with SLVERR on one beat of the AR. A beat of a sector that the eviction serves is
// dropped, but its error still fails the whole fill: every target gets an error, the fetched
// sectors are poisoned, forwarded ones included, and CNT_RD_ERR counts the fill. The last rounds
// put the error on a beat that is passed on, and on the AR of a round whose B fails too.
BZM_TEST(evict_forward_drop_error) {
  run_rounds(h, {{0x2, 0, false, 1},
                 {0x4, 1, false, 2},
                 {0x6, 0, false, 1},
                 {0x6, 1, true, 2},
                 {0x2, 0, false, 3},
                 {0x2, 0, true, 0}});
}

// TWO READS SERVED IN PART FROM EVICTIONS
// Two lines of a set with only sector 1 dirty are evicted and their Bs held. Reads of both are
// posted together. Each takes sector 1 from its eviction and reads sectors 0 to 3 downstream,
// but the second downstream read waits until the first has all its beats, so the two ARs lie at
// least the R latency apart. Both reads are answered with the written bytes before the Bs.
BZM_TEST(evict_forward_two_splits) {
  slow_setup(h);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  const int set = 70;
  auto line_at = [&](int tag) { return line_of(kWbBase) + uint64_t(set) + uint64_t(tag) * kSets; };
  auto written = write_set(h, set, 1u << 1, false, "write of sector 1");
  h.drain();

  // two more lines evict two of the sixteen
  uint64_t victims[2];
  for (int v = 0; v < 2 && !h.stop(); ++v) {
    uint64_t aws = h.mem->aw_count;
    uint64_t next = line_at(26 + v);
    h.model.track_line(next, false);
    post(h, kOpRead, kScopeDie, line_addr(next), 0xFF, 2 + v);
    for (int i = 0; i < 400 && h.mem->aw_count == aws && !h.stop(); ++i) h.tick();
    victims[v] = line_of(h.mem->last_aw_addr);
    int index = int((victims[v] - line_at(10)) / kSets);
    if (h.mem->aw_count == aws || index < 0 || index > 15 || line_at(10 + index) != victims[v]) {
      TB_ERROR("eviction %d not seen, or not of a written line of the set", v);
      for (int tag = 10; tag <= 25; ++tag) h.mem->release_write_line(line_at(tag));
      return;
    }
  }

  int ars[2] = {h.mem->ar_per_line[victims[0]], h.mem->ar_per_line[victims[1]]};
  int reads[2];
  for (int v = 0; v < 2; ++v) reads[v] = post(h, kOpRead, kScopeDie, line_addr(victims[v]), ~0ull, 4 + v);
  uint64_t ar_cycle[2] = {0, 0};
  uint64_t start = h.cycle;
  while (!(answered(h, 4, reads[0]) && answered(h, 5, reads[1])) && h.cycle - start < 2000 && !h.stop()) {
    h.tick();
    for (int v = 0; v < 2; ++v)
      if (!ar_cycle[v] && h.mem->ar_per_line[victims[v]] != ars[v]) ar_cycle[v] = h.cycle;
  }
  if (!(answered(h, 4, reads[0]) && answered(h, 5, reads[1])))
    TB_ERROR("reads of the evicted lines not both answered while the write-backs wait for their B");
  else if (h.mem->writes_in_flight() == 0)
    TB_ERROR("the held Bs were returned");
  for (int v = 0; v < 2; ++v)
    if (h.mem->ar_per_line[victims[v]] - ars[v] != 1)
      TB_ERROR("%d AXI reads of evicted line %d, expected 1", h.mem->ar_per_line[victims[v]] - ars[v], v);
  uint64_t gap = ar_cycle[0] > ar_cycle[1] ? ar_cycle[0] - ar_cycle[1] : ar_cycle[1] - ar_cycle[0];
  TB_INFO("ARs of the two evicted lines %llu cycles apart", (unsigned long long)gap);
  if (ar_cycle[0] && ar_cycle[1] && gap < 40)
    TB_ERROR("second downstream read issued %llu cycles after the first, before its R beats",
             (unsigned long long)gap);

  for (int tag = 10; tag <= 25; ++tag) h.mem->release_write_line(line_at(tag));
  for (int v = 0; v < 2; ++v) {
    Response rsp;
    h.wait_response(4 + v, reads[v], &rsp);
    expect_error(rsp, false, "read of an evicted line");
    int index = int((victims[v] - line_at(10)) / kSets);
    expect_bytes(rsp, sector_mask(1), written[size_t(index)].data(), "sector 1 served from the eviction");
  }
  h.drain();
  check_counters(h, r_base, w_base);
}

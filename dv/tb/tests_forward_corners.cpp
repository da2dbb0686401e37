#include <algorithm>
#include <array>
#include <cstdio>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "traffic.h"

namespace {

using LineBytes = std::array<uint8_t, kLineBytes>;

uint64_t sector_mask(int sector) { return sector & 1 ? 0xFFFFFFFF00000000ull : 0x00000000FFFFFFFFull; }

// Lines of these tests lie outside every region, so they take the default write-back policy.
// Every round takes new lines, so no line meets the state an earlier round left.
constexpr uint64_t kCornerBase = 0x000010000000ull;
int next_line_tag = 0;

uint64_t set_line(int set, int tag) { return line_of(kCornerBase) + uint64_t(set) + uint64_t(tag) * kSets; }

uint64_t new_line(int set) { return set_line(set, next_line_tag++); }

// AXI EVENTS PER LINE
class Watch {
 public:
  struct Event {
    uint64_t cycle;
    int first;
    int beats;
    int resp;  // ARUSER for an AR
  };
  using Events = std::map<uint64_t, std::vector<Event>>;

  explicit Watch(Harness& h) : h_(h), ars_(h.mem->ar_count), aws_(h.mem->aw_count), bs_(h.mem->b_count) {
    h.tick_hook = [this](uint64_t cycle) { sample(cycle); };
  }
  ~Watch() { h_.tick_hook = nullptr; }

  Events ar, aw, b;
  uint64_t forwarded_ars = 0;  // ARs issued while a write of their line waited for its B

  size_t count(const Events& events, uint64_t line) const {
    auto it = events.find(line);
    return it == events.end() ? 0 : it->second.size();
  }
  const Event* at(const Events& events, uint64_t line, size_t index) const {
    auto it = events.find(line);
    return it == events.end() || index >= it->second.size() ? nullptr : &it->second[index];
  }
  uint64_t cycle_of(const Events& events, uint64_t line, size_t index) const {
    const Event* event = at(events, line, index);
    return event ? event->cycle : kNever;
  }

 private:
  void sample(uint64_t cycle) {
    AxiMem& mem = *h_.mem;
    if (mem.ar_count != ars_) {
      uint64_t line = line_of(mem.last_ar_addr);
      ar[line].push_back({cycle, int((mem.last_ar_addr >> 5) & 3), mem.last_ar_beats, mem.last_ar_scope});
      if (count(aw, line) > count(b, line)) ++forwarded_ars;
    }
    if (mem.aw_count != aws_) aw[line_of(mem.last_aw_addr)].push_back({cycle, int((mem.last_aw_addr >> 5) & 3), 0, 0});
    if (mem.b_count != bs_) b[mem.last_b_line].push_back({mem.last_b_cycle, 0, 0, mem.last_b_resp});
    ars_ = mem.ar_count;
    aws_ = mem.aw_count;
    bs_ = mem.b_count;
  }

  Harness& h_;
  uint64_t ars_, aws_, bs_;
};

void quiet_setup(Harness& h, int r_latency) {
  standard_setup(h);
  h.response_stall = 0.0;
  fast_slave(h);
  h.mem->config.latency_min = r_latency;
  h.mem->config.latency_max = r_latency;
}

uint64_t answer_at(Harness& h, int id, int tag) {
  auto it = h.answer_cycle.find(Harness::key(id, tag));
  return it == h.answer_cycle.end() ? kNever : it->second;
}

// Full-sector writes of the sectors set in `sectors`, answered without error, kept in `image`.
void write_sectors(Harness& h, uint64_t line, unsigned sectors, int id, LineBytes& image, const char* what) {
  for (int s = 0; s < kSectors && !h.stop(); ++s) {
    if (!(sectors >> s & 1)) continue;
    uint8_t data[kChunkBytes];
    random_chunk(h, data);
    expect_error(transact(h, kOpWrite, kScopeDie, line_addr(line) + uint64_t(s / 2) * 64, sector_mask(s), id, data),
                 false, what);
    for (int b = 0; b < kSectorBytes; ++b) image[size_t(s * kSectorBytes + b)] = data[(s & 1) * kSectorBytes + b];
  }
}

// Reads 16 new clean lines of `set` with their fills held until every AR is out, so they pin
// every way and each older line of the set has been evicted. The fills are then returned.
bool pin_set(Harness& h, Watch& watch, int set, int id) {
  std::vector<uint64_t> others;
  std::vector<int> tags;
  for (int k = 0; k < kWays; ++k) {
    uint64_t other = new_line(set);
    h.model.track_line(other, false);
    h.mem->hold_line(other);
    others.push_back(other);
    tags.push_back(post(h, kOpRead, kScopeDie, line_addr(other), 0xFFull, id));
  }
  auto issued = [&] {
    for (uint64_t other : others)
      if (!watch.count(watch.ar, other)) return false;
    return true;
  };
  bool ok = wait_for(h, issued, 3000, "AXI reads of 16 new lines of the set");
  for (uint64_t other : others) h.mem->release_line(other);
  for (int tag : tags) expect_error(result(h, id, tag), false, "read of a clean line of the set");
  return ok;
}

// Writes `dirty` into `line`, holds its B and evicts it. With `aw` its AW must follow.
bool dirty_evict(Harness& h, Watch& watch, int set, uint64_t line, unsigned dirty, LineBytes& image, bool aw = true) {
  size_t aws = watch.count(watch.aw, line);
  write_sectors(h, line, dirty, 1, image, "write of a dirty sector");
  h.mem->hold_write_line(line);
  if (!pin_set(h, watch, set, 2)) return false;
  if (aw && !wait_for(h, [&] { return watch.count(watch.aw, line) != aws; }, 500, "AW of the evicted line"))
    return false;
  return true;
}

void expect_chunk(const Response& rsp, const LineBytes& image, uint64_t addr, uint64_t mask, const char* what) {
  expect_error(rsp, false, what);
  if (!rsp.error) expect_bytes(rsp, mask, image.data() + (addr & 64), what);
}

int first_clear(unsigned sectors) {
  int s = 0;
  while (s < kSectors && (sectors >> s & 1)) ++s;
  return s;
}

int last_clear(unsigned sectors) {
  int s = kSectors - 1;
  while (s >= 0 && (sectors >> s & 1)) --s;
  return s;
}

// Clears the failed-write table and the error status between rounds.
void clear_errors(Harness& h) {
  h.apb_write(kRegFwtCtrl, 1);
  h.apb_write(kRegErrStatus, 0xF);
  h.run(4);
}

// B AGAINST THE FORWARD START
struct Pattern {
  unsigned dirty;
  int chunk;
};

struct Timing {
  uint64_t accept = kNever;
  uint64_t ar = kNever;  // first AR of the line from the read on
  int ar_first = -1;
  int ar_beats = 0;
  uint64_t b = kNever;
  uint64_t answer = kNever;
  bool error = false;
  bool done = false;
};

class Sweep {
 public:
  Sweep(Harness& h, Watch& watch, bool fail_b) : h_(h), watch_(watch), fail_b_(fail_b) {}

  // One line evicted with `dirty` and its B held. A read of `chunk` is posted, and the B is
  // returned so that its handshake lies `offset` cycles after the read's acceptance. With
  // `calibrate` the B is held until the read is answered, which measures the delays.
  Timing round(const Pattern& pattern, bool calibrate, int offset) {
    Timing t;
    int set = 100 + int(next_line_tag % 64);
    uint64_t line = new_line(set);
    h_.model.track_line(line, false);
    LineBytes image;
    memory_line(h_, line, image.data());
    if (!dirty_evict(h_, watch_, set, line, pattern.dirty, image)) return t;
    if (fail_b_) h_.mem->force_write_error(line, kRespSlvErr);
    h_.run(20);
    size_t ars = watch_.count(watch_.ar, line), bs = watch_.count(watch_.b, line);
    uint64_t addr = line_addr(line) + uint64_t(pattern.chunk) * 64;

    int read = -1;
    int gap = calibrate ? 0 : int(accept_delay_) + offset - int(b_delay_);
    int post_at = calibrate ? 0 : std::max(0, -gap);
    int release_at = calibrate ? -1 : post_at + gap;
    for (int step = 0; step <= std::max(post_at, release_at) && !h_.stop(); ++step) {
      if (step == post_at) {
        posted_ = h_.cycle;
        read = post(h_, kOpRead, kScopeDie, addr, ~0ull, 4);
      }
      if (step == release_at) {
        released_ = h_.cycle;
        h_.mem->release_write_line(line);
      }
      h_.tick();
    }
    if (!wait_answered(h_, 4, read, 4000)) {
      TB_ERROR("dirty %x offset %d: read of the evicted line unanswered 4000 cycles after it was posted",
               pattern.dirty, offset);
      h_.mem->release_write_line(line);
      return t;
    }
    if (calibrate) {
      released_ = h_.cycle;
      h_.mem->release_write_line(line);
    }
    wait_for(h_, [&] { return watch_.count(watch_.b, line) > bs; }, 2000, "B of the eviction");
    h_.drain();

    t.accept = h_.accept_cycle[Harness::key(4, read)];
    t.answer = answer_at(h_, 4, read);
    t.b = watch_.cycle_of(watch_.b, line, bs);
    if (const Watch::Event* ar = watch_.at(watch_.ar, line, ars)) {
      t.ar = ar->cycle;
      t.ar_first = ar->first;
      t.ar_beats = ar->beats;
    }
    if (watch_.count(watch_.ar, line) > ars + 1)
      TB_ERROR("dirty %x offset %d: %zu AXI reads of the line for one read", pattern.dirty, offset,
               watch_.count(watch_.ar, line) - ars);
    Response rsp = h_.answers[Harness::key(4, read)];
    t.error = rsp.error;
    t.done = true;
    if (calibrate) {
      accept_delay_ = t.accept - posted_;
      b_delay_ = t.b - released_;
    }
    int achieved = int(int64_t(t.b) - int64_t(t.accept));
    if (!calibrate) seen_offsets_.push_back(achieved);

    char what[96];
    std::snprintf(what, sizeof what, "dirty %x, B %d cycles after the read", pattern.dirty, achieved);
    bool forwarded = t.ar != kNever && t.ar < t.b;
    if (pattern.dirty == 0xF) forwarded = t.answer < t.b;
    if (!fail_b_) {
      expect_chunk(rsp, image, addr, ~0ull, what);
    } else {
      check_failed_b(pattern, t, rsp, image, addr, achieved, what);
    }
    if (forwarded && pattern.dirty != 0xF &&
        (t.ar_first != first_clear(pattern.dirty) || t.ar_beats != last_clear(pattern.dirty) - t.ar_first + 1))
      TB_ERROR("%s: AR of sectors %d to %d before the B, expected %d to %d", what, t.ar_first,
               t.ar_first + t.ar_beats - 1, first_clear(pattern.dirty), last_clear(pattern.dirty));
    if (forwarded) ++forwards_;
    bool others_only = pattern.dirty == 0xF ? t.ar == kNever
                                            : t.ar_first == first_clear(pattern.dirty) &&
                                                  t.ar_beats == last_clear(pattern.dirty) - t.ar_first + 1;
    outcomes_ += rsp.error ? 'E' : others_only ? (forwarded ? 'F' : 'f') : 'M';

    // the line now hits, or its failed fill left it poisoned or in the table
    size_t later_ars = watch_.count(watch_.ar, line);
    Response again = transact(h_, kOpRead, kScopeDie, addr, ~0ull, 6);
    if (!fail_b_ || !rsp.error) {
      expect_chunk(again, image, addr, ~0ull, "later read of the filled line");
      if (watch_.count(watch_.ar, line) != later_ars) TB_ERROR("%s: the later read of the filled line missed", what);
    } else {
      expect_error(again, true, "later read of the line whose read failed on the B error");
    }
    h_.drain();
    if (fail_b_) clear_errors(h_);
    return t;
  }

  uint64_t accept_delay_ = 1, b_delay_ = 1;
  std::vector<int> seen_offsets_;
  int forwards_ = 0;
  int failed_reads_ = 0;
  // per offset: F or f evicted sectors taken with the B after or before the AR, M whole line
  // read, E error
  std::string outcomes_;

 private:
  // A read whose forward has not started when the B error arrives completes as a failed fill
  // without a downstream read. From the start of its forward it keeps the evicted data.
  void check_failed_b(const Pattern& pattern, const Timing& t, const Response& rsp, const LineBytes& image,
                      uint64_t addr, int achieved, const char* what) {
    if (rsp.error) ++failed_reads_;
    if (achieved <= 0 && !rsp.error)
      TB_ERROR("%s: read accepted after the B error answered without error", what);
    if (rsp.error && t.ar != kNever)
      TB_ERROR("%s: read answered with error after an AXI read of the line @%llu", what,
               (unsigned long long)t.ar);
    if (t.ar != kNever && t.ar < t.b && rsp.error)
      TB_ERROR("%s: read whose downstream read left before the B error did not keep the evicted data", what);
    if (!rsp.error) {
      expect_chunk(rsp, image, addr, ~0ull, what);
      if (pattern.dirty != 0xF && t.ar == kNever) TB_ERROR("%s: answered without error and without an AXI read", what);
    }
  }

  Harness& h_;
  Watch& watch_;
  bool fail_b_;
  uint64_t posted_ = 0, released_ = 0;
};

void run_sweep(Harness& h, bool fail_b, const std::vector<Pattern>& patterns) {
  quiet_setup(h, 40);
  h.mem->config.b_latency = 0;
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Watch watch(h);
  Sweep sweep(h, watch, fail_b);
  for (const Pattern& pattern : patterns) {
    if (h.stop()) break;
    sweep.seen_offsets_.clear();
    sweep.forwards_ = 0;
    sweep.failed_reads_ = 0;
    sweep.outcomes_.clear();
    // the B is held here, so the calibration round never meets it and is never an error case
    Sweep calibration(h, watch, false);
    Timing held = calibration.round(pattern, true, 0);
    if (!held.done) break;
    if (held.answer >= held.b) TB_ERROR("dirty %x: read not answered before the held B", pattern.dirty);
    sweep.accept_delay_ = calibration.accept_delay_;
    sweep.b_delay_ = calibration.b_delay_;
    int start = pattern.dirty == 0xF ? int(held.answer - held.accept) : int(held.ar - held.accept);
    TB_INFO("dirty %x: with the B held the read is accepted %llu cycles after it is posted, its AR %lld and its "
            "answer %llu cycles after acceptance; a B comes %llu cycles after its release",
            pattern.dirty, (unsigned long long)sweep.accept_delay_,
            held.ar == kNever ? -1ll : (long long)(held.ar - held.accept),
            (unsigned long long)(held.answer - held.accept), (unsigned long long)sweep.b_delay_);
    for (int offset = -6; offset <= start + 6 && !h.stop(); ++offset) sweep.round(pattern, false, offset);
    std::vector<int> offsets = sweep.seen_offsets_;
    std::sort(offsets.begin(), offsets.end());
    offsets.erase(std::unique(offsets.begin(), offsets.end()), offsets.end());
    TB_INFO("dirty %x: B at %zu distinct offsets from %d to %d, %d reads forwarded before the B, %d failed",
            pattern.dirty, offsets.size(), offsets.empty() ? 0 : offsets.front(), offsets.empty() ? 0 : offsets.back(),
            sweep.forwards_, sweep.failed_reads_);
    TB_INFO("dirty %x: outcomes from offset -6 on: %s", pattern.dirty, sweep.outcomes_.c_str());
    for (int offset = -6; offset <= start + 6; ++offset)
      if (!std::binary_search(offsets.begin(), offsets.end(), offset))
        TB_ERROR("dirty %x: no round put the B %d cycles after the read's acceptance", pattern.dirty, offset);
    if (sweep.forwards_ == 0) TB_ERROR("dirty %x: no read was forwarded before the B", pattern.dirty);
  }
  check_counters(h, r_base, w_base);
}

}  // namespace

// B IN THE CYCLE OF THE FORWARD
// A line with some sectors dirty is evicted with its B held. One round measures when a read of
// the line is accepted, issues the AR of its other sectors and is answered. The later rounds put
// the B handshake at every offset from 6 cycles before the read's acceptance to 6 cycles after
// that AR, a new line each. Every read must be answered with the written and the memory bytes,
// and a read answered before the B must have read only the sectors the eviction lacks.
BZM_TEST(forward_b_sweep) {
  run_sweep(h, false, {{0x2, 0}, {0x3, 0}, {0x9, 1}, {0xF, 1}});
}

// The same sweep with SLVERR on the B. A read accepted with or after the B must fail without an
// AR. A read that failed must have had no AR, and one whose AR left before the B must keep the
// evicted data. A read answered OKAY returns the written bytes, and so does a later read of the
// filled line, while after a failed read the line answers with an error.
BZM_TEST(forward_b_error_sweep) {
  run_sweep(h, true, {{0x2, 0}, {0x6, 1}, {0xF, 0}});
}

// BRESP ERROR WHILE READS ARE FORWARDED
namespace {

constexpr uint64_t kSomeBytes = 0x00FF000000FF0000ull;

struct SplitRound {
  unsigned dirty;
  int r_error;  // sector whose R beat fails, or -1
};

void split_round(Harness& h, Watch& watch, int set, const SplitRound& round) {
  uint64_t line = new_line(set);
  h.model.track_line(line, false);
  LineBytes image;
  memory_line(h, line, image.data());
  if (!dirty_evict(h, watch, set, line, round.dirty, image)) return;
  h.mem->force_write_error(line, kRespSlvErr);
  h.mem->hold_line(line);
  if (round.r_error >= 0) h.mem->force_read_error_sector(line, round.r_error, kRespSlvErr);
  uint32_t rd_errors = h.apb_read(kRegCntRdErr), wr_errors = h.apb_read(kRegCntWrErr);
  size_t ars = watch.count(watch.ar, line);
  char what[96];
  std::snprintf(what, sizeof what, "dirty %x, R error on sector %d", round.dirty, round.r_error);

  // reads of dirty bytes, fetched bytes and both, from four groups
  struct Read {
    int id;
    uint64_t addr;
    uint64_t mask;
    int tag;
  };
  std::vector<Read> reads = {{4, line_addr(line), ~0ull, -1},
                             {8, line_addr(line) + 64, ~0ull, -1},
                             {12, line_addr(line), sector_mask(0), -1},
                             {16, line_addr(line) + 64, sector_mask(3), -1}};
  for (Read& read : reads) read.tag = post(h, kOpRead, kScopeDie, read.addr, read.mask, read.id);
  if (!wait_for(h, [&] { return watch.count(watch.ar, line) > ars; }, 1000, "AR of the sectors the eviction lacks")) {
    h.mem->release_write_line(line);
    h.mem->release_line(line);
    return;
  }
  const Watch::Event ar = *watch.at(watch.ar, line, ars);
  if (ar.first != first_clear(round.dirty) || ar.beats != last_clear(round.dirty) - ar.first + 1)
    TB_ERROR("%s: AR of sectors %d to %d, expected %d to %d", what, ar.first, ar.first + ar.beats - 1,
             first_clear(round.dirty), last_clear(round.dirty));

  // the B fails while the fill is held
  size_t bs = watch.count(watch.b, line);
  h.mem->release_write_line(line);
  if (!wait_for(h, [&] { return watch.count(watch.b, line) > bs; }, 500, "B error of the eviction")) {
    h.mem->release_line(line);
    return;
  }
  int late = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 20);
  h.run(60);
  for (const Read& read : reads)
    if (answered(h, read.id, read.tag))
      TB_ERROR("%s: read id %d answered before the downstream part of its fill", what, read.id);
  uint32_t status = h.apb_read(kRegErrStatus);
  if (!(status & kErrWr)) TB_ERROR("%s: ERR_STATUS.WR_ERR clear after the B error", what);
  if ((h.apb_read(kRegFwtCtrl) & 0x1F) != 1) TB_ERROR("%s: the failed-write table does not hold the line", what);

  h.mem->release_line(line);
  bool failed = round.r_error >= 0;
  for (const Read& read : reads) {
    Response rsp = result(h, read.id, read.tag);
    if (failed)
      expect_error(rsp, true, "forwarded read whose downstream read failed");
    else
      expect_chunk(rsp, image, read.addr, read.mask, "forwarded read kept across the B error");
  }
  Response late_rsp = result(h, 20, late);
  if (!late_rsp.error && failed) TB_ERROR("%s: read merged after the B error answered without error", what);
  if (!late_rsp.error) expect_chunk(late_rsp, image, line_addr(line), ~0ull, "read accepted after the B error");
  h.drain();

  // the filled line hits, or its poisoned sectors answer with an error
  size_t later_ars = watch.count(watch.ar, line);
  for (int chunk = 0; chunk < 2; ++chunk) {
    Response again = transact(h, kOpRead, kScopeDie, line_addr(line) + uint64_t(chunk) * 64, ~0ull, 24);
    if (failed)
      expect_error(again, true, "later read of the poisoned line");
    else
      expect_chunk(again, image, line_addr(line) + uint64_t(chunk) * 64, ~0ull, "later read of the filled line");
  }
  if (watch.count(watch.ar, line) != later_ars) TB_ERROR("%s: a later read of the line went downstream", what);

  // a partial write leaves the poison, a whole-sector write clears it in its own sector only
  if (failed) {
    int sector = round.r_error;
    uint64_t addr = line_addr(line) + uint64_t(sector / 2) * 64;
    uint8_t data[kChunkBytes];
    random_chunk(h, data);
    expect_error(transact(h, kOpWrite, kScopeDie, addr, sector_mask(sector) & kSomeBytes, 24, data), true,
                 "partial write to a poisoned sector");
    expect_error(transact(h, kOpRead, kScopeDie, addr, sector_mask(sector), 24), true,
                 "read of the poisoned sector after a partial write");
    expect_error(transact(h, kOpWrite, kScopeDie, addr, sector_mask(sector), 24, data), false,
                 "whole-sector write to a poisoned sector");
    for (int b = 0; b < kSectorBytes; ++b) image[size_t(sector * kSectorBytes + b)] = data[(sector & 1) * kSectorBytes + b];
    expect_chunk(transact(h, kOpRead, kScopeDie, addr, sector_mask(sector), 24), image, addr, sector_mask(sector),
                 "read of the sector whose poison a whole write cleared");
    expect_error(transact(h, kOpRead, kScopeDie, addr, sector_mask(sector ^ 1), 24), true,
                 "read of the other sector of the half, still poisoned");
    h.drain();
  }
  if (h.apb_read(kRegCntWrErr) != wr_errors + 1) TB_ERROR("%s: CNT_WR_ERR did not count the B error once", what);
  if (h.apb_read(kRegCntRdErr) != rd_errors + (failed ? 1u : 0u))
    TB_ERROR("%s: CNT_RD_ERR moved by %u, expected %d", what, h.apb_read(kRegCntRdErr) - rd_errors, failed ? 1 : 0);
  clear_errors(h);
}

}  // namespace

// Lines with some sectors dirty are evicted with SLVERR forced on their B. Four reads of the
// line from four groups, of the dirty bytes, the fetched bytes and both, take the evicted sectors
// and read the others with the fill held, and the B error arrives meanwhile. The reads keep the
// evicted data and are answered OKAY, and the line then hits. With an R error on a fetched or a
// dropped beat instead, every read fails and the line answers with errors.
BZM_TEST(forward_split_bresp_error) {
  quiet_setup(h, 40);
  h.mem->config.b_latency = 0;
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Watch watch(h);
  const SplitRound rounds[] = {{0x6, -1}, {0x2, -1}, {0x9, -1}, {0x1, 2}, {0x6, 1}, {0x8, 0}};
  int set = 60;
  for (const SplitRound& round : rounds) {
    if (h.stop()) break;
    split_round(h, watch, set++, round);
  }
  check_counters(h, r_base, w_base);
}

// A SECOND FORWARD WAITS WHEN THE B FAILS
// Two lines of two sets are evicted with sectors dirty and their Bs held, and the B of the
// second fails. A read of the first takes its evicted sector and reads the others with the fill
// held, so a read of the second must wait for that downstream read. The second B error then
// arrives, and the second read completes as a failed fill: it is answered with an error and its
// line is never read downstream. CNT_WR_ERR counts the B and CNT_RD_ERR nothing. The first read
// is answered OKAY with its data, and later reads of the second line fail.
BZM_TEST(forward_waiting_bresp_error) {
  quiet_setup(h, 40);
  h.mem->config.b_latency = 0;
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Watch watch(h);
  for (int round = 0; round < 3 && !h.stop(); ++round) {
    int sets[2] = {80 + 2 * round, 81 + 2 * round};
    const unsigned second_dirty[3] = {0x4, 0xF, 0x5};
    unsigned dirty[2] = {0x2, second_dirty[round]};
    uint64_t lines[2];
    LineBytes images[2];
    bool ok = true;
    for (int v = 0; v < 2 && ok; ++v) {
      lines[v] = new_line(sets[v]);
      h.model.track_line(lines[v], false);
      memory_line(h, lines[v], images[v].data());
      ok = dirty_evict(h, watch, sets[v], lines[v], dirty[v], images[v]);
    }
    if (!ok) break;
    h.mem->force_write_error(lines[1], kRespSlvErr);
    h.mem->hold_line(lines[0]);
    uint32_t rd_errors = h.apb_read(kRegCntRdErr), wr_errors = h.apb_read(kRegCntWrErr);
    size_t ars[2] = {watch.count(watch.ar, lines[0]), watch.count(watch.ar, lines[1])};

    int first = post(h, kOpRead, kScopeDie, line_addr(lines[0]), ~0ull, 4);
    if (!wait_for(h, [&] { return watch.count(watch.ar, lines[0]) > ars[0]; }, 1000, "AR of the first line")) break;
    int second = post(h, kOpRead, kScopeDie, line_addr(lines[1]) + 64, ~0ull, 8);
    h.run(80);
    bool second_waits = dirty[1] != 0xF;
    if (second_waits && watch.count(watch.ar, lines[1]) != ars[1])
      TB_ERROR("round %d: AR of the second line while the first line's downstream read was outstanding", round);
    if (second_waits && answered(h, 8, second))
      TB_ERROR("round %d: second read answered while the first line's downstream read was outstanding", round);

    size_t bs = watch.count(watch.b, lines[1]);
    h.mem->release_write_line(lines[1]);
    wait_for(h, [&] { return watch.count(watch.b, lines[1]) > bs; }, 500, "B error of the second line");
    h.run(40);
    h.mem->release_line(lines[0]);
    Response second_rsp = result(h, 8, second);
    Response first_rsp = result(h, 4, first);
    h.mem->release_write_line(lines[0]);
    h.drain();

    if (second_waits) {
      expect_error(second_rsp, true, "read that waited for the failed B");
      if (watch.count(watch.ar, lines[1]) != ars[1])
        TB_ERROR("round %d: the read that waited for the failed B went downstream", round);
      if (h.apb_read(kRegCntRdErr) != rd_errors)
        TB_ERROR("round %d: CNT_RD_ERR counted the read that failed on the B error", round);
    } else {
      // every sector comes from the eviction, so the read needs no downstream read and no wait
      expect_chunk(second_rsp, images[1], line_addr(lines[1]) + 64, ~0ull, "read served whole from the eviction");
    }
    expect_chunk(first_rsp, images[0], line_addr(lines[0]), ~0ull, "forwarded read of the first line");
    if (h.apb_read(kRegCntWrErr) != wr_errors + 1) TB_ERROR("round %d: CNT_WR_ERR did not count the B error", round);

    Response again = transact(h, kOpRead, kScopeDie, line_addr(lines[1]) + 64, ~0ull, 12);
    if (second_waits)
      expect_error(again, true, "later read of the line whose read failed on the B error");
    else
      expect_chunk(again, images[1], line_addr(lines[1]) + 64, ~0ull, "later read of the filled line");
    expect_chunk(transact(h, kOpRead, kScopeDie, line_addr(lines[0]), ~0ull, 12), images[0], line_addr(lines[0]),
                 ~0ull, "later read of the first line");
    clear_errors(h);
  }
  check_counters(h, r_base, w_base);
}

// TWO EVICTIONS OF ONE LINE
namespace {

struct TwoRound {
  unsigned older;
  unsigned newer;
  bool partial;  // the newer sectors are written in a few bytes each, so their rest is fetched
};

constexpr uint64_t kFewBytes = 0x00000FF0000000F0ull;  // bytes of both sectors of a chunk

// Writes a few bytes of each sector in `sectors`. Each write must fetch the rest of its sector,
// which the older eviction may hold.
void write_few_bytes(Harness& h, uint64_t line, unsigned sectors, int id, LineBytes& image, const char* what) {
  for (int s = 0; s < kSectors && !h.stop(); ++s) {
    if (!(sectors >> s & 1)) continue;
    uint8_t data[kChunkBytes];
    random_chunk(h, data);
    uint64_t mask = kFewBytes & sector_mask(s);
    expect_error(transact(h, kOpWrite, kScopeDie, line_addr(line) + uint64_t(s / 2) * 64, mask, id, data), false, what);
    for (int i = 0; i < kChunkBytes; ++i)
      if (mask >> i & 1) image[size_t((s / 2) * 64 + i)] = data[i];
  }
}

struct Schedule {
  int release;  // cycles from the reads to the older B
  int b_latency;
  int r_latency;
  bool device;  // add a DEVICE read, which needs an entry of its own
};

void two_round(Harness& h, Watch& watch, int set, const TwoRound& pattern, const Schedule& schedule) {
  h.mem->config.latency_min = schedule.r_latency;
  h.mem->config.latency_max = schedule.r_latency;
  h.mem->config.b_latency = schedule.b_latency;
  uint64_t line = new_line(set);
  h.model.track_line(line, false);
  LineBytes image;
  memory_line(h, line, image.data());
  char what[128];
  std::snprintf(what, sizeof what, "older %x newer %x%s, older B %d cycles on, B latency %d, R latency %d",
                pattern.older, pattern.newer, pattern.partial ? " in a few bytes" : "", schedule.release,
                schedule.b_latency, schedule.r_latency);
  if (!dirty_evict(h, watch, set, line, pattern.older, image)) return;
  size_t aws = watch.count(watch.aw, line), bs = watch.count(watch.b, line), ars = watch.count(watch.ar, line);
  if (pattern.partial) {
    write_few_bytes(h, line, pattern.newer, 1, image, "write of a few bytes to the evicted line");
    if (!pin_set(h, watch, set, 2)) return;
  } else if (!dirty_evict(h, watch, set, line, pattern.newer, image, false)) {
    return;
  }
  if (watch.count(watch.aw, line) != aws)
    TB_ERROR("%s: AW of the second eviction while the first waits for its B", what);
  if (watch.count(watch.b, line) != bs) {
    TB_ERROR("%s: the held B of the first eviction was returned", what);
    return;
  }
  if (!pattern.partial && watch.count(watch.ar, line) != ars)
    TB_ERROR("%s: the line was read downstream while evicted", what);
  ars = watch.count(watch.ar, line);

  // reads of sectors only the older eviction holds, only the newer one, both, and the rest
  struct Read {
    int id;
    int scope;
    uint64_t addr;
    uint64_t mask;
    int tag;
  };
  std::vector<Read> reads;
  for (int s = 0; s < kSectors; ++s)
    reads.push_back({4 * (s + 1), kScopeDie, line_addr(line) + uint64_t(s / 2) * 64, sector_mask(s), -1});
  reads.push_back({20, kScopeDie, line_addr(line), ~0ull, -1});
  reads.push_back({24, kScopeDie, line_addr(line) + 64, ~0ull, -1});
  if (schedule.device) reads.push_back({28, kScopeDevice, line_addr(line) + 64, 0x00FF00FF00FF00FFull, -1});
  for (Read& read : reads) read.tag = post(h, kOpRead, read.scope, read.addr, read.mask, read.id);
  uint64_t posted = h.cycle;

  // older B at its time, then the newer one follows on its own latency
  while (h.cycle - posted < uint64_t(schedule.release) && !h.stop()) h.tick();
  h.mem->release_write_line(line);
  uint64_t limit = uint64_t(schedule.b_latency) * 2 + uint64_t(schedule.r_latency) * 4 + 3000;
  for (const Read& read : reads)
    if (!wait_answered(h, read.id, read.tag, limit)) {
      TB_ERROR("%s: read id %d of sector mask %016llx unanswered %llu cycles after the older B was released",
               what, read.id, (unsigned long long)read.mask, (unsigned long long)limit);
      return;
    }
  h.drain();
  uint64_t older_b = watch.cycle_of(watch.b, line, bs);
  uint64_t newer_b = watch.cycle_of(watch.b, line, bs + 1);
  uint64_t first_ar = watch.cycle_of(watch.ar, line, ars);
  uint64_t last_answer = 0, last_die_answer = 0;
  for (const Read& read : reads) {
    expect_chunk(h.answers[Harness::key(read.id, read.tag)], image, read.addr, read.mask, what);
    last_answer = std::max(last_answer, answer_at(h, read.id, read.tag));
    if (read.scope == kScopeDie) last_die_answer = std::max(last_die_answer, answer_at(h, read.id, read.tag));
  }
  if (older_b == kNever || newer_b == kNever) {
    TB_ERROR("%s: %zu Bs of the line, expected 2", what, watch.count(watch.b, line) - bs);
    return;
  }
  uint64_t newer_aw = watch.cycle_of(watch.aw, line, aws + 1);
  if (newer_aw <= older_b) TB_ERROR("%s: AW of the second eviction @%llu before the first B @%llu", what,
                                    (unsigned long long)newer_aw, (unsigned long long)older_b);

  // A sector of the older eviction that the newer one lacks keeps every read from the evicted
  // data until the older B, so no AR of the line may leave before it.
  bool covered = (pattern.older & ~pattern.newer) == 0;
  if (!covered && first_ar != kNever && first_ar <= older_b)
    TB_ERROR("%s: AR of the line @%llu before the B @%llu of the older eviction, which holds a sector the newer "
             "lacks", what, (unsigned long long)first_ar, (unsigned long long)older_b);
  if (covered && schedule.release >= 1000 && last_die_answer >= older_b)
    TB_ERROR("%s: DIE reads answered by @%llu, not before the older B @%llu, though the newer eviction holds every "
             "sector of the older", what, (unsigned long long)last_die_answer, (unsigned long long)older_b);
  TB_INFO("%s: older B @%llu, newer B @%llu, first AR %lld, last answer @%llu (%s the newer B)", what,
          (unsigned long long)older_b, (unsigned long long)newer_b, first_ar == kNever ? -1ll : (long long)first_ar,
          (unsigned long long)last_answer, last_answer < newer_b ? "before" : "after");

  // memory takes the two write-backs in order, so it ends with the newer bytes
  uint8_t memory[kLineBytes];
  memory_line(h, line, memory);
  for (int b = 0; b < kLineBytes; ++b)
    if (memory[b] != image[size_t(b)]) {
      TB_ERROR("%s: memory byte %d is %02x after both Bs, expected %02x", what, b, memory[b], image[size_t(b)]);
      break;
    }
}

}  // namespace

// A line is evicted with its B held, written again in whole sectors and evicted a second time,
// so two write buffer entries hold it and the second AW waits for the first B. Reads of every
// sector, of both halves and in some rounds a DEVICE read are posted while both entries wait,
// and the older B is returned after 0 to 1,500 cycles, with B and R latencies drawn per round.
// Every read must return the newest bytes. No AR of the line may leave before the older B when
// the older eviction holds a sector that the newer one lacks, and when the newer covers the
// older the DIE reads are answered before the older B. The known issue that such reads wait for
// every B is reported, not failed. Memory ends with the newer bytes.
BZM_TEST(forward_two_evictions) {
  quiet_setup(h, 40);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Watch watch(h);
  const TwoRound patterns[] = {{0x3, 0x1, false}, {0x1, 0x3, false}, {0x2, 0x4, false}, {0x3, 0x6, false},
                               {0x9, 0x6, false}, {0xF, 0x2, false}, {0x4, 0xC, false}, {0x3, 0x2, true},
                               {0x2, 0x6, true},  {0x1, 0x8, true}};
  const int releases[] = {0, 3, 8, 40, 1500};
  const int b_latencies[] = {0, 6, 60, 300};
  const int r_latencies[] = {10, 40, 200};
  int set = 150;
  for (const TwoRound& pattern : patterns)
    for (int release : releases) {
      if (h.stop()) break;
      Schedule schedule{release, h.rng.pick(std::vector<int>(std::begin(b_latencies), std::end(b_latencies))),
                        h.rng.pick(std::vector<int>(std::begin(r_latencies), std::end(r_latencies))),
                        h.rng.chance(0.5)};
      two_round(h, watch, set++ % kSets, pattern, schedule);
    }
  check_counters(h, r_base, w_base);
}

// RANDOM PARTIAL EVICTIONS
// Three sets of 20 write-back lines and a few write-through lines of the same sets take mostly
// partial writes, reads and drops, so partly dirty lines are evicted often and read back while
// their write-backs wait. R and B latencies change every 1,500 cycles, and a quarter of the lines
// take BRESP and RRESP errors. The reference model checks every answer.
BZM_TEST(rand_evict_partial) {
  standard_setup(h);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Pool pool;
  add_lines(h, pool, kWbBase, 60, 3, false, 90);
  add_lines(h, pool, kWtBase, 6, 3, false, 90);
  for (size_t i = 0; i < pool.local.size(); i += 4) h.mem->config.error_lines.insert(pool.local[i]);
  h.mem->config.read_error = 0.08;
  h.mem->config.write_error = 0.08;
  TrafficMix mix;
  mix.read = 48;
  mix.write = 42;
  mix.acquire = 3;
  mix.release = 3;
  mix.drop = 4;
  mix.partial = 0.85;
  mix.bad = 0.01;
  mix.scope_max = kScopeDevice;
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();
  Watch watch(h);

  struct Latency {
    int r_min, r_max, b;
  };
  const Latency latencies[] = {{10, 20, 0}, {40, 40, 5}, {40, 400, -1}, {200, 400, 150}, {10, 40, 600}, {60, 90, 400}};
  h.generate = true;
  uint64_t end = h.cycle + 36000;
  while (h.cycle < end && !h.stop()) {
    const Latency& latency = latencies[h.rng.range(0, 5)];
    h.mem->config.latency_min = latency.r_min;
    h.mem->config.latency_max = latency.r_max;
    h.mem->config.b_latency = latency.b;
    h.response_stall = h.rng.chance(0.5) ? 0.0 : 0.2;
    h.run(1500);
  }
  h.drain();
  TB_INFO("%llu AWs, %llu of %llu ARs left while a write of their line waited for its B, %llu B and %llu R errors",
          (unsigned long long)h.mem->aw_count, (unsigned long long)watch.forwarded_ars,
          (unsigned long long)h.mem->ar_count, (unsigned long long)h.mem->write_errors_injected,
          (unsigned long long)h.mem->read_errors_injected);
  if (watch.forwarded_ars == 0) TB_ERROR("no read was served from an eviction while its B was outstanding");
  if (h.mem->write_errors_injected == 0 || h.mem->read_errors_injected == 0)
    TB_ERROR("the run injected no BRESP or no RRESP error");
  if (!h.stop()) check_counters(h, r_base, w_base);
}

// FAILED B OF ONE OF TWO EVICTIONS OF A LINE
namespace {

struct ErrorRound {
  unsigned older;
  unsigned newer;
  bool older_fails;  // else the newer B fails
  int release;  // cycles from the reads to the older B
};

void two_error_round(Harness& h, Watch& watch, int set, const ErrorRound& round) {
  uint64_t line = new_line(set);
  h.model.track_line(line, false);
  LineBytes base, older, image;
  memory_line(h, line, base.data());
  image = base;
  char what[128];
  std::snprintf(what, sizeof what, "older %x newer %x, %s B fails, older B %d cycles on", round.older, round.newer,
                round.older_fails ? "older" : "newer", round.release);
  if (!dirty_evict(h, watch, set, line, round.older, image)) return;
  older = image;
  size_t aws = watch.count(watch.aw, line), bs = watch.count(watch.b, line);
  if (round.older_fails) h.mem->force_write_error(line, kRespSlvErr);
  if (!dirty_evict(h, watch, set, line, round.newer, image, false)) return;
  size_t ars = watch.count(watch.ar, line);

  struct Read {
    int id;
    uint64_t addr;
    uint64_t mask;
    int tag;
  };
  std::vector<Read> reads;
  for (int s = 0; s < kSectors; ++s)
    reads.push_back({4 * (s + 1), line_addr(line) + uint64_t(s / 2) * 64, sector_mask(s), -1});
  reads.push_back({20, line_addr(line), ~0ull, -1});
  for (Read& read : reads) read.tag = post(h, kOpRead, kScopeDie, read.addr, read.mask, read.id);
  uint64_t posted = h.cycle;
  while (h.cycle - posted < uint64_t(round.release) && !h.stop()) h.tick();

  // the newer AW follows the older B, and its B fails in its turn
  h.mem->release_write_line(line);
  if (!wait_for(h, [&] { return watch.count(watch.aw, line) > aws; }, 2000, "AW of the newer eviction")) return;
  if (!round.older_fails) h.mem->force_write_error(line, kRespSlvErr);
  for (const Read& read : reads)
    if (!wait_answered(h, read.id, read.tag, 3000)) {
      TB_ERROR("%s: read id %d unanswered 3000 cycles after the newer AW", what, read.id);
      return;
    }
  h.drain();
  uint64_t older_b = watch.cycle_of(watch.b, line, bs);
  uint64_t first_ar = watch.cycle_of(watch.ar, line, ars);
  bool covered = (round.older & ~round.newer) == 0;
  bool waited = !covered || round.release < 20;  // no forward before the older B can be told apart
  int failed = 0;
  for (const Read& read : reads) {
    const Response& rsp = h.answers[Harness::key(read.id, read.tag)];
    failed += rsp.error;
    if (!rsp.error) expect_chunk(rsp, image, read.addr, read.mask, what);
  }

  // Reads that wait for the older B fail on its error without a downstream read. Reads served
  // from the newer eviction before a B error keep its data.
  if (round.older_fails && !covered) {
    if (failed != int(reads.size())) TB_ERROR("%s: %d of %zu reads failed, expected all", what, failed, reads.size());
    if (first_ar != kNever) TB_ERROR("%s: the line was read downstream @%llu after the B error", what,
                                     (unsigned long long)first_ar);
  }
  if (covered && !waited && failed)
    TB_ERROR("%s: %d reads served from the newer eviction before the older B failed", what, failed);
  if (failed && first_ar != kNever)
    TB_ERROR("%s: reads failed although their line was read downstream @%llu", what, (unsigned long long)first_ar);
  if (failed && failed != int(reads.size()))
    TB_ERROR("%s: %d of %zu reads of one entry failed", what, failed, reads.size());
  if (watch.count(watch.b, line) - bs != 2 || watch.b[line][bs].resp != (round.older_fails ? kRespSlvErr : kRespOkay))
    TB_ERROR("%s: the Bs of the line were not the two expected", what);

  // a read answered OKAY left the line filled, else reads of the line fail
  Response again = transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 24);
  if (failed)
    expect_error(again, true, "later read of the line whose reads failed");
  else
    expect_chunk(again, image, line_addr(line), ~0ull, "later read of the filled line");
  h.drain();

  // memory holds, per sector, the newest write-back that succeeded
  uint8_t memory[kLineBytes];
  memory_line(h, line, memory);
  for (int b = 0; b < kLineBytes; ++b) {
    int sector = b / kSectorBytes;
    bool in_newer = round.newer >> sector & 1, in_older = round.older >> sector & 1;
    uint8_t expected = in_newer && round.older_fails    ? image[size_t(b)]
                       : in_older && !round.older_fails ? older[size_t(b)]
                                                        : base[size_t(b)];
    if (memory[b] != expected) {
      TB_ERROR("%s: memory byte %d is %02x after both Bs, expected %02x", what, b, memory[b], expected);
      break;
    }
  }
  TB_INFO("%s: %d of %zu reads failed, first AR %lld, older B @%llu", what, failed, reads.size(),
          first_ar == kNever ? -1ll : (long long)first_ar, (unsigned long long)older_b);
  clear_errors(h);
}

}  // namespace

// A line is evicted twice as in forward_two_evictions, and SLVERR is forced on the older or the
// newer B. When the older eviction holds a sector the newer lacks, reads wait for the older B,
// and its error fails every one of them without a downstream read. When the newer covers the
// older, reads are served from it and keep its data whichever B fails. A read answered OKAY
// returns the newest bytes and leaves the line filled. Memory ends with the newest write-back
// that succeeded in each sector.
BZM_TEST(forward_two_evictions_error) {
  quiet_setup(h, 40);
  h.mem->config.b_latency = 40;
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Watch watch(h);
  const std::pair<unsigned, unsigned> patterns[] = {{0x3, 0x1}, {0x1, 0x3}, {0x9, 0x6}, {0x2, 0x6}, {0x4, 0xC}};
  int set = 200;
  for (const auto& pattern : patterns)
    for (int fails = 0; fails < 2; ++fails)
      for (int release : {10, 1500}) {
        if (h.stop()) break;
        two_error_round(h, watch, set++ % kSets, {pattern.first, pattern.second, fails == 0, release});
      }
  check_counters(h, r_base, w_base);
}

// SCOPE OF A FORWARDED FILL
// A line with some sectors dirty is evicted with its B held. A DEVICE or SYSTEM read takes the
// evicted sectors and reads the others at its scope before the B. A SYSTEM read of the other
// half, a DEVICE acquire and a DEVICE read of the first half follow, and the B is returned
// before the SYSTEM read, before the acquire, or 300 cycles after the SYSTEM read is posted.
// Every read returns the written and the memory bytes, and every AR of a read carries that
// read's scope.
BZM_TEST(forward_scope) {
  quiet_setup(h, 40);
  h.mem->config.b_latency = 0;
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Watch watch(h);
  struct ScopeRound {
    unsigned dirty;
    int chunk;
    int scope;
    int release_step;  // 0 before the SYSTEM read, 1 before the acquire, 2 while the SYSTEM read waits
  };
  const ScopeRound rounds[] = {{0x3, 0, kScopeDevice, 0}, {0x3, 0, kScopeDevice, 1}, {0x3, 0, kScopeDevice, 2},
                               {0x1, 0, kScopeSystem, 1}, {0x6, 1, kScopeDevice, 2}, {0x8, 1, kScopeSystem, 2},
                               {0xC, 0, kScopeDevice, 2}};
  int set = 10;
  for (const ScopeRound& round : rounds) {
    if (h.stop()) break;
    uint64_t line = new_line(set++);
    h.model.track_line(line, false);
    LineBytes image;
    memory_line(h, line, image.data());
    char what[96];
    std::snprintf(what, sizeof what, "dirty %x, %s read of half %d, B after step %d", round.dirty,
                  scope_name(round.scope), round.chunk, round.release_step);
    if (!dirty_evict(h, watch, set - 1, line, round.dirty, image)) break;
    size_t bs = watch.count(watch.b, line);
    uint64_t first = line_addr(line) + uint64_t(round.chunk) * 64, other = line_addr(line) + uint64_t(1 - round.chunk) * 64;

    auto scoped_read = [&](int id, int scope, uint64_t addr, const char* label, bool release_after) {
      size_t ars = watch.count(watch.ar, line);
      int tag = post(h, kOpRead, scope, addr, ~0ull, id);
      if (release_after) {
        h.run(300);
        h.mem->release_write_line(line);
      }
      Response rsp = result(h, id, tag);
      char text[160];
      std::snprintf(text, sizeof text, "%s: %s", what, label);
      expect_chunk(rsp, image, addr, ~0ull, text);
      for (size_t k = ars; k < watch.count(watch.ar, line); ++k)
        if (watch.ar[line][k].resp != scope)
          TB_ERROR("%s: AR with ARUSER %d, expected %d", text, watch.ar[line][k].resp, scope);
      return answer_at(h, id, tag);
    };

    uint64_t answer = scoped_read(4, round.scope, first, "first read", false);
    if (watch.count(watch.b, line) != bs) TB_ERROR("%s: the held B was returned", what);
    else if (answer == kNever) TB_ERROR("%s: first read unanswered", what);
    if (round.release_step == 0) h.mem->release_write_line(line);
    scoped_read(8, kScopeSystem, other, "SYSTEM read of the other half", round.release_step == 2);
    if (round.release_step == 1) h.mem->release_write_line(line);
    Response acquire = transact(h, kOpAcquire, kScopeDevice, 0, 0, 12);
    if (acquire.op != kRspAcquireAck || acquire.error) TB_ERROR("%s: DEVICE acquire not acknowledged cleanly", what);
    scoped_read(16, kScopeDevice, first, "DEVICE read after the acquire", false);
    h.mem->release_write_line(line);
    h.drain();
    if (watch.count(watch.b, line) != bs + 1)
      TB_ERROR("%s: %zu Bs of the line, expected 1", what, watch.count(watch.b, line) - bs);
  }
  check_counters(h, r_base, w_base);
}

// B AGAINST A FORWARD THAT WAITED FOR THE ENGINE
namespace {

struct EngineTiming {
  bool done = false;
  uint64_t release = 0;  // cycle the first line's fill was returned
  uint64_t ar = kNever;  // AR of the second line
  uint64_t b = kNever;
  bool error = false;
};

// Two lines of two sets are evicted with their Bs held, the first with sector 1 dirty and the
// second with sectors 0 and 1. A read of the first takes its forward with the fill held, and a
// read of the second waits for it. The fill is returned, and the second B is returned `offset`
// cycles after that, or after the answers with `calibrate`.
EngineTiming engine_round(Harness& h, Watch& watch, int set, bool fail_b, bool calibrate, int offset,
                          uint64_t b_delay, std::string& outcomes) {
  EngineTiming t;
  uint64_t lines[2];
  LineBytes images[2];
  const unsigned dirty[2] = {0x2, 0x3};
  for (int v = 0; v < 2; ++v) {
    lines[v] = new_line(set + v);
    h.model.track_line(lines[v], false);
    memory_line(h, lines[v], images[v].data());
    if (!dirty_evict(h, watch, set + v, lines[v], dirty[v], images[v])) return t;
  }
  if (fail_b) h.mem->force_write_error(lines[1], kRespSlvErr);
  h.mem->hold_line(lines[0]);
  size_t ars = watch.count(watch.ar, lines[1]), bs = watch.count(watch.b, lines[1]);
  char what[96];
  std::snprintf(what, sizeof what, "B%s of the waiting line %d cycles after the engine's fill", fail_b ? " error" : "",
                offset);

  size_t first_ars = watch.count(watch.ar, lines[0]);
  int first = post(h, kOpRead, kScopeDie, line_addr(lines[0]), ~0ull, 4);
  if (!wait_for(h, [&] { return watch.count(watch.ar, lines[0]) > first_ars; }, 1000, "AR of the first line")) return t;
  int second = post(h, kOpRead, kScopeDie, line_addr(lines[1]), ~0ull, 8);
  h.run(60);
  if (watch.count(watch.ar, lines[1]) != ars) TB_ERROR("%s: AR of the second line while the engine was busy", what);

  int gap = offset - int(b_delay);
  int fill_at = std::max(0, -gap), b_at = calibrate ? -1 : fill_at + gap;
  for (int step = 0; step <= std::max(fill_at, b_at) && !h.stop(); ++step) {
    if (step == fill_at) {
      t.release = h.cycle;
      h.mem->release_line(lines[0]);
    }
    if (step == b_at) h.mem->release_write_line(lines[1]);
    h.tick();
  }
  if (!wait_answered(h, 8, second, 3000) || !wait_answered(h, 4, first, 3000)) {
    TB_ERROR("%s: reads unanswered 3000 cycles after the fill", what);
    return t;
  }
  if (calibrate) h.mem->release_write_line(lines[1]);
  h.mem->release_write_line(lines[0]);
  h.drain();

  t.ar = watch.cycle_of(watch.ar, lines[1], ars);
  t.b = watch.cycle_of(watch.b, lines[1], bs);
  Response rsp = h.answers[Harness::key(8, second)];
  t.error = rsp.error;
  t.done = true;
  expect_chunk(h.answers[Harness::key(4, first)], images[0], line_addr(lines[0]), ~0ull, "read that had the engine");
  int achieved = int(int64_t(t.b) - int64_t(t.release));
  if (!fail_b) {
    expect_chunk(rsp, images[1], line_addr(lines[1]), ~0ull, what);
  } else {
    if (achieved < 0 && !rsp.error) TB_ERROR("%s: read waiting for the engine kept the data of a failed B", what);
    if (rsp.error && t.ar != kNever) TB_ERROR("%s: failed read had an AR @%llu", what, (unsigned long long)t.ar);
    if (!rsp.error && t.ar == kNever) TB_ERROR("%s: read answered without error and without an AR", what);
    if (t.ar != kNever && t.ar < t.b && rsp.error) TB_ERROR("%s: read whose AR left before the B error failed", what);
    if (!rsp.error) expect_chunk(rsp, images[1], line_addr(lines[1]), ~0ull, what);
  }
  bool forwarded = t.ar != kNever && t.ar < t.b;
  const Watch::Event* ar = watch.at(watch.ar, lines[1], ars);
  bool others_only = ar && ar->first == 2 && ar->beats == 2;
  if (forwarded && !others_only) TB_ERROR("%s: AR before the B is not of sectors 2 and 3", what);
  outcomes += rsp.error ? 'E' : others_only ? (forwarded ? 'F' : 'f') : 'M';

  Response again = transact(h, kOpRead, kScopeDie, line_addr(lines[1]), ~0ull, 12);
  if (rsp.error)
    expect_error(again, true, "later read of the line whose read failed");
  else
    expect_chunk(again, images[1], line_addr(lines[1]), ~0ull, "later read of the filled line");
  h.drain();
  if (fail_b) clear_errors(h);
  return t;
}

}  // namespace

// A read that waits for the forward engine while another read's downstream read is held starts
// its forward once that fill returns. The B of its line is put at every offset from 6 cycles
// before the fill's return to 6 cycles after the waiting read's AR, once with OKAY and once with
// SLVERR. A read whose B failed before the fill returned must fail without an AR, a read whose
// AR left before the B error must keep the evicted data, and every OKAY answer returns the
// written and the memory bytes.
BZM_TEST(forward_engine_b_sweep) {
  quiet_setup(h, 40);
  h.mem->config.b_latency = 0;
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Watch watch(h);
  std::string outcomes;
  int set = 0;
  EngineTiming held = engine_round(h, watch, set, false, true, 0, 0, outcomes);
  set += 2;
  if (!held.done || held.ar == kNever) {
    TB_ERROR("calibration round without an AR of the waiting line");
    return;
  }
  int start = int(held.ar - held.release);
  uint64_t b_delay = 1;
  TB_INFO("the waiting read's AR leaves %d cycles after the engine's fill is returned", start);
  for (int pass = 0; pass < 2 && !h.stop(); ++pass) {
    outcomes.clear();
    std::vector<int> seen;
    for (int offset = -6; offset <= start + 6 && !h.stop(); ++offset) {
      EngineTiming t = engine_round(h, watch, set, pass == 1, false, offset, b_delay, outcomes);
      set = (set + 2) % 120;
      if (t.done) seen.push_back(int(int64_t(t.b) - int64_t(t.release)));
    }
    std::sort(seen.begin(), seen.end());
    for (int offset = -6; offset <= start + 6; ++offset)
      if (!std::binary_search(seen.begin(), seen.end(), offset))
        TB_ERROR("%s pass: no round put the B %d cycles after the fill", pass ? "SLVERR" : "OKAY", offset);
    TB_INFO("%s B, outcomes from offset -6 on: %s", pass ? "SLVERR" : "OKAY", outcomes.c_str());
  }
  check_counters(h, r_base, w_base);
}

// THREE EVICTIONS OF ONE LINE
namespace {

void three_round(Harness& h, Watch& watch, int set, const std::array<unsigned, 3>& evictions, int release) {
  uint64_t line = new_line(set);
  h.model.track_line(line, false);
  LineBytes image;
  memory_line(h, line, image.data());
  char what[96];
  std::snprintf(what, sizeof what, "evictions %x, %x, %x, first B %d cycles on", evictions[0], evictions[1],
                evictions[2], release);
  if (!dirty_evict(h, watch, set, line, evictions[0], image)) return;
  size_t aws = watch.count(watch.aw, line), bs = watch.count(watch.b, line), ars = watch.count(watch.ar, line);
  for (int k = 1; k < 3; ++k)
    if (!dirty_evict(h, watch, set, line, evictions[k], image, false)) return;
  if (watch.count(watch.aw, line) != aws || watch.count(watch.b, line) != bs)
    TB_ERROR("%s: a later eviction left, or the held B returned, before the reads", what);

  std::vector<std::pair<int, int>> reads;  // id, tag
  for (int s = 0; s < kSectors; ++s)
    reads.push_back({4 * (s + 1), post(h, kOpRead, kScopeDie, line_addr(line) + uint64_t(s / 2) * 64, sector_mask(s),
                                       4 * (s + 1))});
  uint64_t posted = h.cycle;
  while (h.cycle - posted < uint64_t(release) && !h.stop()) h.tick();
  h.mem->release_write_line(line);
  for (const auto& read : reads)
    if (!wait_answered(h, read.first, read.second, 5000)) {
      TB_ERROR("%s: read id %d unanswered 5000 cycles after the first B was released", what, read.first);
      return;
    }
  h.drain();
  for (int s = 0; s < kSectors; ++s)
    expect_chunk(h.answers[Harness::key(reads[size_t(s)].first, reads[size_t(s)].second)], image,
                 line_addr(line) + uint64_t(s / 2) * 64, sector_mask(s), what);
  if (watch.count(watch.b, line) - bs != 3) {
    TB_ERROR("%s: %zu Bs of the line, expected 3", what, watch.count(watch.b, line) - bs);
    return;
  }
  for (int k = 1; k < 3; ++k)
    if (watch.cycle_of(watch.aw, line, aws + size_t(k)) <= watch.cycle_of(watch.b, line, bs + size_t(k) - 1))
      TB_ERROR("%s: AW of eviction %d before the B of eviction %d", what, k, k - 1);

  // every older eviction holding a sector the newest lacks must have had its B before any AR
  int blocking = -1;
  for (int k = 0; k < 2; ++k)
    if (evictions[size_t(k)] & ~evictions[2]) blocking = k;
  uint64_t first_ar = watch.cycle_of(watch.ar, line, ars);
  if (blocking >= 0 && first_ar != kNever && first_ar <= watch.cycle_of(watch.b, line, bs + size_t(blocking)))
    TB_ERROR("%s: AR of the line @%llu before the B of eviction %d, which holds a sector the newest lacks", what,
             (unsigned long long)first_ar, blocking);
  uint64_t last_answer = 0;
  for (const auto& read : reads) last_answer = std::max(last_answer, answer_at(h, read.first, read.second));
  if (blocking < 0 && release >= 1000 && last_answer >= watch.cycle_of(watch.b, line, bs))
    TB_ERROR("%s: reads answered by @%llu, not before the first B, though the newest eviction covers the others", what,
             (unsigned long long)last_answer);

  uint8_t memory[kLineBytes];
  memory_line(h, line, memory);
  for (int b = 0; b < kLineBytes; ++b)
    if (memory[b] != image[size_t(b)]) {
      TB_ERROR("%s: memory byte %d is %02x after the Bs, expected %02x", what, b, memory[b], image[size_t(b)]);
      break;
    }
}

}  // namespace

// A line is evicted three times while the first write-back waits for its B, so three write
// buffer entries hold it. Reads of every sector are posted, and the first B is returned after
// 5 or 1,500 cycles. Every read returns the newest bytes, no AR of the line leaves before the B
// of an older eviction that holds a sector the newest lacks, and memory ends with the newest
// bytes of each sector.
BZM_TEST(forward_three_evictions) {
  quiet_setup(h, 40);
  h.mem->config.b_latency = 30;
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Watch watch(h);
  const std::array<unsigned, 3> patterns[] = {{0x1, 0x2, 0x3}, {0x3, 0x4, 0x1}, {0x8, 0x1, 0x9},
                                              {0xF, 0x6, 0xF}, {0x2, 0x2, 0x2}, {0x5, 0xA, 0x4}};
  int set = 220;
  for (const auto& pattern : patterns)
    for (int release : {5, 1500}) {
      if (h.stop()) break;
      three_round(h, watch, set++ % kSets, pattern, release);
    }
  check_counters(h, r_base, w_base);
}

// WRITES BEHIND A FORWARDED READ
// A line with sector 1 dirty is evicted with its B held, and a read of the first half takes
// sector 1 from the eviction with the AR of sectors 0 to 3 held. A write from the same group
// then writes a few bytes of sector 0, which the AR fetches, and of sector 1, and a read from
// that group follows. The first read must not return the write's bytes, the write is answered
// once the fill is in, and the later read returns them. In the error rounds the B fails while
// the fill is held, and the read and the write must still be answered OKAY with the same data.
BZM_TEST(forward_write_during_split) {
  quiet_setup(h, 40);
  h.mem->config.b_latency = 0;
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Watch watch(h);
  for (int round = 0; round < 4 && !h.stop(); ++round) {
    bool fail_b = round & 1;
    int set = 240 + round;
    uint64_t line = new_line(set);
    h.model.track_line(line, false);
    LineBytes image;
    memory_line(h, line, image.data());
    if (!dirty_evict(h, watch, set, line, 0x2, image)) break;
    if (fail_b) h.mem->force_write_error(line, kRespSlvErr);
    h.mem->hold_line(line);
    size_t ars = watch.count(watch.ar, line), bs = watch.count(watch.b, line);
    LineBytes before = image;
    int read = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 4);
    if (!wait_for(h, [&] { return watch.count(watch.ar, line) > ars; }, 1000, "AR of the forwarded read")) break;
    uint8_t data[kChunkBytes];
    random_chunk(h, data);
    uint64_t mask = round < 2 ? 0x00FF00000000FF00ull : 0x0000FFFF000000FFull;
    int write = post(h, kOpWrite, kScopeDie, line_addr(line), mask, 5, data);
    for (int i = 0; i < kChunkBytes; ++i)
      if (mask >> i & 1) image[size_t(i)] = data[i];
    int after = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 6);
    h.run(80);
    if (answered(h, 5, write)) TB_ERROR("round %d: write answered while the fill was held", round);
    if (fail_b) {
      h.mem->release_write_line(line);
      wait_for(h, [&] { return watch.count(watch.b, line) > bs; }, 500, "B error of the eviction");
      h.run(20);
    }
    h.mem->release_line(line);
    expect_chunk(result(h, 4, read), before, line_addr(line), ~0ull, "forwarded read ahead of the write");
    expect_error(result(h, 5, write), false, "write behind the forwarded read");
    expect_chunk(result(h, 6, after), image, line_addr(line), ~0ull, "read behind the write");
    h.mem->release_write_line(line);
    h.drain();
    expect_chunk(transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 8), image, line_addr(line), ~0ull,
                 "later read of the written line");
    if (watch.count(watch.ar, line) != ars + 1)
      TB_ERROR("round %d: %zu AXI reads of the line, expected the forward's only", round, watch.count(watch.ar, line) - ars);
    if (fail_b) clear_errors(h);
  }
  check_counters(h, r_base, w_base);
}

// FAILED WRITES WITH THE TABLE FULL
// Sixteen uncached writes fail their B, so the failed-write table is full. Three lines are then
// evicted with sectors 0 and 1 dirty and SLVERR forced on their Bs, which the table can no
// longer take. A read forwarded before its B keeps the evicted data. A read posted after its B
// is issued as usual and returns memory, which never took the failed bytes. A read that waits for
// the engine while another read's downstream read is held fails on its B error all the same,
// without an AR, and leaves its line answering with errors. ERR_STATUS.FWT_FULL is raised.
BZM_TEST(forward_fwt_full) {
  quiet_setup(h, 40);
  h.mem->config.b_latency = 0;
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Watch watch(h);
  for (int i = 0; i < kFwtEntries; ++i) {
    uint64_t line = line_of(kUcBase) + 800 + uint64_t(i);
    h.model.track_line(line, false);
    h.mem->force_write_error(line, kRespSlvErr);
    expect_error(transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 32), false, "uncached write");
  }
  h.drain();
  if ((h.apb_read(kRegFwtCtrl) & 0x1F) != kFwtEntries) TB_ERROR("failed-write table not full");
  h.apb_write(kRegErrStatus, 0xF);

  uint64_t lines[4];
  LineBytes images[4], bases[4];
  const unsigned dirty[4] = {0x3, 0x3, 0x2, 0x3};  // forwarded, read after the B, engine busy, waiting
  for (int v = 0; v < 4; ++v) {
    lines[v] = new_line(30 + v);
    h.model.track_line(lines[v], false);
    memory_line(h, lines[v], images[v].data());
    bases[v] = images[v];
    if (!dirty_evict(h, watch, 30 + v, lines[v], dirty[v], images[v])) return;
    if (v != 2) h.mem->force_write_error(lines[v], kRespSlvErr);
  }
  size_t ars[4], bs[4];
  for (int v = 0; v < 4; ++v) ars[v] = watch.count(watch.ar, lines[v]), bs[v] = watch.count(watch.b, lines[v]);

  // forwarded before the B error
  int forwarded = post(h, kOpRead, kScopeDie, line_addr(lines[0]) + 64, ~0ull, 4);
  wait_answered(h, 4, forwarded, 1000);
  h.mem->release_write_line(lines[0]);
  expect_chunk(result(h, 4, forwarded), images[0], line_addr(lines[0]) + 64, ~0ull, "read forwarded before the B");

  // accepted after the B error, with the line left out of the full table
  h.mem->release_write_line(lines[1]);
  wait_for(h, [&] { return watch.count(watch.b, lines[1]) > bs[1]; }, 500, "B error of the second line");
  h.run(10);
  Response after = transact(h, kOpRead, kScopeDie, line_addr(lines[1]), ~0ull, 8);
  expect_chunk(after, bases[1], line_addr(lines[1]), ~0ull, "read after a B error the full table did not take");
  if (watch.count(watch.ar, lines[1]) == ars[1]) TB_ERROR("read after the B error was not issued downstream");

  // waiting for the engine when its B fails
  h.mem->hold_line(lines[2]);
  int engine = post(h, kOpRead, kScopeDie, line_addr(lines[2]), ~0ull, 12);
  wait_for(h, [&] { return watch.count(watch.ar, lines[2]) > ars[2]; }, 1000, "AR of the engine's read");
  int waiting = post(h, kOpRead, kScopeDie, line_addr(lines[3]), ~0ull, 16);
  h.run(60);
  h.mem->release_write_line(lines[3]);
  wait_for(h, [&] { return watch.count(watch.b, lines[3]) > bs[3]; }, 500, "B error of the waiting line");
  h.run(20);
  h.mem->release_line(lines[2]);
  expect_chunk(result(h, 12, engine), images[2], line_addr(lines[2]), ~0ull, "read that had the engine");
  expect_error(result(h, 16, waiting), true, "read waiting for the engine when its B failed");
  h.mem->release_write_line(lines[2]);
  h.drain();
  if (watch.count(watch.ar, lines[3]) != ars[3]) TB_ERROR("the read that failed on its B error went downstream");
  expect_error(transact(h, kOpRead, kScopeDie, line_addr(lines[3]), ~0ull, 20), true,
               "later read of the line whose read failed");

  uint32_t status = h.apb_read(kRegErrStatus);
  if ((status & (kErrWr | kErrFwtFull)) != (kErrWr | kErrFwtFull))
    TB_ERROR("ERR_STATUS %08x, expected WR_ERR and FWT_FULL", status);
  if ((h.apb_read(kRegFwtCtrl) & 0x1F) != kFwtEntries) TB_ERROR("failed-write table no longer holds 16 lines");
  check_counters(h, r_base, w_base);
}

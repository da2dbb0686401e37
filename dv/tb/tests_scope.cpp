#include <algorithm>
#include <array>
#include <deque>
#include <set>
#include <string>

#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kLowSector = 0x00000000FFFFFFFFull;
constexpr uint64_t kHighSector = 0xFFFFFFFF00000000ull;

uint64_t latency(Harness& h, int id, int tag) {
  return h.answer_cycle[Harness::key(id, tag)] - h.accept_cycle[Harness::key(id, tag)];
}

// Device acquires of many requesters, offered back to back, each checked against the 8-cycle
// figure when it is answered.
class AcquireStream {
 public:
  AcquireStream(Harness& h, int first_id, int ids) : h_(h), first_id_(first_id), ids_(ids) {}

  void offer(int scope = kScopeDevice) {
    int id = first_id_ + int(sent_ % uint64_t(ids_));
    outstanding_.push_back({id, post(h_, kOpAcquire, scope, 0, 0, id)});
    ++sent_;
  }

  void collect() {
    while (!outstanding_.empty() && answered(h_, outstanding_.front().first, outstanding_.front().second)) {
      uint64_t cycles = latency(h_, outstanding_.front().first, outstanding_.front().second);
      worst_ = std::max(worst_, cycles);
      if (cycles > 8 && ++late_ <= 5)
        TB_ERROR("acquire %llu of the stream, with an empty wait, answered %llu cycles after acceptance",
                 (unsigned long long)answered_, (unsigned long long)cycles);
      ++answered_;
      outstanding_.pop_front();
    }
  }

  bool idle() const { return outstanding_.empty(); }
  size_t outstanding() const { return outstanding_.size(); }
  uint64_t sent() const { return sent_; }
  uint64_t worst() const { return worst_; }
  uint64_t late() const { return late_; }

 private:
  Harness& h_;
  int first_id_, ids_;
  std::deque<std::pair<int, int>> outstanding_;
  uint64_t sent_ = 0, answered_ = 0, worst_ = 0, late_ = 0;
};

}  // namespace

// FAILED WRITE-BACK AND A PARKED READ
// A write-back line with one acknowledged dirty sector is evicted and its write held at B. The
// line is then written in another sector and evicted again, so reads of the line cannot be served
// from the newer eviction alone. They park behind the held write, then its B returns SLVERR.
// Every parked target gets an error, no AR is issued for the line, and later reads keep an error
// until software clears the table and writes the line whole. The last round does the same behind
// a write-through write of one sector.
BZM_TEST(read_waits_on_failed_write) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.aw_ready = 1.0;
  h.mem->config.w_ready = 1.0;
  struct Round {
    int policy;
    int scope;
    uint64_t half;
    bool second_target;
  };
  const Round rounds[] = {{kPolicyWb, kScopeDie, 0, true},
                          {kPolicyWb, kScopeDevice, 64, true},
                          {kPolicyWb, kScopeDie, 64, false},
                          {kPolicyWb, kScopeSystem, 0, false},
                          {kPolicyWt, kScopeDevice, 0, true}};
  int index = 0;
  for (const Round& round : rounds) {
    if (h.stop()) break;
    uint64_t line = line_of(policy_base(round.policy)) + 60 + uint64_t(index++);
    h.model.track_line(line, false);
    uint64_t addr = line_addr(line);
    uint8_t data[kChunkBytes];
    random_chunk(h, data);
    uint64_t aws = h.mem->aw_count;
    if (round.policy == kPolicyWt) {
      h.mem->force_write_error(line, kRespSlvErr);
      h.mem->hold_b(line);
      expect_error(transact(h, kOpWrite, kScopeDevice, addr, kHighSector, 1, data), false, "write-through write");
    } else {
      transact(h, kOpRead, kScopeDie, addr, ~0ull, 1);
      expect_error(transact(h, kOpWrite, kScopeDie, addr, kHighSector, 1, data), false, "write of one sector");
      h.drain();
      h.mem->force_write_error(line, kRespSlvErr);
      h.mem->hold_b(line);
      aws = h.mem->aw_count;
    }

    // evict through the set, B held
    for (int k = 1; k <= 24 && h.mem->aw_count == aws && !h.stop(); ++k) {
      uint64_t other = line + uint64_t(k) * kSets;
      h.model.track_line(other, false);
      transact(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 2);
    }
    for (int i = 0; i < 200 && h.mem->aw_count == aws && !h.stop(); ++i) h.tick();
    if (h.mem->aw_count == aws) {
      TB_ERROR("no write of the line reached AW");
      h.mem->release_b(line);
      break;
    }

    // A write-back line is written again in sector 0 alone and evicted once more, by misses of
    // sixteen new lines of its set. The newer eviction lacks sector 1, which the older one holds,
    // so the reads below cannot be served from evicted data and wait for the failing B.
    if (round.policy == kPolicyWb) {
      random_chunk(h, data);
      expect_error(transact(h, kOpWrite, kScopeDie, addr, kLowSector, 1, data), false, "write of sector 0");
      for (int k = 25; k <= 40 && !h.stop(); ++k) {
        uint64_t other = line + uint64_t(k) * kSets;
        h.model.track_line(other, false);
        transact(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 2);
      }
    }

    // reads parked behind the write
    int ars = h.mem->ar_per_line[line];
    int first = post(h, kOpRead, round.scope, addr + round.half, ~0ull, 4);
    int second = round.second_target ? post(h, kOpRead, kScopeDie, addr + 64 - round.half, ~0ull, 8) : -1;
    h.run(300);
    if (answered(h, 4, first)) TB_ERROR("read answered while a write of its line awaited B");
    if (h.mem->ar_per_line[line] != ars) TB_ERROR("AR of the line issued while a write of it awaited B");
    h.mem->release_b(line);
    expect_error(result(h, 4, first), true, "read parked behind a failed write");
    if (second >= 0) expect_error(result(h, 8, second), true, "second target parked behind a failed write");
    h.run(100);
    if (h.mem->ar_per_line[line] != ars) TB_ERROR("AR issued for reads parked behind a failed write");

    // the table's error holds until software clears it
    for (int scope = kScopeDie; scope <= kScopeSystem && !h.stop(); ++scope) {
      expect_error(transact(h, kOpRead, scope, addr + 64 * uint64_t(scope & 1), ~0ull, 12), true,
                   "later read of a line in the failed-write table");
    }
    if (h.mem->ar_per_line[line] != ars) TB_ERROR("AR issued for a line in the failed-write table");
    uint32_t status = h.apb_read(kRegErrStatus);
    if (!(status & 2)) TB_ERROR("ERR_STATUS %x without WR_ERR after a BRESP error", status);
    uint32_t listed = h.apb_read(kRegFwtCtrl) & 31;
    if (listed != 1) TB_ERROR("FWT_CTRL lists %u lines, expected 1", listed);
    h.apb_write(kRegFwtCtrl, 1);
    h.apb_write(kRegErrStatus, 0xF);
    h.run(20);

    // The line may hold poisoned sectors from the failed entry, so full writes bring it back.
    uint8_t fresh[kLineBytes];
    for (uint64_t half : {uint64_t(0), uint64_t(64)}) {
      random_chunk(h, fresh + half);
      expect_error(transact(h, kOpWrite, kScopeDie, addr + half, ~0ull, 1, fresh + half), false,
                   "full write once the failed-write table was cleared");
    }
    h.drain();
    for (uint64_t half : {uint64_t(0), uint64_t(64)}) {
      Response after = transact(h, kOpRead, kScopeDie, addr + half, ~0ull, 12);
      expect_error(after, false, "read after the table was cleared and the line written");
      expect_bytes(after, ~0ull, fresh + half, "read after the table was cleared and the line written");
    }
    h.drain();
  }
}

// SUPERSEDED ENTRIES
// A DIE read allocates E1 and its fill is held. After a DEVICE acquire a DEVICE read of the line
// must allocate E2 at once. The writer then reads the line at DIE, which could merge into the
// still open E1, and must see its own write. The write comes before E1 or after E2, and E2 is
// held in half of the rounds.
BZM_TEST(read_merges_past_superseded) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  const int writer = 16, reader = 0, device_reader = 8, acquirer = 24;
  for (int round = 0; round < 4 && !h.stop(); ++round) {
    bool write_first = !(round & 1);
    bool hold_second = round & 2;
    uint64_t line = line_of(kWbBase) + 70 + uint64_t(round);
    h.model.track_line(line, false);
    uint64_t addr = line_addr(line);
    uint8_t data[kChunkBytes];
    random_chunk(h, data);
    int write = -1;
    if (write_first) expect_error(transact(h, kOpWrite, kScopeDie, addr, kLowSector, writer, data), false, "write");

    int die = post(h, kOpRead, kScopeDie, addr + 64, ~0ull, reader);
    int first = wait_line_ar(h, line);
    if (first < 0) {
      TB_ERROR("no AR for the DIE read");
      break;
    }
    h.mem->hold_read_id(first);
    transact(h, kOpAcquire, kScopeDevice, 0, 0, acquirer);
    int device = post(h, kOpRead, kScopeDevice, addr + 64, ~0ull, device_reader);
    int second = wait_line_ar(h, line, 300);
    if (second < 0)
      TB_ERROR("round %d: DEVICE read after a DEVICE acquire allocated no second entry while the DIE entry was pending",
               round);
    else if (hold_second)
      h.mem->hold_read_id(second);
    if (!write_first) write = post(h, kOpWrite, kScopeDie, addr, kLowSector, writer, data);
    h.run(30);

    int own = post(h, kOpRead, kScopeDie, addr, ~0ull, writer);
    h.run(200);
    if (second >= 0) h.mem->release_read_id(second);
    h.run(100);
    h.mem->release_read_id(first);
    Response rsp = result(h, writer, own);
    char what[96];
    std::snprintf(what, sizeof what, "round %d: writer's DIE read next to a superseded entry", round);
    expect_error(rsp, false, what);
    expect_bytes(rsp, kLowSector, data, what);
    if (write >= 0) expect_error(result(h, writer, write), false, "write next to a superseded entry");
    result(h, reader, die);
    result(h, device_reader, device);
    Response later = transact(h, kOpRead, kScopeDevice, addr, ~0ull, device_reader);
    expect_bytes(later, kLowSector, data, "DEVICE read of the written sector afterwards");
    h.drain();
  }
}

// A DIE read allocates E1 with merged targets on both halves, and its 4-beat fill stops after 1
// to 3 beats. A remote write, an acquire and a read at DEVICE or SYSTEM follow. The read
// supersedes E1 at once, fetches the line itself and is answered with the remote value while E1 is
// still stopped, and E1's targets later get E1's own fill. A second part stops E1 after its first
// beat and accepts the DEVICE read from 6 cycles before to 8 cycles after that beat. At every
// offset the read is answered while E1 is stopped, E1's targets get every byte of E1's fill and
// the newer data stays in the array.
BZM_TEST(superseded_mid_fill) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  h.mem->config.interleave = true;
  h.mem->config.latency_min = 40;
  h.mem->config.latency_max = 80;
  const int acquirer = 24;
  for (int round = 0; round < 6 && !h.stop(); ++round) {
    uint64_t line = line_of(kWtBase) + 150 + uint64_t(round);
    h.model.track_line(line, true);
    uint64_t addr = line_addr(line);
    uint8_t before[kLineBytes];
    memory_line(h, line, before);

    int lower = post(h, kOpRead, kScopeDie, addr, ~0ull, 0);
    int first = wait_line_ar(h, line);
    if (first < 0) {
      TB_ERROR("no AR for the DIE read");
      break;
    }
    if (h.mem->last_ar_beats != 4) TB_ERROR("DIE read of an absent line fetched %d beats, expected 4", h.mem->last_ar_beats);
    int beats = 1 + round % 3;
    h.mem->stop_read_after(first, beats);
    int upper = post(h, kOpRead, kScopeDie, addr + 64, ~0ull, 4);
    int again = post(h, kOpRead, kScopeDie, addr, ~0ull, 12);
    uint8_t remote[kLineBytes];
    remote_line(h, line, round & 1 ? kScopeSystem : kScopeDevice, remote);
    uint64_t r_beats = h.mem->r_beats;
    for (int i = 0; i < 600 && h.mem->r_beats < r_beats + uint64_t(beats) && !h.stop(); ++i) h.tick();
    h.run(10);
    if (h.mem->r_beats != r_beats + uint64_t(beats))
      TB_ERROR("round %d: the memory model sent %llu beats of E1, expected a stop after %d", round,
               (unsigned long long)(h.mem->r_beats - r_beats), beats);

    int scope = round & 1 ? kScopeSystem : kScopeDevice;
    transact(h, kOpAcquire, scope, 0, 0, acquirer);
    int device = post(h, kOpRead, scope, addr + 64, ~0ull, acquirer);

    // E1 has received some of its beats, and the read still takes its own entry at once
    if (wait_line_ar(h, line, 300) < 0)
      TB_ERROR("round %d: no second entry was allocated while E1 had %d of its 4 beats", round, beats);
    for (int i = 0; i < 600 && !answered(h, acquirer, device) && !h.stop(); ++i) h.tick();
    if (!answered(h, acquirer, device))
      TB_ERROR("round %d: read not answered while E1 was stopped after %d of its 4 beats", round, beats);
    h.mem->resume_read(first);
    char what[96];
    std::snprintf(what, sizeof what, "round %d: target of an entry stopped after %d beats", round, beats);
    Response rsp = result(h, 0, lower);
    expect_error(rsp, false, what);
    expect_bytes(rsp, ~0ull, before, what);
    rsp = result(h, 4, upper);
    expect_bytes(rsp, ~0ull, before + 64, what);
    rsp = result(h, 12, again);
    expect_bytes(rsp, ~0ull, before, what);
    rsp = result(h, acquirer, device);
    expect_error(rsp, false, "read that superseded a part-filled entry");
    expect_bytes(rsp, ~0ull, remote + 64, "read that superseded a part-filled entry");

    // the newer fill stays in the array
    h.run(50);
    int ars = h.mem->ar_per_line[line];
    for (uint64_t half : {uint64_t(0), uint64_t(64)}) {
      Response hit = transact(h, kOpRead, scope, addr + half, ~0ull, acquirer);
      expect_error(hit, false, "read after both fills ended");
      expect_bytes(hit, ~0ull, remote + half, "read after both fills ended");
    }
    if (h.mem->ar_per_line[line] != ars)
      TB_ERROR("round %d: the newer fill did not leave the line fresh for its scope and epoch", round);
    h.drain();
  }

  // DEVICE read accepted around E1's first beat, E1 stopped after that beat
  std::set<int64_t> reached, superseded;
  for (int delay = -6; delay <= 8 && !h.stop(); ++delay) {
    uint64_t line = line_of(kWtBase) + 170 + uint64_t(delay + 6);
    h.model.track_line(line, true);
    uint64_t addr = line_addr(line);
    uint8_t before[kLineBytes];
    memory_line(h, line, before);
    int lower = post(h, kOpRead, kScopeDie, addr, ~0ull, 0);
    int first = wait_line_ar(h, line);
    if (first < 0) {
      TB_ERROR("no AR for the DIE read");
      break;
    }
    h.mem->hold_read_id(first);
    h.mem->stop_read_after(first, 1);
    int upper = post(h, kOpRead, kScopeDie, addr + 64, ~0ull, 4);
    uint8_t remote[kLineBytes];
    remote_line(h, line, kScopeDevice, remote);
    h.tick();
    transact(h, kOpAcquire, kScopeDevice, 0, 0, acquirer);
    h.run(90);

    int device = -1;
    uint64_t beat_cycle = kNever, r_beats = h.mem->r_beats;
    for (int step = 0; (device < 0 || beat_cycle == kNever) && step < 40 && !h.stop(); ++step) {
      if (step == std::max(0, -delay)) h.mem->release_read_id(first);
      if (step == std::max(0, delay)) device = post(h, kOpRead, kScopeDevice, addr + 64, ~0ull, acquirer);
      uint64_t now = h.cycle;
      h.tick();
      if (beat_cycle == kNever && h.mem->r_beats != r_beats) beat_cycle = now;
    }
    if (beat_cycle == kNever) {
      TB_ERROR("E1's first beat did not arrive");
      break;
    }
    h.run(150);
    bool early = answered(h, acquirer, device);
    h.mem->resume_read(first);
    while (!h.accept_cycle.count(Harness::key(acquirer, device)) && !h.stop()) h.tick();
    int64_t offset = int64_t(h.accept_cycle[Harness::key(acquirer, device)]) - int64_t(beat_cycle);
    reached.insert(offset);
    if (early) superseded.insert(offset);
    if (!early)
      TB_ERROR("DEVICE read accepted %lld cycles from E1's first beat waited for E1 instead of superseding it",
               (long long)offset);
    char what[96];
    std::snprintf(what, sizeof what, "DEVICE read accepted %lld cycles from E1's first beat", (long long)offset);
    Response rsp = result(h, acquirer, device);
    expect_error(rsp, false, what);
    expect_bytes(rsp, ~0ull, remote + 64, what);
    std::snprintf(what, sizeof what, "target of E1 with a DEVICE read %lld cycles from its first beat", (long long)offset);
    expect_bytes(result(h, 0, lower), ~0ull, before, what);
    expect_bytes(result(h, 4, upper), ~0ull, before + 64, what);
    h.run(50);
    for (uint64_t half : {uint64_t(0), uint64_t(64)}) {
      std::snprintf(what, sizeof what, "later DEVICE read, the first one %lld cycles from E1's first beat", (long long)offset);
      Response again = transact(h, kOpRead, kScopeDevice, addr + half, ~0ull, acquirer);
      expect_bytes(again, ~0ull, remote + half, what);
    }
    h.drain();
  }
  for (int64_t offset = -2; offset <= 2; ++offset)
    if (!reached.count(offset)) TB_ERROR("no DEVICE read was accepted %lld cycles from E1's first beat", (long long)offset);
  std::string list, answered_early;
  for (int64_t offset : reached) list += " " + std::to_string(offset);
  for (int64_t offset : superseded) answered_early += " " + std::to_string(offset);
  TB_INFO("DEVICE read offsets from E1's first beat:%s; answered while E1 was stopped at:%s", list.c_str(),
          answered_early.empty() ? " none" : answered_early.c_str());
}

// LINE FRESHNESS ACROSS SECTORS
// Dirty sectors make the DIE fill partial, then reads at DEVICE and SYSTEM take the rest of the
// line. In each epoch there is at most one AR per line and scope, and once a scope has filled,
// later reads at that scope or narrower never fetch again.
BZM_TEST(line_freshness_sectors) {
  standard_setup(h);
  h.response_stall = 0.0;
  struct Case {
    int policy;
    int dirty;  // sectors written whole before the first read
    uint64_t die_half, device_half;
  };
  const Case cases[] = {{kPolicyWb, 0x3, 64, 64}, {kPolicyWb, 0xC, 0, 0}, {kPolicyWb, 0x2, 64, 0},
                        {kPolicyWb, 0x8, 0, 64}, {kPolicyWb, 0x0, 0, 64}, {kPolicyWt, 0x0, 64, 0}};
  int index = 0;
  for (const Case& c : cases) {
    if (h.stop()) break;
    uint64_t line = line_of(policy_base(c.policy)) + 80 + uint64_t(index++);
    h.model.track_line(line, false);
    uint64_t addr = line_addr(line);
    for (int sector = 0; sector < kSectors; ++sector) {
      if (!(c.dirty >> sector & 1)) continue;
      uint8_t data[kChunkBytes];
      random_chunk(h, data);
      uint64_t mask = sector & 1 ? kHighSector : kLowSector;
      transact(h, kOpWrite, kScopeDie, addr + uint64_t(sector / 2) * 64, mask, 1, data);
    }

    for (int epoch = 0; epoch < 3 && !h.stop(); ++epoch) {
      if (epoch > 0) transact(h, kOpAcquire, kScopeDevice, 0, 0, 40);
      int die_ars = h.mem->ar_per_line_scope[{line, kScopeDie}];
      int device_ars = h.mem->ar_per_line_scope[{line, kScopeDevice}];
      int system_ars = h.mem->ar_per_line_scope[{line, kScopeSystem}];
      transact(h, kOpRead, kScopeDie, addr + c.die_half, ~0ull, 2);
      transact(h, kOpRead, kScopeDevice, addr + c.device_half, ~0ull, 2);
      int device_done = h.mem->ar_per_line_scope[{line, kScopeDevice}];
      for (int k = 0; k < 6; ++k) {
        transact(h, kOpRead, k & 2 ? kScopeDie : kScopeDevice, addr + uint64_t(k & 1) * 64, k & 4 ? kHighSector : ~0ull, 2);
        if (k == 3 && c.dirty) {
          uint8_t data[kChunkBytes];
          random_chunk(h, data);
          int sector = __builtin_ctz(unsigned(c.dirty));
          transact(h, kOpWrite, kScopeDie, addr + uint64_t(sector / 2) * 64, sector & 1 ? kHighSector : kLowSector, 1, data);
        }
      }
      if (h.mem->ar_per_line_scope[{line, kScopeDevice}] != device_done)
        TB_ERROR("case %d epoch %d: DEVICE reads fetched again after the line's DEVICE fill", index - 1, epoch);
      transact(h, kOpRead, kScopeSystem, addr + 64 - c.device_half, ~0ull, 2);
      transact(h, kOpRead, kScopeSystem, addr + c.device_half, ~0ull, 2);
      int all_done = h.mem->ar_per_line[line];
      for (int k = 0; k < 6; ++k) transact(h, kOpRead, k % 3, addr + uint64_t(k & 1) * 64, ~0ull, 2);
      h.run(500);
      for (int k = 0; k < 4; ++k) transact(h, kOpRead, 1 + k / 2, addr + uint64_t(k & 1) * 64, ~0ull, 2);
      if (h.mem->ar_per_line[line] != all_done)
        TB_ERROR("case %d epoch %d: reads fetched again after the line's SYSTEM fill", index - 1, epoch);

      int die = h.mem->ar_per_line_scope[{line, kScopeDie}] - die_ars;
      int device = h.mem->ar_per_line_scope[{line, kScopeDevice}] - device_ars;
      int system = h.mem->ar_per_line_scope[{line, kScopeSystem}] - system_ars;
      if (die > (epoch == 0 ? 1 : 0) || device > 1 || system > 1)
        TB_ERROR("case %d epoch %d: %d DIE, %d DEVICE and %d SYSTEM reads downstream for one line and epoch",
                 index - 1, epoch, die, device, system);
    }
    h.drain();
  }
}

// ACQUIRES PAST A LONG DIE FILL
// One DIE fill is held for over 400 cycles while 48 acquires of DIE, DEVICE and SYSTEM scope
// pass, so 16 DIE acquires fill the fence slots and more wait for one. Then every entry is taken
// by held DIE fills and misses queue for entries while DEVICE acquires keep arriving. Every
// DEVICE and SYSTEM acquire has an empty wait and is answered within 8 cycles of acceptance.
BZM_TEST(acquire_stream_long_fill) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;

  // one long DIE fill
  uint64_t line = line_of(kWbBase) + 90;
  h.model.track_line(line, false);
  h.mem->hold_line(line);
  int fill = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 63);
  if (wait_line_ar(h, line) < 0) {
    TB_ERROR("no AR for the held DIE read");
    return;
  }
  uint64_t held_from = h.cycle;
  std::vector<std::pair<int, int>> die_acquires, wide_acquires;
  for (int k = 0; k < 48 && !h.stop(); ++k) {
    int scope = k % 2 == 0 ? kScopeDie : k % 8 == 3 ? kScopeSystem : kScopeDevice;
    int tag = post(h, kOpAcquire, scope, 0, 0, k);
    (scope == kScopeDie ? die_acquires : wide_acquires).push_back({k, tag});
    h.run(8);
  }
  h.run(30);
  uint64_t worst = 0;
  for (auto& acquire : wide_acquires) {
    if (!answered(h, acquire.first, acquire.second)) {
      TB_ERROR("acquire of requester %d waits on a DIE fill", acquire.first);
      continue;
    }
    worst = std::max(worst, latency(h, acquire.first, acquire.second));
  }
  if (worst > 8) TB_ERROR("DEVICE or SYSTEM acquire answered %llu cycles after acceptance, limit 8", (unsigned long long)worst);
  for (auto& acquire : die_acquires)
    if (answered(h, acquire.first, acquire.second)) TB_ERROR("DIE acquire of requester %d answered while a DIE fill was held", acquire.first);
  if (h.cycle - held_from < 380) TB_ERROR("the DIE fill was held only %llu cycles", (unsigned long long)(h.cycle - held_from));
  TB_INFO("%zu acquires passed a DIE fill held %llu cycles, worst DEVICE or SYSTEM latency %llu",
          die_acquires.size() + wide_acquires.size(), (unsigned long long)(h.cycle - held_from), (unsigned long long)worst);
  h.mem->release_line(line);
  for (auto& acquire : die_acquires) result(h, acquire.first, acquire.second);
  result(h, 63, fill);
  h.drain();

  // every entry pinned, misses queued, fence slots full
  std::vector<uint64_t> held;
  std::vector<std::pair<int, int>> reads;
  for (int i = 0; i < kEntries + 20 && !h.stop(); ++i) {
    uint64_t other = line_of(kWbBase) + 300 + uint64_t(i);
    h.model.track_line(other, false);
    h.mem->hold_line(other);
    held.push_back(other);
    int id = i % 32;
    int tag;
    while ((tag = h.alloc_tag(id)) < 0 && !h.stop()) h.tick();
    h.send(make_request(kOpRead, kScopeDie, line_addr(other), ~0ull, id, tag));
    reads.push_back({id, tag});
    while (h.queued() > 4 && !h.stop()) h.tick();
  }
  while (h.queued() > 0 && !h.stop()) h.tick();
  h.run(50);
  if (h.mem->reads_in_flight() != kEntries)
    TB_ERROR("%d reads in flight downstream, the test expects every one of the %d entries taken", h.mem->reads_in_flight(), kEntries);
  die_acquires.clear();
  for (int k = 0; k < 20; ++k) die_acquires.push_back({32 + k, post(h, kOpAcquire, kScopeDie, 0, 0, 32 + k)});
  h.run(40);
  AcquireStream stream(h, 52, 12);
  for (int k = 0; k < 40 && !h.stop(); ++k) {
    stream.offer(k % 5 == 4 ? kScopeSystem : kScopeDevice);
    for (int i = 0; i < 7; ++i) {
      h.tick();
      stream.collect();
    }
  }
  for (int i = 0; i < 20; ++i) {
    h.tick();
    stream.collect();
  }
  if (!stream.idle()) TB_ERROR("%zu DEVICE or SYSTEM acquires still unanswered behind full entries", stream.outstanding());
  for (auto& acquire : die_acquires)
    if (answered(h, acquire.first, acquire.second)) TB_ERROR("DIE acquire of requester %d answered while DIE fills were held", acquire.first);
  TB_INFO("with every entry held and misses queued: %llu acquires, worst latency %llu cycles",
          (unsigned long long)stream.sent(), (unsigned long long)stream.worst());
  for (uint64_t other : held) h.mem->release_line(other);
  for (auto& read : reads) result(h, read.first, read.second);
  for (auto& acquire : die_acquires) result(h, acquire.first, acquire.second);
  while (!stream.idle() && !h.stop()) {
    h.tick();
    stream.collect();
  }
  h.drain();
}

// ACQUIRE AROUND A FILL RETURN
// A fill is held, a remote write is released, and the acquire that must order it is accepted
// from about 7 cycles before to 7 cycles after the last R beat of the fill. A read after the
// acquire must return the remote value. Offsets -2 to +2 must all be reached.
BZM_TEST(acquire_around_fill_return) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  h.mem->config.snapshot = 1.0;
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 60;
  struct Combo {
    int policy, fill, release, acquire, read;
  };
  const Combo combos[] = {{kPolicyWt, kScopeDevice, kScopeDevice, kScopeDevice, kScopeDevice},
                          {kPolicyWt, kScopeSystem, kScopeSystem, kScopeSystem, kScopeSystem},
                          {kPolicyWt, kScopeDevice, kScopeDevice, kScopeSystem, kScopeSystem},
                          {kPolicyWt, kScopeDie, kScopeDevice, kScopeDevice, kScopeDevice},
                          {kPolicyWt, kScopeDie, kScopeDevice, kScopeDie, kScopeDie},
                          {kPolicyStream, kScopeDevice, kScopeDevice, kScopeDevice, kScopeDevice}};
  std::set<int64_t> reached;
  int index = 0;
  for (const Combo& combo : combos) {
    for (int delay = -4; delay <= 10 && !h.stop(); ++delay) {
      uint64_t line = line_of(policy_base(combo.policy)) + 256 + uint64_t(index++);
      h.model.track_line(line, true);
      uint64_t addr = line_addr(line);
      int fill = post(h, kOpRead, combo.fill, addr, ~0ull, 4);
      int id = wait_line_ar(h, line);
      if (id < 0) {
        TB_ERROR("no AR for the fill");
        return;
      }
      h.mem->hold_read_id(id);
      uint8_t remote[kLineBytes];
      remote_line(h, line, combo.release, remote);
      h.run(70);

      int acquire = -1;
      for (int step = 0; acquire < 0 || step <= -delay; ++step) {
        if (step == std::max(0, -delay)) h.mem->release_read_id(id);
        if (step == std::max(0, delay)) acquire = post(h, kOpAcquire, combo.acquire, 0, 0, 0);
        h.tick();
      }
      Response ack = result(h, 0, acquire);
      expect_error(ack, false, "acquire around a fill return");
      result(h, 4, fill);
      int64_t offset = int64_t(h.accept_cycle[Harness::key(0, acquire)]) - int64_t(h.mem->last_rlast_cycle);
      reached.insert(offset);

      char what[112];
      std::snprintf(what, sizeof what, "%s %s read after a %s acquire accepted %lld cycles from the %s fill's last beat",
                    policy_name(combo.policy), scope_name(combo.read), scope_name(combo.acquire), (long long)offset,
                    scope_name(combo.fill));
      for (uint64_t half : {uint64_t(0), uint64_t(64)}) {
        Response rsp = transact(h, kOpRead, combo.read, addr + half, ~0ull, 0);
        expect_error(rsp, false, what);
        if (combo.read >= combo.release) expect_bytes(rsp, ~0ull, remote + half, what);
      }
      h.drain();
    }
  }
  for (int64_t offset = -2; offset <= 2; ++offset)
    if (!reached.count(offset)) TB_ERROR("no acquire was accepted %lld cycles from its fill's last beat", (long long)offset);
  std::string list;
  for (int64_t offset : reached) list += " " + std::to_string(offset);
  TB_INFO("acquire offsets from the last R beat:%s", list.c_str());
}

// EPOCH SCRUBBER
// All-hit traffic at full rate on 256 dirty lines while DEVICE acquires arrive every 3 cycles,
// 65,536 of them, so a scrubber visit falls due 512 times. Every 4,096 acquires a remote line is
// written, acquired and read at DEVICE. Three remote lines filled at DEVICE in consecutive epochs
// before the run are read at DEVICE after it, once the epoch has come back to the middle line's
// fill epoch. Acquires stay within 8 cycles, no hit line is fetched or written back, and the
// scoreboard stays clean.
BZM_TEST(scrub_under_full_rate) {
  standard_setup(h);
  h.request_idle = 0.0;
  h.response_stall = 0.0;
  const int reader = 63;
  Pool pool;
  add_lines(h, pool, kWbBase, 256, 128, false);
  std::vector<uint64_t> remote_lines, wrap_lines;
  for (int i = 0; i < 4; ++i) {
    remote_lines.push_back(line_of(kWtBase) + 140 + uint64_t(i));
    h.model.track_line(remote_lines.back(), true);
  }
  h.model.expect_no_aw = true;
  for (size_t i = 0; i < pool.local.size(); ++i)
    for (int half = 0; half < 2; ++half) {
      int id = int(i % 60);
      int tag;
      while (((tag = h.alloc_tag(id)) < 0 || h.outstanding(id) >= 4) && !h.stop()) h.tick();
      if (h.stop()) return;
      Request req = make_request(kOpWrite, kScopeDie, line_addr(pool.local[i]) + uint64_t(half) * 64, ~0ull, id, tag);
      fill_random(h, req);
      h.send(req);
      while (h.queued() > 8 && !h.stop()) h.tick();
    }
  h.drain();
  for (int k = 0; k < 3; ++k) {
    wrap_lines.push_back(line_of(kWtBase) + 220 + uint64_t(k));
    h.model.track_line(wrap_lines.back(), true);
    transact(h, kOpAcquire, kScopeDevice, 0, 0, reader);
    transact(h, kOpRead, kScopeDevice, line_addr(wrap_lines.back()), ~0ull, reader);
  }
  uint64_t pool_ars = h.mem->ar_count;

  TrafficMix mix;
  mix.read = 50;
  mix.write = 50;
  mix.acquire = 0;
  mix.release = 0;
  mix.bad = 0;
  mix.partial = 0.25;
  mix.max_outstanding = 8;
  mix.requesters = 60;
  mix.scope_max = kScopeDie;
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();
  h.generate = true;

  // the last acquire, after the remote writes, brings the epoch back to the middle line's
  AcquireStream stream(h, 60, 3);
  const uint64_t total = 65536 - 2;
  uint64_t checkpoints = 0, next_checkpoint = 4095, remote_ars = 0;
  uint64_t start = h.cycle, accepted_base = h.accepted;
  while (stream.sent() + checkpoints < total && !h.stop()) {
    if (stream.sent() == next_checkpoint) {
      if (stream.idle()) {
        uint64_t line = remote_lines[size_t(checkpoints % remote_lines.size())];
        uint8_t remote[kLineBytes];
        remote_line(h, line, kScopeDevice, remote);
        h.tick();
        transact(h, kOpAcquire, kScopeDevice, 0, 0, reader);
        uint64_t ars = h.mem->ar_count;
        Response rsp = transact(h, kOpRead, kScopeDevice, line_addr(line) + 64, ~0ull, reader);
        remote_ars += h.mem->ar_count - ars;
        expect_error(rsp, false, "DEVICE read of a remote line under the scrubber");
        expect_bytes(rsp, ~0ull, remote + 64, "DEVICE read of a remote line under the scrubber");
        ++checkpoints;
        next_checkpoint += 4096;
      }
    } else if ((h.cycle - start) % 3 == 0 && stream.outstanding() < 4) {
      stream.offer();
    }
    h.tick();
    stream.collect();
  }
  uint64_t cycles = h.cycle - start;
  double rate = double(h.accepted - accepted_base) / double(cycles);
  h.generate = false;
  while (!stream.idle() && !h.stop()) {
    h.tick();
    stream.collect();
  }
  h.drain();
  if (h.mem->ar_count - pool_ars != remote_ars)
    TB_ERROR("%llu downstream reads of hit lines under the scrubber", (unsigned long long)(h.mem->ar_count - pool_ars - remote_ars));
  TB_INFO("%llu DEVICE acquires in %llu cycles, worst latency %llu, %llu above 8; %.3f requests accepted per cycle",
          (unsigned long long)(stream.sent() + checkpoints), (unsigned long long)cycles,
          (unsigned long long)stream.worst(), (unsigned long long)stream.late(), rate);

  // lines left alone over the wrap
  std::vector<std::array<uint8_t, kLineBytes>> remote(wrap_lines.size());
  for (size_t k = 0; k < wrap_lines.size(); ++k) remote_line(h, wrap_lines[k], kScopeDevice, remote[k].data());
  h.tick();
  transact(h, kOpAcquire, kScopeDevice, 0, 0, reader);
  uint64_t ars = h.mem->ar_count;
  for (uint64_t line : wrap_lines) transact(h, kOpRead, kScopeDie, line_addr(line), kLowSector, 8);
  if (h.mem->ar_count != ars) TB_ERROR("a line left alone during the run was no longer in the cache");
  for (size_t k = 0; k < wrap_lines.size() && !h.stop(); ++k) {
    char what[80];
    std::snprintf(what, sizeof what, "DEVICE read of a line whose fill epoch is the epoch %+d", int(k) - 1);
    Response rsp = transact(h, kOpRead, kScopeDevice, line_addr(wrap_lines[k]), ~0ull, reader);
    expect_error(rsp, false, what);
    expect_bytes(rsp, ~0ull, remote[k].data(), what);
  }
  h.drain();
}

// Five remote lines are filled at DEVICE in five consecutive epochs and left alone while the
// epoch wraps. After 65,533 more acquires, remote writes released at DEVICE and one more
// acquire, the epoch equals the middle line's fill epoch. Every line must then miss for DEVICE
// reads and return the remote value.
BZM_TEST(epoch_wrap_stale) {
  standard_setup(h);
  h.request_idle = 0.0;
  h.response_stall = 0.0;
  const int reader = 40;
  std::vector<uint64_t> lines;
  for (int k = 0; k < 5 && !h.stop(); ++k) {
    lines.push_back(line_of(kWtBase) + 210 + uint64_t(k));
    h.model.track_line(lines.back(), true);
    transact(h, kOpAcquire, kScopeDevice, 0, 0, reader);
    transact(h, kOpRead, kScopeDevice, line_addr(lines.back()), ~0ull, reader);
  }
  uint64_t ars = h.mem->ar_count;
  for (uint64_t line : lines) transact(h, kOpRead, kScopeDie, line_addr(line) + 64, ~0ull, reader);
  transact(h, kOpRead, kScopeDevice, line_addr(lines.back()) + 64, ~0ull, reader);
  if (h.mem->ar_count != ars) TB_ERROR("lines filled at DEVICE missed before any further acquire");

  AcquireStream stream(h, 0, 32);
  const uint64_t wrap = 65536 - 3;
  while (stream.sent() < wrap && !h.stop()) {
    if (h.queued() < 2 && stream.outstanding() < 24) stream.offer();
    h.tick();
    stream.collect();
  }
  while (!stream.idle() && !h.stop()) {
    h.tick();
    stream.collect();
  }
  std::vector<std::array<uint8_t, kLineBytes>> remote(lines.size());
  for (size_t k = 0; k < lines.size(); ++k) remote_line(h, lines[k], kScopeDevice, remote[k].data());
  h.tick();
  transact(h, kOpAcquire, kScopeDevice, 0, 0, reader);
  TB_INFO("%llu DEVICE acquires after the fills, worst latency %llu cycles", (unsigned long long)stream.sent() + 1,
          (unsigned long long)stream.worst());

  ars = h.mem->ar_count;
  for (uint64_t line : lines) transact(h, kOpRead, kScopeDie, line_addr(line), kLowSector, 8);
  if (h.mem->ar_count != ars) TB_ERROR("a line left alone during the wrap was no longer in the cache");
  for (size_t k = 0; k < lines.size() && !h.stop(); ++k) {
    char what[80];
    std::snprintf(what, sizeof what, "DEVICE read of a line whose fill epoch is the epoch %+d", int(k) - 2);
    for (uint64_t half : {uint64_t(0), uint64_t(64)}) {
      Response rsp = transact(h, kOpRead, kScopeDevice, line_addr(lines[k]) + half, ~0ull, reader);
      expect_error(rsp, false, what);
      expect_bytes(rsp, ~0ull, remote[k].data() + half, what);
    }
  }
  h.drain();
}

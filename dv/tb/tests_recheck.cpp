#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kAcquireBound = 8;  // cycles from acceptance to the answer, empty wait
constexpr uint64_t kLeaveBase = 0x000000600000ull;  // region 6, leaves write-back
constexpr uint64_t kSwitchBase = 0x000000A00000ull;  // region 7, write-through until switched

uint64_t sector_mask(int sector) { return sector & 1 ? 0xFFFFFFFF00000000ull : 0x00000000FFFFFFFFull; }

uint64_t set_line(uint64_t base, int set, int tag) { return line_of(base) + uint64_t(set) + uint64_t(tag) * kSets; }

void quick_slave(Harness& h) {
  h.response_stall = 0.0;
  fast_slave(h);
}

// Fixed 40-cycle R latency, the setup of the forwarding tests
void forward_setup(Harness& h) {
  standard_setup(h);
  quick_slave(h);
  h.mem->config.latency_min = 40;
  h.mem->config.latency_max = 40;
}

// AXI events of every line, with their cycles
class AxiWatch {
 public:
  struct Event {
    uint64_t cycle;
    int first;  // first sector
    int beats;
    int resp;
  };

  explicit AxiWatch(Harness& h)
      : h_(h), ars_(h.mem->ar_count), aws_(h.mem->aw_count), bs_(h.mem->b_count), r_(h.mem->r_beats),
        w_(h.mem->w_beats) {
    h.tick_hook = [this](uint64_t cycle) { sample(cycle); };
  }
  ~AxiWatch() { h_.tick_hook = nullptr; }

  std::map<uint64_t, std::vector<Event>> ar, aw, b;
  std::vector<uint64_t> r_beats, w_beats, b_errors;

  size_t count(const std::map<uint64_t, std::vector<Event>>& events, uint64_t line) const {
    auto it = events.find(line);
    return it == events.end() ? 0 : it->second.size();
  }
  uint64_t last_cycle(const std::map<uint64_t, std::vector<Event>>& events, uint64_t line) const {
    auto it = events.find(line);
    return it == events.end() || it->second.empty() ? kNever : it->second.back().cycle;
  }

 private:
  void sample(uint64_t cycle) {
    AxiMem& mem = *h_.mem;
    if (mem.ar_count != ars_)
      ar[line_of(mem.last_ar_addr)].push_back({cycle, int((mem.last_ar_addr >> 5) & 3), mem.last_ar_beats, 0});
    if (mem.aw_count != aws_) aw[line_of(mem.last_aw_addr)].push_back({cycle, int((mem.last_aw_addr >> 5) & 3), 0, 0});
    if (mem.b_count != bs_) {
      b[mem.last_b_line].push_back({mem.last_b_cycle, 0, 0, mem.last_b_resp});
      if (mem.last_b_resp >= kRespSlvErr) b_errors.push_back(mem.last_b_cycle);
    }
    if (mem.r_beats != r_) r_beats.push_back(cycle);
    if (mem.w_beats != w_) w_beats.push_back(cycle);
    ars_ = mem.ar_count;
    aws_ = mem.aw_count;
    bs_ = mem.b_count;
    r_ = mem.r_beats;
    w_ = mem.w_beats;
  }

  Harness& h_;
  uint64_t ars_, aws_, bs_, r_, w_;
};

void tick_to(Harness& h, uint64_t cycle) {
  while (h.cycle < cycle && !h.stop()) h.tick();
}

uint64_t answer_at(Harness& h, int id, int tag) {
  auto it = h.answer_cycle.find(Harness::key(id, tag));
  return it == h.answer_cycle.end() ? kNever : it->second;
}

// Reads 16 new clean lines of `set` (tags from `next_tag` on) with their fills held, so that
// they pin every way and `line` has been evicted once all their ARs are out. The fills are then
// returned. With `aw`, the eviction's AW must follow. Returns the cycle the 16th AR was seen, or
// kNever.
uint64_t evict_line(Harness& h, AxiWatch& watch, uint64_t base, int set, uint64_t line, int& next_tag, int id,
                    bool aw = true) {
  size_t before = watch.count(watch.aw, line);
  std::vector<uint64_t> others;
  std::vector<int> tags;
  for (int k = 0; k < kWays; ++k) {
    uint64_t other = set_line(base, set, next_tag++);
    h.model.track_line(other, false);
    h.mem->hold_line(other);
    others.push_back(other);
    tags.push_back(post(h, kOpRead, kScopeDie, line_addr(other), 0xFFull, id));
  }
  auto all_issued = [&] {
    for (uint64_t other : others)
      if (!watch.count(watch.ar, other)) return false;
    return true;
  };
  bool issued = wait_for(h, all_issued, 2000, "AXI reads of 16 new lines of the set");
  uint64_t cycle = h.cycle;
  for (uint64_t other : others) h.mem->release_line(other);
  for (int tag : tags) expect_error(result(h, id, tag), false, "read of a clean line of the set");
  if (!issued) return kNever;
  if (aw && !wait_for(h, [&] { return watch.count(watch.aw, line) != before; }, 500, "AW of the evicted line"))
    return kNever;
  return cycle;
}

// Writes a whole chunk of `line` and returns the bytes written in `out`.
void write_chunk(Harness& h, uint64_t line, int chunk, uint64_t mask, int id, uint8_t* out, const char* what) {
  uint8_t data[kChunkBytes];
  random_chunk(h, data);
  expect_error(transact(h, kOpWrite, kScopeDie, line_addr(line) + uint64_t(chunk) * 64, mask, id, data), false, what);
  for (int i = 0; i < kChunkBytes; ++i)
    if (mask >> i & 1) out[chunk * 64 + i] = data[i];
}

void check_ar(AxiWatch& watch, uint64_t line, size_t from, int first, int beats, const char* what) {
  size_t seen = watch.count(watch.ar, line) - from;
  if (seen != 1) {
    TB_ERROR("%s: %zu AXI reads of the line, expected 1 of sectors %d to %d", what, seen, first, first + beats - 1);
    return;
  }
  const AxiWatch::Event& ar = watch.ar[line].back();
  if (ar.first != first || ar.beats != beats)
    TB_ERROR("%s: AXI read of sectors %d to %d, expected %d to %d", what, ar.first, ar.first + ar.beats - 1, first,
             first + beats - 1);
}

// Writes sectors 0 and 1 of the write-back `line` over its memory bytes in `expected`, then
// evicts it, with its B held unless `hold_b` is false. False when the eviction was not seen.
bool evict_first_half(Harness& h, AxiWatch& watch, int set, uint64_t line, uint8_t* expected, int& next_tag,
                      const char* what = "write of sectors 0 and 1", bool hold_b = true) {
  h.model.track_line(line, false);
  memory_line(h, line, expected);
  write_chunk(h, line, 0, ~0ull, 1, expected, what);
  if (hold_b) h.mem->hold_write_line(line);
  return evict_line(h, watch, kWbBase, set, line, next_tag, 2) != kNever;
}

}  // namespace

// WRITE TO AN EVICTED LINE BEFORE ITS READ
// Sectors 0 and 1 of a write-back line are dirty and the line is evicted with its B held. A
// write then lands on the absent line before a read of the first half. In the first round it
// covers sector 0 whole, so it allocates a way and no entry; the read's entry then fetches
// sectors 1 to 3 and takes sector 1 from the eviction. In the second round it writes a few bytes
// of sector 1, so its own entry fetches the line, takes sectors 0 and 1 from the eviction and
// merges the bytes. In both rounds the only AXI read of the line covers sectors 2 and 3, the
// write and the read are answered while the B is held, and the read returns the written bytes
// over the evicted ones.
BZM_TEST(forward_write_before_read) {
  forward_setup(h);
  AxiWatch watch(h);
  for (int round = 0; round < 2 && !h.stop(); ++round) {
    const int set = 20 + round;
    uint64_t line = set_line(kWbBase, set, 10);
    uint8_t expected[kLineBytes];
    int next_tag = 11;
    if (!evict_first_half(h, watch, set, line, expected, next_tag)) break;

    size_t ars = watch.count(watch.ar, line);
    uint8_t data[kChunkBytes];
    random_chunk(h, data);
    uint64_t mask = round == 0 ? sector_mask(0) : 0x0000FF0000000000ull;
    int write = post(h, kOpWrite, kScopeDie, line_addr(line), mask, 8, data);
    const char* what = round == 0 ? "whole sector 0" : "bytes of sector 1";
    if (!wait_answered(h, 8, write, 2000)) {
      TB_ERROR("write of %s to the evicted line unanswered 2000 cycles on with the eviction's B held", what);
      h.mem->release_write_line(line);
      break;
    }
    expect_error(h.answers[Harness::key(8, write)], false, "write to the evicted line");
    for (int i = 0; i < kChunkBytes; ++i)
      if (mask >> i & 1) expected[i] = data[i];

    int read = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 12);
    if (!wait_answered(h, 12, read, 2000))
      TB_ERROR("after a write of %s: read of the evicted line unanswered 2000 cycles on with the B held", what);
    else if (!watch.b[line].empty())
      TB_ERROR("after a write of %s: the held B of the eviction was returned", what);
    char label[96];
    std::snprintf(label, sizeof label, "after a write of %s", what);
    check_ar(watch, line, ars, 2, 2, label);
    h.mem->release_write_line(line);
    Response rsp = result(h, 12, read);
    expect_error(rsp, false, label);
    expect_bytes(rsp, ~0ull, expected, label);

    Response upper = transact(h, kOpRead, kScopeDie, line_addr(line) + 64, ~0ull, 12);
    expect_error(upper, false, "read of the second half");
    expect_bytes(upper, ~0ull, expected + 64, "read of the second half");
    if (watch.count(watch.ar, line) - ars != 1) TB_ERROR("%s: the second half was read downstream again", label);
    h.drain();
  }
}

// SECOND EVICTION OF A LINE WHOSE FIRST WAITS FOR ITS B
// Every B takes 3,000 cycles. Sectors 0 and 1 of a line are written and evicted, and a read of
// the first half is served from the eviction. The line is written again and evicted a second
// time while the first write-back still waits for its B. In the first round the second eviction
// holds sector 0 only, so the first one still holds sector 1, which the read's entry fetches.
// That read must wait for the first B, then take sector 0 from the second eviction and read
// sectors 1 to 3 at once, before the second B. In the second round the second eviction holds
// sectors 0 and 1, so the read is served at once from it and reads sectors 2 and 3.
BZM_TEST(forward_second_eviction) {
  forward_setup(h);
  h.mem->config.b_latency = 3000;
  AxiWatch watch(h);
  for (int round = 0; round < 2 && !h.stop(); ++round) {
    const int set = 30 + round;
    uint64_t line = set_line(kWbBase, set, 10);
    uint8_t expected[kLineBytes];
    int next_tag = 11;
    if (!evict_first_half(h, watch, set, line, expected, next_tag, "first write of sectors 0 and 1", false)) break;
    uint64_t first_aw = watch.aw[line].back().cycle;

    size_t ars = watch.count(watch.ar, line);
    Response rsp = transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 4);
    expect_error(rsp, false, "read after the first eviction");
    expect_bytes(rsp, ~0ull, expected, "read after the first eviction");
    if (!watch.b[line].empty()) TB_ERROR("round %d: the first eviction's B came before the read's answer", round);
    check_ar(watch, line, ars, 2, 2, "read after the first eviction");

    uint64_t mask = round == 0 ? sector_mask(0) : ~0ull;
    write_chunk(h, line, 0, mask, 4, expected, "second write");
    uint64_t second_eviction = evict_line(h, watch, kWbBase, set, line, next_tag, 2, false);
    if (second_eviction == kNever) break;

    ars = watch.count(watch.ar, line);
    int read = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 8);
    if (!wait_accepted(h, 8, read, 200)) break;
    if (!watch.b[line].empty()) {
      TB_ERROR("round %d: the first eviction's B came before the read, so the case is not reached", round);
      break;
    }
    wait_answered(h, 8, read, 8000);
    uint64_t answer = answer_at(h, 8, read);
    uint64_t first_b = watch.b[line].size() > 0 ? watch.b[line][0].cycle : kNever;
    uint64_t second_b = watch.b[line].size() > 1 ? watch.b[line][1].cycle : kNever;
    TB_INFO("round %d: first AW @%llu, second eviction by @%llu, Bs @%llu and @%llu, read accepted @%llu answered @%llu",
            round, (unsigned long long)first_aw, (unsigned long long)second_eviction, (unsigned long long)first_b,
            (unsigned long long)second_b, (unsigned long long)h.accept_cycle[Harness::key(8, read)],
            (unsigned long long)answer);
    if (answer == kNever) {
      TB_ERROR("round %d: read after the second eviction unanswered", round);
      break;
    }
    if (second_b <= answer)
      TB_ERROR("round %d: read answered @%llu, not before the second eviction's B @%llu", round,
               (unsigned long long)answer, (unsigned long long)second_b);
    if (round == 0) {
      if (first_b == kNever || answer <= first_b)
        TB_ERROR("round 0: read answered @%llu, before the first eviction's B @%llu, which holds sector 1", (unsigned long long)answer,
                 (unsigned long long)first_b);
      check_ar(watch, line, ars, 1, 3, "read after the second eviction of sector 0");
      if (watch.count(watch.ar, line) > ars && watch.ar[line].back().cycle <= first_b)
        TB_ERROR("round 0: AXI read of sectors 1 to 3 @%llu, before the B @%llu of the write of sector 1",
                 (unsigned long long)watch.ar[line].back().cycle, (unsigned long long)first_b);
    } else {
      if (first_b != kNever && first_b <= answer)
        TB_ERROR("round 1: read answered @%llu, after the first eviction's B @%llu", (unsigned long long)answer,
                 (unsigned long long)first_b);
      check_ar(watch, line, ars, 2, 2, "read after the second eviction of sectors 0 and 1");
    }
    rsp = result(h, 8, read);
    expect_error(rsp, false, "read after the second eviction");
    expect_bytes(rsp, ~0ull, expected, "read after the second eviction");
    h.drain();
    if (watch.count(watch.aw, line) != 2 || watch.aw[line].back().first != 0)
      TB_ERROR("round %d: %zu AXI writes of the line, expected two evictions from sector 0", round,
               watch.count(watch.aw, line));
  }
}

// DROP OF AN EVICTED LINE
// Sectors 0 and 1 of a write-back line are dirty and the line is evicted with its B held. In the
// first round a drop of the first half finds the line absent and writes nothing, and is answered
// only after the eviction's B. A read of the first half from another group follows it and is
// served from the eviction before the B. In the second round a read of the first half is served
// from the eviction with its downstream read held, so the entry stays pending. A drop of the
// first half then waits in the replay queue, and a read of the second half from a third group
// waits behind it. Once the R beats return, the drop invalidates sectors 0 and 1, and a read of
// the first half accepted after that is again served from the eviction, with no AXI read.
BZM_TEST(forward_after_drop) {
  forward_setup(h);
  AxiWatch watch(h);
  for (int round = 0; round < 2 && !h.stop(); ++round) {
    const int set = 50 + round;
    uint64_t line = set_line(kWbBase, set, 10);
    uint8_t expected[kLineBytes];
    int next_tag = 11;
    if (!evict_first_half(h, watch, set, line, expected, next_tag)) break;
    size_t ars = watch.count(watch.ar, line);

    if (round == 0) {
      int drop = post(h, kOpDrop, kScopeDie, line_addr(line), ~0ull, 20);
      h.run(10);
      int read = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 24);
      if (!wait_answered(h, 24, read, 2000))
        TB_ERROR("round 0: read after the drop unanswered 2000 cycles on with the eviction's B held");
      h.run(300);
      if (answered(h, 20, drop)) TB_ERROR("round 0: the drop was answered before the B of the eviction it follows");
      check_ar(watch, line, ars, 2, 2, "read after the drop");
      h.mem->release_write_line(line);
      Response rsp = result(h, 24, read);
      expect_error(rsp, false, "read after the drop");
      expect_bytes(rsp, ~0ull, expected, "read after the drop");
      Response dropped = result(h, 20, drop);
      if (dropped.op != kRspWriteAck) TB_ERROR("round 0: drop answered with op %d", dropped.op);
      expect_error(dropped, false, "drop of the absent line");
    } else {
      h.mem->hold_line(line);
      int first = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 24);
      if (wait_line_ar(h, line, 500) < 0) TB_ERROR("round 1: no AXI read for the read of the evicted line");
      int drop = post(h, kOpDrop, kScopeDie, line_addr(line), ~0ull, 20);
      h.run(10);
      int second = post(h, kOpRead, kScopeDie, line_addr(line) + 64, ~0ull, 28);
      h.run(100);
      if (answered(h, 24, first) || answered(h, 20, drop) || answered(h, 28, second))
        TB_ERROR("round 1: a request of the line was answered while the fill was held");
      uint64_t release = h.cycle;
      h.mem->release_line(line);
      Response rsp = result(h, 24, first);
      expect_error(rsp, false, "read served from the eviction");
      expect_bytes(rsp, ~0ull, expected, "read served from the eviction");
      rsp = result(h, 28, second);
      expect_error(rsp, false, "read of the second half behind the drop");
      expect_bytes(rsp, ~0ull, expected + 64, "read of the second half behind the drop");
      if (answer_at(h, 28, second) <= release)
        TB_ERROR("round 1: the read behind the queued drop was answered before the fill it waits for");
      h.run(20);
      size_t ars_after = watch.count(watch.ar, line);
      int third = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 32);
      if (!wait_answered(h, 32, third, 2000))
        TB_ERROR("round 1: read after the drop unanswered 2000 cycles on with the eviction's B held");
      if (answered(h, 20, drop)) TB_ERROR("round 1: the drop was answered before the B of the eviction");
      if (!watch.b[line].empty()) TB_ERROR("round 1: the held B was returned");
      if (watch.count(watch.ar, line) != ars_after)
        TB_ERROR("round 1: the read of sectors the eviction holds went downstream");
      h.mem->release_write_line(line);
      rsp = result(h, 32, third);
      expect_error(rsp, false, "read of the dropped sectors");
      expect_bytes(rsp, ~0ull, expected, "read of the dropped sectors");
      Response dropped = result(h, 20, drop);
      expect_error(dropped, false, "drop of the forwarded sectors");
    }
    if (watch.count(watch.aw, line) != 1)
      TB_ERROR("round %d: %zu AXI writes of the line, expected the eviction only", round, watch.count(watch.aw, line));
    h.drain();
  }
}

// DROP OF A LINE PRESENT AGAIN AFTER ITS EVICTION
// Sectors 0 and 1 of a write-back line are dirty and the line is evicted with its Bs held. A
// write of sector 0 whole then allocates a way for the line again. In the first round a drop of
// the first half writes sector 0 back behind the eviction. Its write is then the newest of the
// line, and it is no eviction, so a read of the first half from another group is not served from
// the eviction. It waits for both Bs, reads downstream after the drop's B and returns the
// written bytes. In the second round the drop names sector 1 only, which is not valid, so it
// writes nothing, and a read of sector 1 is served from the eviction before its B.
BZM_TEST(forward_behind_drop_write) {
  forward_setup(h);
  AxiWatch watch(h);
  for (int round = 0; round < 2 && !h.stop(); ++round) {
    const int set = 52 + round;
    uint64_t line = set_line(kWbBase, set, 10);
    uint8_t expected[kLineBytes];
    int next_tag = 11;
    if (!evict_first_half(h, watch, set, line, expected, next_tag)) break;
    write_chunk(h, line, 0, sector_mask(0), 1, expected, "write of sector 0 after the eviction");
    size_t ars = watch.count(watch.ar, line);

    const uint64_t drop_mask = round == 0 ? ~0ull : sector_mask(1);
    int drop = post(h, kOpDrop, kScopeDie, line_addr(line), drop_mask, 20);
    h.run(10);
    const uint64_t read_mask = round == 0 ? ~0ull : sector_mask(1);
    int read = post(h, kOpRead, kScopeDie, line_addr(line), read_mask, 24);

    if (round == 0) {
      h.run(2000);
      if (answered(h, 24, read)) TB_ERROR("round 0: read behind the drop's write answered with the Bs held");
      if (answered(h, 20, drop)) TB_ERROR("round 0: drop answered with the Bs held");
      if (watch.count(watch.ar, line) != ars) TB_ERROR("round 0: read behind the drop's write went downstream");
      h.mem->release_write_line(line);
      Response rsp = result(h, 24, read);
      expect_error(rsp, false, "read behind the drop's write");
      expect_bytes(rsp, ~0ull, expected, "read behind the drop's write");
      Response dropped = result(h, 20, drop);
      expect_error(dropped, false, "drop of the dirty sector");
      if (watch.count(watch.b, line) != 2) {
        TB_ERROR("round 0: %zu Bs of the line, expected the eviction's and the drop's", watch.count(watch.b, line));
      } else {
        uint64_t drop_b = watch.b[line][1].cycle;
        if (watch.count(watch.ar, line) != ars + 1 || watch.ar[line].back().cycle <= drop_b)
          TB_ERROR("round 0: expected one AXI read of the line after the drop's B @%llu",
                   (unsigned long long)drop_b);
        if (answer_at(h, 20, drop) <= drop_b) TB_ERROR("round 0: drop answered before its own B");
      }
      if (watch.count(watch.aw, line) != 2 || watch.aw[line].back().first != 0)
        TB_ERROR("round 0: %zu AXI writes of the line, expected the eviction and the drop's write of sector 0",
                 watch.count(watch.aw, line));
    } else {
      if (!wait_answered(h, 24, read, 2000))
        TB_ERROR("round 1: read of sector 1 unanswered 2000 cycles on with the eviction's B held");
      h.run(300);
      if (answered(h, 20, drop)) TB_ERROR("round 1: the drop was answered before the B of the eviction it follows");
      if (!watch.b[line].empty()) TB_ERROR("round 1: the held B was returned");
      if (watch.count(watch.ar, line) > ars && watch.ar[line].back().first < 2)
        TB_ERROR("round 1: AXI read from sector %d, over sectors the eviction holds", watch.ar[line].back().first);
      h.mem->release_write_line(line);
      Response rsp = result(h, 24, read);
      expect_error(rsp, false, "read of sector 1 behind the drop");
      expect_bytes(rsp, read_mask, expected, "read of sector 1 behind the drop");
      Response dropped = result(h, 20, drop);
      expect_error(dropped, false, "drop of the invalid sector");
      if (watch.count(watch.aw, line) != 1)
        TB_ERROR("round 1: %zu AXI writes of the line, expected the eviction only", watch.count(watch.aw, line));
    }
    h.drain();
  }
}

// READS OF AN EVICTED LINE FROM SEVERAL GROUPS
// Sectors 0 and 3 of a write-back line are dirty and the line is evicted with its B held. Six
// DIE reads from six groups follow back to back, asking for dirty bytes only, invalid bytes
// only, or both, in either half. The first allocates an entry that takes sectors 0 and 3 from
// the eviction and reads sectors 1 and 2 downstream, and the others merge into it, so there is
// one AXI read and five merges. A DEVICE read then finds the line stale at its scope, fetches it
// again and takes sectors 0 and 3 from the eviction once more. All are answered before the B.
BZM_TEST(forward_many_groups) {
  forward_setup(h);
  AxiWatch watch(h);
  const int set = 60;
  uint64_t line = set_line(kWbBase, set, 10);
  h.model.track_line(line, false);
  uint8_t expected[kLineBytes];
  memory_line(h, line, expected);
  write_chunk(h, line, 0, sector_mask(0), 1, expected, "write of sector 0");
  write_chunk(h, line, 1, sector_mask(1), 1, expected, "write of sector 3");
  h.mem->hold_write_line(line);
  int next_tag = 11;
  if (evict_line(h, watch, kWbBase, set, line, next_tag, 2) == kNever) return;
  h.apb_write(kRegCntCtrl, 1);

  struct Read {
    int id;
    int chunk;
    uint64_t mask;
    int tag;
  };
  std::vector<Read> reads = {{4, 0, 0x00000000FFFF0000ull, 0},  {8, 0, 0xFFFFFFFF00000000ull, 0},
                             {12, 0, ~0ull, 0},                  {16, 1, ~0ull, 0},
                             {20, 1, 0xFF00000000000000ull, 0}, {24, 1, 0x00000000000000FFull, 0}};
  size_t ars = watch.count(watch.ar, line);
  for (Read& read : reads) read.tag = post(h, kOpRead, kScopeDie, line_addr(line) + uint64_t(read.chunk) * 64, read.mask, read.id);
  for (const Read& read : reads)
    if (!wait_answered(h, read.id, read.tag, 2000)) TB_ERROR("DIE read of group %d unanswered with the B held", read.id / 4);
  check_ar(watch, line, ars, 1, 2, "DIE reads of six groups");
  for (const Read& read : reads) {
    Response rsp = result(h, read.id, read.tag);
    char what[64];
    std::snprintf(what, sizeof what, "DIE read of group %d", read.id / 4);
    expect_error(rsp, false, what);
    expect_bytes(rsp, read.mask, expected + read.chunk * 64, what);
  }
  h.run(4);
  uint32_t merges = h.apb_read(kRegCntMerge);
  uint32_t allocs = h.apb_read(reg_cnt_alloc(1));
  if (merges != 5) TB_ERROR("CNT_MERGE %u after six DIE reads of one line, expected 5", merges);
  if (allocs != 1) TB_ERROR("CNT_ALLOC(1) %u, expected 1 for the first read", allocs);

  ars = watch.count(watch.ar, line);
  int device = post(h, kOpRead, kScopeDevice, line_addr(line), ~0ull, 28);
  if (!wait_answered(h, 28, device, 2000)) TB_ERROR("DEVICE read unanswered with the B held");
  if (!watch.b[line].empty()) TB_ERROR("the held B was returned");
  check_ar(watch, line, ars, 1, 2, "DEVICE read of the line filled at DIE");
  h.mem->release_write_line(line);
  Response rsp = result(h, 28, device);
  expect_error(rsp, false, "DEVICE read");
  expect_bytes(rsp, ~0ull, expected, "DEVICE read");
  h.drain();
}

namespace {

struct Fence {
  int id;
  int tag;
  int op;
  int scope;
};

// Judges every acquire that the port took before `held_until` and returns how many.
int judge_acquires(Harness& h, const std::vector<Fence>& fences, uint64_t held_until, const char* what,
                   uint64_t& worst) {
  int judged = 0;
  for (const Fence& fence : fences) {
    if (fence.op != kOpAcquire) continue;
    int key = Harness::key(fence.id, fence.tag);
    auto accepted = h.accept_cycle.find(key);
    if (accepted == h.accept_cycle.end() || accepted->second >= held_until) continue;
    ++judged;
    if (!answered(h, fence.id, fence.tag)) {
      TB_ERROR("%s: %s acquire of requester %d accepted @%llu unanswered", what, scope_name(fence.scope), fence.id,
               (unsigned long long)accepted->second);
      continue;
    }
    uint64_t delay = counted_delay(h, key);
    worst = std::max(worst, delay);
    if (delay > kAcquireBound)
      TB_ERROR("%s: %s acquire of requester %d with an empty wait answered %llu counted cycles after its acceptance "
               "@%llu, bound %llu",
               what, scope_name(fence.scope), fence.id, (unsigned long long)delay, (unsigned long long)accepted->second,
               (unsigned long long)kAcquireBound);
  }
  return judged;
}

}  // namespace

// ACQUIRES BACK TO BACK BEHIND A MIXED REPLAY QUEUE
// The default policy becomes write-through before any write, so no clean walk runs, and memory
// holds every B. Sixteen writes take the write buffer, and four of their requesters release,
// taking fence slots. Then 27 to 30 requests wait in the replay queue: writes and drops that
// need a write buffer entry, and DIE reads of lines whose writes wait there. A release of a
// requester with a held write follows and waits in the port stage once the 29 places are
// taken. Then eight acquires of mixed scopes and releases of requesters with nothing
// outstanding are offered back to back. No read has allocated an entry, so every acquire has an
// empty wait and must be answered within 8 counted cycles of its acceptance while the Bs are
// held.
BZM_TEST(acquire_mixed_queue) {
  h.reset_slice();
  h.apb_write(kRegCtrl, uint32_t(kPolicyWt) << 4);
  h.apb_write(kRegCntCtrl, 1);
  quick_slave(h);
  h.request_idle = 0.0;
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 20;
  watch_fence_answers(h);
  const uint64_t base = line_of(0x000000800000ull);
  uint64_t next_line = base;
  uint64_t worst = 0;
  int judged = 0;

  for (int queued = 27; queued <= 30 && !h.stop(); ++queued) {
    uint64_t reads = h.mem->ar_count;
    std::vector<uint64_t> held;
    std::vector<std::pair<int, int>> requests;
    auto write = [&](int id) {
      uint64_t line = next_line++;
      held.push_back(line);
      requests.push_back({id, post_held_write(h, line, kScopeDie, id)});
      return line;
    };
    std::vector<uint64_t> holders;
    for (int k = 0; k < kWriteBuffers; ++k) holders.push_back(write(k));
    for (int k = 0; k < 4; ++k) requests.push_back({k, post(h, kOpRelease, kScopeDevice, 0, 0, k)});

    // queued: writes, drops and reads behind queued writes
    for (int k = 0; k < queued; ++k) {
      int id = 16 + k % 24;
      switch (k % 3) {
        case 0: write(id); break;
        case 1: {
          uint64_t line = next_line++;
          h.model.track_line(line, false);
          requests.push_back({id, post(h, kOpDrop, kScopeDie, line_addr(line), ~0ull, id)});
          break;
        }
        default: {
          uint64_t line = held.back();
          requests.push_back({id, post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, id)});
          break;
        }
      }
    }
    requests.push_back({5, post(h, kOpRelease, kScopeSystem, 0, 0, 5)});

    std::vector<Fence> fences;
    static const int kScopes[] = {kScopeDevice, kScopeSystem, kScopeDie};
    for (int k = 0; k < 8; ++k) {
      int scope = kScopes[k % 3];
      fences.push_back({56 + k, post(h, kOpAcquire, scope, 0, 0, 56 + k), kOpAcquire, scope});
      if (k % 2) fences.push_back({40 + k, post(h, kOpRelease, scope, 0, 0, 40 + k), kOpRelease, scope});
    }
    h.run(300);
    uint64_t held_until = h.cycle;
    if (h.mem->ar_count != reads) TB_ERROR("%d queued: an AXI read was issued while the Bs were held", queued);
    char what[64];
    std::snprintf(what, sizeof what, "%d requests queued", queued);
    int count = judge_acquires(h, fences, held_until, what, worst);
    TB_INFO("%s: %d of 8 acquires accepted while the Bs were held", what, count);
    judged += count;

    for (uint64_t line : held) h.mem->release_write_line(line);
    for (auto& request : requests) h.wait_response(request.first, request.second, nullptr, 20000);
    for (const Fence& fence : fences) h.wait_response(fence.id, fence.tag, nullptr, 20000);
    h.drain();
  }
  TB_INFO("%d acquires judged, worst %llu counted cycles", judged, (unsigned long long)worst);
  if (judged < 12) TB_ERROR("only %d acquires were accepted while the Bs were held", judged);
}

// ACQUIRES BACK TO BACK WITH NOTHING PENDING
// With no request outstanding, 48 acquires of DIE, DEVICE and SYSTEM scope from 48 requesters are
// offered one per cycle, three times the fences the slice keeps in flight, and then again with a
// release of a requester with nothing outstanding between every two. Every acquire has an empty
// wait and must be answered within 8 counted cycles of its acceptance.
BZM_TEST(acquire_burst_empty_wait) {
  standard_setup(h);
  quick_slave(h);
  h.request_idle = 0.0;
  watch_fence_answers(h);
  static const int kScopes[] = {kScopeDie, kScopeDevice, kScopeSystem};
  uint64_t worst = 0;
  int judged = 0;
  for (int round = 0; round < 2 && !h.stop(); ++round) {
    std::vector<Fence> fences;
    for (int k = 0; k < 48; ++k) {
      int scope = kScopes[(k + round) % 3];
      int id = 16 + k;
      fences.push_back({id, post(h, kOpAcquire, scope, 0, 0, id), kOpAcquire, scope});
      if (round == 1 && k % 2) fences.push_back({k / 2, post(h, kOpRelease, scope, 0, 0, k / 2), kOpRelease, scope});
    }
    for (const Fence& fence : fences) h.wait_response(fence.id, fence.tag, nullptr, 2000);
    char what[32];
    std::snprintf(what, sizeof what, "burst %d", round);
    judged += judge_acquires(h, fences, kNever, what, worst);
    h.drain();
  }
  TB_INFO("%d acquires judged, worst %llu counted cycles", judged, (unsigned long long)worst);
  if (judged != 96) TB_ERROR("%d of 96 acquires judged", judged);
  if (h.mem->ar_count) TB_ERROR("AXI reads issued for fences only");
}

// FENCE BURSTS IN A CLEAN WALK WITH THE WRITE BUFFER BUSY
// Region 6 holds 1024 dirty lines, four in every set, and leaves write-back, so a clean walk
// runs. In each round 16 write-through writes with their Bs held take every write buffer entry,
// so the walk's write-backs find none and S0 takes only acquires and releases. Six acquires of
// DIE, DEVICE and SYSTEM scope and releases, of requesters with nothing outstanding and of
// requesters whose writes are held, follow back to back. Every write is full-sector, so no AXI
// read is issued and every acquire must be answered within 8 counted cycles of its acceptance.
BZM_TEST(acquire_walk_fence_burst) {
  acquire_bound_setup(h);

  h.program_region(6, kLeaveBase, kLeaveBase + kRegionSpan - 1, kPolicyWb);
  for (int i = 0; i < 1024 && !h.stop(); ++i) {
    uint64_t line = line_of(kLeaveBase) + uint64_t(i);
    h.model.track_line(line, false);
    post(h, kOpWrite, kScopeDie, line_addr(line) + uint64_t(i & 1) * kChunkBytes, ~0ull, 4 * (i % 12));
  }
  h.drain();
  uint64_t reads = h.mem->ar_count;
  h.program_region(6, kLeaveBase, kLeaveBase + kRegionSpan - 1, kPolicyWt);
  if (!(h.apb_read(kRegCtrl) & kCtrlCleanBusy)) TB_ERROR("CLEAN_BUSY clear right after the region left write-back");

  uint64_t worst = 0, next_line = line_of(kWtBase) + 7000;
  int judged = 0, rounds = 0;
  static const int kScopes[] = {kScopeDie, kScopeDevice, kScopeSystem};
  for (int round = 0; round < 12 && !h.stop(); ++round) {
    if (!(h.apb_read(kRegCtrl) & kCtrlCleanBusy)) break;
    std::vector<uint64_t> held;
    std::vector<std::pair<int, int>> requests;
    for (int k = 0; k < kWriteBuffers; ++k) {
      held.push_back(next_line);
      requests.push_back({k, post_held_write(h, next_line++, kScopeDie, k)});
    }
    h.run(40);
    std::vector<Fence> fences;
    for (int k = 0; k < 6; ++k) {
      int scope = kScopes[(k + round) % 3];
      fences.push_back({56 + k, post(h, kOpAcquire, scope, 0, 0, 56 + k), kOpAcquire, scope});
      int releaser = k % 2 ? 40 + k : k;  // odd: nothing outstanding, even: a write held
      fences.push_back({releaser, post(h, kOpRelease, scope, 0, 0, releaser), kOpRelease, scope});
    }
    h.run(200);
    uint64_t held_until = h.cycle;
    char what[64];
    std::snprintf(what, sizeof what, "walk round %d", round);
    int count = judge_acquires(h, fences, held_until, what, worst);
    judged += count;
    ++rounds;
    for (uint64_t line : held) {
      h.mem->release_write_line(line);
      h.run(10);
    }
    for (auto& request : requests) h.wait_response(request.first, request.second, nullptr, 20000);
    for (const Fence& fence : fences) h.wait_response(fence.id, fence.tag, nullptr, 20000);
  }
  TB_INFO("%d rounds in the walk, %d acquires judged, worst %llu counted cycles", rounds, judged,
          (unsigned long long)worst);
  if (judged < 24) TB_ERROR("only %d acquires were accepted with the write buffer busy in the walk", judged);
  if (!wait_walk_end(h, 80000, 50)) TB_ERROR("CLEAN_BUSY still set 80000 cycles after the last round");
  h.drain();
  if (h.mem->ar_count != reads) TB_ERROR("AXI reads issued for full-sector writes only");
}

namespace {

// Events of the cycles in `events` from `access` up to `setup` - 2.
uint64_t counted(const std::vector<uint64_t>& events, uint64_t access, uint64_t setup) {
  uint64_t n = 0;
  for (uint64_t cycle : events) n += cycle >= access && cycle + 2 <= setup;
  return n;
}

// CNT_CTRL clear whose setup phase is now, returning its access phase.
uint64_t clear_counters(Harness& h) {
  uint64_t access = h.cycle + 1;
  h.apb_write(kRegCntCtrl, 1);
  return access;
}

void check_register(Harness& h, uint32_t addr, const char* name, uint64_t expected, const char* when) {
  uint64_t setup = h.cycle;
  uint32_t value = h.apb_read(addr);
  if (value != uint32_t(expected))
    TB_ERROR("%s read with setup @%llu (%s): %u, expected %llu", name, (unsigned long long)setup, when, value,
             (unsigned long long)expected);
}

// Reads a byte counter's LO and HI halves with setup one and two cycles after a clear at `access`
void check_bytes_after_clear(Harness& h, const std::vector<uint64_t>& beats, uint64_t access, uint32_t lo,
                             const char* lo_name, uint32_t hi, const char* hi_name) {
  char when[128];
  for (uint64_t step = 0; step < 2; ++step) {
    std::snprintf(when, sizeof when, "clear with access @%llu, setup +%llu", (unsigned long long)access,
                  (unsigned long long)(h.cycle - access));
    check_register(h, lo, lo_name, 32 * counted(beats, access, h.cycle), when);
    check_register(h, hi, hi_name, 0, when);
  }
}

// Whether the beats within 8 cycles of `access` fall on both sides of it
bool beats_split(const std::vector<uint64_t>& beats, uint64_t access) {
  uint64_t before = 0, after = 0;
  for (uint64_t cycle : beats) {
    if (cycle + 8 < access || cycle > access + 8) continue;
    (cycle < access ? before : after)++;
  }
  return before && after;
}

}  // namespace

// COUNTER CLEARS AT THE EDGE OF AN EVENT
// A CNT_CTRL clear drops every event before its access phase and counts the events from that
// cycle on. A four-beat fill, a two-beat write-through write and an acquire waiting on a held
// fill are each cleared with the access phase swept across the events, and CNT_RD_BYTES_LO and
// _HI, CNT_WR_BYTES_LO and _HI and CNT_ACQ_STALL are read with their setup phase one and two
// cycles later and once the events are over. The sweep must place an access phase between two
// beats of one burst and in the cycle of an acquire's answer.
BZM_TEST(counter_clear_edges) {
  fixed_memory_setup(h, 30);
  AxiWatch watch(h);
  char when[128];
  uint64_t next_index = 700;
  int split_r = 0, split_w = 0, at_answer = 0;

  // R beats
  for (int offset = 26; offset <= 36 && !h.stop(); ++offset) {
    uint64_t line = line_of(kWbBase) + next_index++;
    h.model.track_line(line, false);
    int tag = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 5);
    if (wait_line_ar(h, line, 500) < 0) {
      TB_ERROR("no AR for the read");
      return;
    }
    tick_to(h, h.mem->last_ar_cycle + uint64_t(offset));
    uint64_t access = clear_counters(h);
    check_bytes_after_clear(h, watch.r_beats, access, kRegCntRdBytesLo, "CNT_RD_BYTES_LO", kRegCntRdBytesHi, "CNT_RD_BYTES_HI");
    result(h, 5, tag);
    h.run(4);
    std::snprintf(when, sizeof when, "after the fill, clear with access @%llu", (unsigned long long)access);
    check_register(h, kRegCntRdBytesLo, "CNT_RD_BYTES_LO", 32 * counted(watch.r_beats, access, h.cycle), when);
    split_r += beats_split(watch.r_beats, access);
    h.drain();
  }

  // W beats
  for (int offset = 0; offset <= 24 && !h.stop(); ++offset) {
    uint64_t line = line_of(kWtBase) + next_index++;
    h.model.track_line(line, false);
    int tag = post(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 6);
    h.run(uint64_t(offset));
    uint64_t access = clear_counters(h);
    check_bytes_after_clear(h, watch.w_beats, access, kRegCntWrBytesLo, "CNT_WR_BYTES_LO", kRegCntWrBytesHi, "CNT_WR_BYTES_HI");
    result(h, 6, tag);
    h.drain();
    std::snprintf(when, sizeof when, "after the write, clear with access @%llu", (unsigned long long)access);
    check_register(h, kRegCntWrBytesLo, "CNT_WR_BYTES_LO", 32 * counted(watch.w_beats, access, h.cycle), when);
    split_w += beats_split(watch.w_beats, access);
  }

  // acquire stall: the first round finds how many cycles after the release the answer comes
  int64_t answer_lag = -1;
  for (int round = 0; round < 6 && !h.stop(); ++round) {
    uint64_t line = line_of(kWbBase) + next_index++;
    int read = 0, acquire = 0;
    if (!acquire_behind_held_fill(h, line, read, acquire)) return;
    uint64_t accept = h.accept_cycle[Harness::key(13, acquire)];
    h.run(10);
    uint64_t access = kNever;
    uint64_t release = h.cycle;
    h.mem->release_line(line);
    if (answer_lag >= 0 && round < 4) {
      // access phase from two cycles before the answer to one after
      tick_to(h, release + uint64_t(answer_lag) - 3 + uint64_t(round));
      access = clear_counters(h);
    } else if (round >= 4) {
      access = clear_counters(h);
    }
    if (!wait_answered(h, 13, acquire, 1000)) {
      TB_ERROR("acquire unanswered 1000 cycles after its fill was released");
      return;
    }
    uint64_t answer = h.answer_cycle[Harness::key(13, acquire)];
    if (answer_lag < 0) answer_lag = int64_t(answer - release);
    if (access == kNever) {
      result(h, 9, read);
      h.drain();
      continue;
    }
    at_answer += access == answer;
    h.run(2);
    uint64_t setup = h.cycle;
    uint64_t first = std::max(accept + 1, access), last = std::min(answer, setup - 2);
    std::snprintf(when, sizeof when, "acquire accepted @%llu answered @%llu, clear with access @%llu",
                  (unsigned long long)accept, (unsigned long long)answer, (unsigned long long)access);
    check_register(h, kRegCntAcqStall, "CNT_ACQ_STALL", last >= first ? last - first + 1 : 0, when);
    result(h, 9, read);
    h.drain();
  }
  TB_INFO("clears between beats: %d of R bursts, %d of W bursts; %d in the cycle of an acquire's answer", split_r,
          split_w, at_answer);
  if (!split_r) TB_ERROR("no clear fell between two R beats of one burst");
  if (!split_w) TB_ERROR("no clear fell between two W beats of one burst");
  if (!at_answer) TB_ERROR("no clear fell in the cycle of an acquire's answer");
}

namespace {

// A write-through write to `line` whose B memory holds and fails with `resp`.
void failing_write(Harness& h, uint64_t line, int resp, int id) {
  h.model.track_line(line, false);
  h.mem->force_write_error(line, resp);
  h.mem->hold_write_line(line);
  expect_error(transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, id), false, "write-through write");
  h.run(40);
}

uint64_t wait_b_error(Harness& h, AxiWatch& watch, size_t seen, uint64_t limit) {
  for (uint64_t start = h.cycle; watch.b_errors.size() == seen; h.tick())
    if (h.stop() || h.cycle - start > limit) {
      TB_ERROR("no B error within %llu cycles", (unsigned long long)limit);
      return kNever;
    }
  return watch.b_errors.back();
}

}  // namespace

// WRITE ERRORS IN THE REGISTERS
// CNT_WR_ERR takes the B errors of an eviction's write-back and of a drop's own write one cycle
// after the B, so a read with setup two cycles after it includes the error and one with setup in
// the next cycle does not. A write of 1 to ERR_STATUS.WR_ERR is swept across a failing B: a B
// from the cycle before the access phase on leaves WR_ERR set, and one from two cycles before
// it is cleared. A FWT_CTRL clear returns the old count to a read set up in the cycle after its
// access phase and zero from two cycles after it, and read misses of a cleared line accepted
// from the access phase on go downstream.
BZM_TEST(write_error_registers) {
  fixed_memory_setup(h, 20);
  AxiWatch watch(h);
  char when[128];
  uint64_t errors = 0;

  // eviction and drop write-backs
  int next_tag = 11;
  for (int round = 0; round < 4 && !h.stop(); ++round) {
    const int set = 90 + round;
    uint64_t line = set_line(kWbBase, set, 10);
    h.model.track_line(line, false);
    uint8_t written[kLineBytes];
    write_chunk(h, line, 0, ~0ull, 1, written, "write of sectors 0 and 1");
    h.mem->force_write_error(line, kRespSlvErr);
    h.mem->hold_write_line(line);
    bool drop = round >= 2;
    int drop_tag = -1;
    if (drop) {
      drop_tag = post(h, kOpDrop, kScopeDie, line_addr(line), ~0ull, 20);
      for (uint64_t start = h.cycle; watch.count(watch.aw, line) == 0 && h.cycle - start < 500 && !h.stop();) h.tick();
    } else {
      next_tag = 11;
      evict_line(h, watch, kWbBase, set, line, next_tag, 2);
    }
    if (watch.count(watch.aw, line) == 0) {
      TB_ERROR("round %d: no write-back of the line", round);
      return;
    }
    h.run(30);
    size_t seen = watch.b_errors.size();
    h.mem->release_write_line(line);
    uint64_t t = wait_b_error(h, watch, seen, 200);
    if (t == kNever) return;
    ++errors;
    uint64_t offset = 1 + uint64_t(round & 1);
    tick_to(h, t + offset);
    std::snprintf(when, sizeof when, "%s B error @%llu, setup at t+%llu", drop ? "drop" : "eviction",
                  (unsigned long long)t, (unsigned long long)offset);
    check_register(h, kRegCntWrErr, "CNT_WR_ERR", offset == 1 ? errors - 1 : errors, when);
    if (drop) expect_error(result(h, 20, drop_tag), true, "drop whose own write failed");
    h.drain();
    h.apb_write(kRegFwtCtrl, 1);
  }

  // ERR_STATUS.WR_ERR against a clear
  int kept_edge = 0, cleared_edge = 0;
  uint64_t next_line = line_of(kWtBase) + 800;
  for (int delay = 0; delay <= 5 && !h.stop(); ++delay) {
    h.apb_write(kRegErrStatus, kErrWr);
    if (h.apb_read(kRegErrStatus) & kErrWr) TB_ERROR("WR_ERR still set after a clear with no B error near");
    failing_write(h, next_line++, kRespSlvErr, 4);
    size_t seen = watch.b_errors.size();
    h.mem->release_write_line(next_line - 1);
    h.run(uint64_t(delay));
    uint64_t access = h.cycle + 1;
    h.apb_write(kRegErrStatus, kErrWr);
    uint64_t t = wait_b_error(h, watch, seen, 200);
    if (t == kNever) return;
    h.run(2);
    bool set = h.apb_read(kRegErrStatus) & kErrWr;
    bool expected = t + 1 >= access;
    kept_edge += t + 1 == access;
    cleared_edge += t + 2 == access;
    if (set != expected)
      TB_ERROR("WR_ERR %s after a clear with access @%llu and a B error @%llu, expected %s", set ? "set" : "clear",
               (unsigned long long)access, (unsigned long long)t, expected ? "set" : "clear");
  }
  if (!kept_edge || !cleared_edge)
    TB_ERROR("the WR_ERR sweep missed an edge: B in the cycle before the access phase %d times, two before %d times",
             kept_edge, cleared_edge);
  h.drain();

  // FWT_CTRL clear
  int early = 0, late = 0;
  for (int delay = 0; delay <= 5 && !h.stop(); ++delay) {
    h.apb_write(kRegFwtCtrl, 1);
    h.run(2);
    uint64_t lines[2];
    for (int k = 0; k < 2; ++k) {
      lines[k] = next_line++;
      failing_write(h, lines[k], kRespDecErr, 4);
      size_t seen = watch.b_errors.size();
      h.mem->release_write_line(lines[k]);
      if (wait_b_error(h, watch, seen, 200) == kNever) return;
    }
    h.run(4);
    check_register(h, kRegFwtCtrl, "FWT_CTRL", 2, "two lines entered");

    size_t ars = watch.count(watch.ar, lines[0]);
    int read = post(h, kOpRead, kScopeDie, line_addr(lines[0]), ~0ull, 8);
    h.run(uint64_t(delay));
    uint64_t access = h.cycle + 1;
    h.apb_write(kRegFwtCtrl, 1);
    if (delay & 1) h.tick();
    std::snprintf(when, sizeof when, "clear with access @%llu, setup +%llu", (unsigned long long)access,
                  (unsigned long long)(h.cycle - access));
    check_register(h, kRegFwtCtrl, "FWT_CTRL", h.cycle == access + 1 ? 2 : 0, when);
    check_register(h, kRegFwtCtrl, "FWT_CTRL", 0, "later read");

    if (!wait_accepted(h, 8, read, 200)) {
      TB_ERROR("read of the failed line not accepted");
      return;
    }
    uint64_t accepted = h.accept_cycle[Harness::key(8, read)];
    Response rsp = result(h, 8, read);
    bool downstream = watch.count(watch.ar, lines[0]) != ars;
    early += accepted + 1 == access;
    late += accepted == access;
    std::snprintf(when, sizeof when, "read miss accepted @%llu, clear with access @%llu", (unsigned long long)accepted,
                  (unsigned long long)access);
    if (rsp.error == downstream)
      TB_ERROR("%s: answered %s%s", when, rsp.error ? "with error" : "OKAY",
               downstream ? " after an AXI read" : " without an AXI read");
    if (accepted >= access && rsp.error)
      TB_ERROR("%s: answered with error from the cleared table, expected a downstream read", when);
    h.drain();
  }
  TB_INFO("FWT_CTRL sweep: read accepted in the cycle before the access phase %d times, in it %d times", early, late);
  if (!late) TB_ERROR("no read miss of a cleared line was accepted in the access phase of the clear");
}

namespace {

constexpr uint64_t kPartialMask = 0x021150a1410fc021ull;

// A DIE read of `line` whose fill fails, so every sector is poisoned.
void poison_line(Harness& h, uint64_t line, int id) {
  h.model.track_line(line, false);
  h.mem->force_read_error(line, kRespSlvErr);
  expect_error(transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, id), true, "read whose fill has SLVERR");
}


}  // namespace

// WRITES INTO POISONED SECTORS BEHIND A QUEUED DROP
// Every sector of a write-back line is poisoned by a failed fill, and a drop of its first half
// waits in the replay queue for a write buffer entry. Writes of other groups follow it 20 cycles
// apart and wait behind it. In the first round a write of the second half covers sector 2 whole
// and sector 3 in part, so it is answered with error, writes no byte in either sector and
// leaves both poisoned, and a partial write of the first half then finds the sectors the drop
// emptied and fetches them. In the second round a full-mask write of the second half clears the
// poison and a partial write of it from another group lands on that data.
BZM_TEST(poison_behind_drop_cover) {
  standard_setup(h);
  quick_slave(h);
  AxiWatch watch(h);
  for (int round = 0; round < 2 && !h.stop(); ++round) {
    uint64_t line = line_of(kWbBase) + 340 + uint64_t(round);
    uint8_t expected[kLineBytes];
    memory_line(h, line, expected);
    poison_line(h, line, 0);
    std::vector<uint64_t> held = fill_write_buffer(h, line_of(kWtBase) + 620 + uint64_t(round) * 16);

    int drop = post(h, kOpDrop, kScopeDie, line_addr(line), ~0ull, 40);
    h.run(20);
    uint8_t first[kChunkBytes], second[kChunkBytes];
    random_chunk(h, first);
    random_chunk(h, second);
    uint64_t first_mask = round == 0 ? 0x000000FFFFFFFFFFull : ~0ull;
    int first_write = post(h, kOpWrite, kScopeSystem, line_addr(line) + 64, first_mask, 48, first);
    h.run(20);
    uint64_t second_mask = round == 0 ? 0x00000000000007F8ull : kPartialMask;
    uint64_t second_addr = line_addr(line) + (round == 0 ? 0 : 64);
    int second_write = post(h, kOpWrite, round == 0 ? kScopeDie : kScopeDevice, second_addr, second_mask, 52, second);
    h.run(20);
    if (answered(h, 40, drop) || answered(h, 48, first_write) || answered(h, 52, second_write))
      TB_ERROR("round %d: a request of the line was answered while the drop waited for a write buffer entry", round);
    for (uint64_t w : held) h.mem->release_write_line(w);

    Response dropped = result(h, 40, drop);
    if (dropped.op != kRspWriteAck) TB_ERROR("round %d: drop answered with op %d", round, dropped.op);
    expect_error(dropped, false, "drop of the poisoned first half");
    Response rsp = result(h, 48, first_write);
    expect_error(rsp, round == 0, round == 0 ? "write covering sector 3 in part" : "full-mask write of the second half");
    expect_error(result(h, 52, second_write), false, round == 0 ? "partial write of the dropped half" : "partial write after the poison was cleared");

    if (round == 0) {
      for (int i = 0; i < kChunkBytes; ++i)
        if (second_mask >> i & 1) expected[i] = second[i];
      Response low = transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 56);
      expect_error(low, false, "read of the first half");
      expect_bytes(low, ~0ull, expected, "read of the first half");
      expect_error(transact(h, kOpRead, kScopeDie, line_addr(line) + 64, sector_mask(0), 56), true,
                   "read of sector 2 after the refused write");
      expect_error(transact(h, kOpRead, kScopeDie, line_addr(line) + 64, sector_mask(1), 56), true,
                   "read of sector 3 after the refused write");
    } else {
      for (int i = 0; i < kChunkBytes; ++i) expected[64 + i] = second_mask >> i & 1 ? second[i] : first[i];
      Response high = transact(h, kOpRead, kScopeDie, line_addr(line) + 64, ~0ull, 56);
      expect_error(high, false, "read of the rewritten second half");
      expect_bytes(high, ~0ull, expected + 64, "read of the rewritten second half");
      Response low = transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 56);
      expect_error(low, false, "read of the dropped first half");
      expect_bytes(low, ~0ull, expected, "read of the dropped first half");
    }
    if (watch.count(watch.aw, line)) TB_ERROR("round %d: AXI write of the line, which holds no dirty sector at the drop", round);
    h.drain();
  }
}

// POISONED WRITE BEHIND A QUEUED WRITE OF ANOTHER GROUP
// Region 7 is write-through when programmed, before any write, and every sector of one of its
// lines is poisoned by a failed fill. With every write buffer entry busy, a full-mask
// write-through write of the first half from one group waits in the replay queue. The region
// then becomes write-back, which starts no walk. A SYSTEM write of the second half from a second
// group with a partial mask, and a partial write of the first half from a third group, follow
// and are ordered after the queued write. The full write clears the poison of sectors 0 and 1
// and is written downstream; the write of the second half covers poisoned sectors in part and is
// answered with error and no effect; the partial write of the first half lands on the full one.
BZM_TEST(poison_behind_queued_write) {
  standard_setup(h);
  quick_slave(h);
  h.program_region(7, kSwitchBase, kSwitchBase + kRegionSpan - 1, kPolicyWt);
  AxiWatch watch(h);
  uint64_t line = line_of(kSwitchBase) + 77;
  uint8_t before[kLineBytes];
  memory_line(h, line, before);
  poison_line(h, line, 0);
  std::vector<uint64_t> held = fill_write_buffer(h, line_of(kWtBase) + 660);

  uint8_t full[kChunkBytes], partial[kChunkBytes], low[kChunkBytes];
  random_chunk(h, full);
  random_chunk(h, partial);
  random_chunk(h, low);
  int queued = post(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 40, full);
  h.run(20);
  h.program_region(7, kSwitchBase, kSwitchBase + kRegionSpan - 1, kPolicyWb);
  if (h.apb_read(kRegCtrl) & kCtrlCleanBusy) TB_ERROR("a change to write-back started a clean walk");
  int high = post(h, kOpWrite, kScopeSystem, line_addr(line) + 64, kPartialMask, 48, partial);
  h.run(20);
  const uint64_t low_mask = 0x0000000000FF00F0ull;
  int after = post(h, kOpWrite, kScopeDie, line_addr(line), low_mask, 52, low);
  h.run(20);
  if (answered(h, 40, queued) || answered(h, 48, high) || answered(h, 52, after))
    TB_ERROR("a write of the line was answered while the write-through write waited for a write buffer entry");
  for (uint64_t w : held) h.mem->release_write_line(w);

  expect_error(result(h, 40, queued), false, "full-mask write-through write over poisoned sectors");
  expect_error(result(h, 48, high), true, "write-back write covering poisoned sectors in part");
  expect_error(result(h, 52, after), false, "partial write-back write after the full write");
  h.drain();

  uint8_t expected[kChunkBytes];
  for (int i = 0; i < kChunkBytes; ++i) expected[i] = low_mask >> i & 1 ? low[i] : full[i];
  Response rsp = transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 56);
  expect_error(rsp, false, "read of the first half");
  expect_bytes(rsp, ~0ull, expected, "read of the first half");
  expect_error(transact(h, kOpRead, kScopeDie, line_addr(line) + 64, ~0ull, 56), true,
               "read of the second half after the refused write");
  uint8_t memory[kLineBytes];
  memory_line(h, line, memory);
  if (std::memcmp(memory, full, kChunkBytes)) TB_ERROR("memory of the first half does not hold the write-through write");
  if (std::memcmp(memory + 64, before + 64, kChunkBytes)) TB_ERROR("memory of the second half changed");
  if (watch.count(watch.aw, line) != 1)
    TB_ERROR("%zu AXI writes of the line, expected the write-through write only", watch.count(watch.aw, line));
}

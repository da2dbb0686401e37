#include <algorithm>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kLeavingBase = 0x000000600000ull;  // region 6, leaves write-back
constexpr int kLeavingWays = 12;  // dirty lines of the leaving region in each set
constexpr int kPoolWays = 24;  // write-back lines of region 0 per set for the traffic
constexpr uint64_t kWalkBound = 32768;  // counted cycles from the end of the drain
constexpr int kWriteLatency = 40;  // last W to B, and AR to first R

bool clean_busy(Harness& h) { return (h.apb_read(kRegCtrl) & kCtrlCleanBusy) != 0; }

uint64_t pool_line(int set, int k) { return line_of(kWbBase) + uint64_t(set) + uint64_t(k) * kSets; }
uint64_t leaving_line(int set, int k) { return line_of(kLeavingBase) + uint64_t(set) + uint64_t(k) * kSets; }

// Misses to the set the walk is working on. The walk's write-backs come in set order, and the
// traffic never touches a set beyond the newest one written back, so the newest set of a
// write-back of the leaving region is where the walk is.
class WalkChaser {
 public:
  explicit WalkChaser(Harness& h) : h_(h) {}

  int set = 0;
  int sets_reached = 1;
  uint64_t misses = 0;
  std::vector<int> per_set = std::vector<int>(kSets, 0);

  void sample() {
    if (h_.mem->aw_count == seen_aw_) return;
    seen_aw_ = h_.mem->aw_count;
    uint64_t line = line_of(h_.mem->last_aw_addr);
    if (line < line_of(kLeavingBase) || line >= line_of(kLeavingBase + kRegionSpan)) return;
    int aw_set = int(line & (kSets - 1));
    if (aw_set > set) {
      set = aw_set;
      ++sets_reached;
    }
  }

  bool next(Request& req) {
    int id = h_.rng.range(0, kRequesters - 1);
    if (h_.outstanding(id) > 0) return false;
    int tag = h_.alloc_tag(id);
    if (tag < 0) return false;
    uint64_t line = pool_line(set, h_.rng.range(0, kPoolWays - 1));
    bool write = h_.rng.chance(0.8);
    req = make_request(write ? kOpWrite : kOpRead, h_.rng.range(0, 2), line_addr(line) + (h_.rng.chance(0.5) ? 64 : 0),
                       ~0ull, id, tag);
    fill_random(h_, req);
    ++misses;
    ++per_set[size_t(set)];
    return true;
  }

 private:
  Harness& h_;
  uint64_t seen_aw_ = 0;
};

}  // namespace

// CLEAN WALK UNDER REPLACING TRAFFIC
// Every set holds 12 dirty lines of region 6 and 4 clean lines of region 0, both write-back.
// Region 6 then becomes write-through, with no write in flight, so the drain ends in the fifth
// cycle after the access phase. After the two cycles that follow it, reads and whole-chunk writes
// of region 0 are aimed at the set the walk is working on, so ways the walk has looked up are
// replaced before its second visit, in every set. Acquires, held responses and more misses than
// MSHR entries are kept out, and the write buffer is watched, so no uncounted cycle of the
// interface specification should arise except bank and tag-write conflicts. CLEAN_BUSY must
// clear within 32,768 cycles of the drain's end plus the wait for the last B. By the time it reads
// 0, memory must hold every dirty line of region 6, and reads of them must return it.
BZM_TEST(clean_walk_bound) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = kWriteLatency;
  h.mem->config.aw_ready = 1.0;
  h.mem->config.w_ready = 1.0;
  h.program_region(6, kLeavingBase, kLeavingBase + kRegionSpan - 1, kPolicyWb);

  // dirty lines of region 6 first, then clean lines of region 0 on top
  std::vector<std::vector<uint8_t>> written;
  std::vector<uint64_t> leaving;
  for (int k = 0; k < kLeavingWays; ++k)
    for (int set = 0; set < kSets && !h.stop(); ++set) {
      uint64_t line = leaving_line(set, k);
      h.model.track_line(line, false);
      leaving.push_back(line);
      written.emplace_back(kLineBytes);
      for (uint64_t half : {uint64_t(0), uint64_t(64)}) {
        int id = set % 64;
        int tag;
        while ((tag = h.alloc_tag(id)) < 0 && !h.stop()) h.tick();
        Request req = make_request(kOpWrite, kScopeDie, line_addr(line) + half, ~0ull, id, tag);
        fill_random(h, req);
        std::copy(req.data, req.data + kChunkBytes, written.back().begin() + long(half));
        h.send(req);
        while (h.queued() > 8 && !h.stop()) h.tick();
      }
    }
  for (int set = 0; set < kSets; ++set)
    for (int k = 0; k < kPoolWays; ++k) h.model.track_line(pool_line(set, k), false);
  for (int k = 0; k < kWays - kLeavingWays; ++k)
    for (int set = 0; set < kSets && !h.stop(); ++set) {
      int id = set % 64;
      int tag;
      while ((tag = h.alloc_tag(id)) < 0 && !h.stop()) h.tick();
      h.send(make_request(kOpRead, kScopeDie, line_addr(pool_line(set, k)), ~0ull, id, tag));
      while (h.queued() > 8 && !h.stop()) h.tick();
    }
  h.drain();
  uint64_t aws_before = h.mem->aw_count;
  if (clean_busy(h)) TB_ERROR("CLEAN_BUSY set before the region left write-back");

  // the change, with the port idle in its access phase and the two cycles after it
  WalkChaser chaser(h);
  h.generator = [&](Request& req) { return chaser.next(req); };
  h.request_idle = 0.5;
  h.program_region(6, kLeavingBase, kLeavingBase + kRegionSpan - 1, kPolicyWt);
  uint64_t drain_end = h.cycle - 1 + 5;
  h.tick();
  h.tick();
  h.generate = true;

  int most_writes = 0;
  uint64_t full_cycles = 0, full_runs = 0;
  bool was_full = false;
  h.tick_hook = [&](uint64_t) {
    chaser.sample();
    int in_flight = h.mem->writes_in_flight();
    most_writes = std::max(most_writes, in_flight);
    bool full = in_flight >= kWriteBuffers - 2;
    if (full) ++full_cycles;
    if (full && !was_full) ++full_runs;
    was_full = full;
  };
  uint64_t cleared = kNever;
  while (!h.stop()) {
    if (!clean_busy(h)) {
      cleared = h.cycle - 1;
      break;
    }
    if (h.cycle - drain_end > 4 * kWalkBound) {
      TB_ERROR("CLEAN_BUSY still set %llu cycles after the drain ended", (unsigned long long)(h.cycle - drain_end));
      break;
    }
  }
  h.generate = false;
  h.tick_hook = nullptr;

  // memory holds every dirty line once CLEAN_BUSY reads 0
  for (size_t k = 0; k < leaving.size(); ++k)
    for (int i = 0; i < kLineBytes; ++i)
      if (h.mem->peek(line_addr(leaving[k]) + uint64_t(i)) != written[k][size_t(i)]) {
        TB_ERROR("memory byte %d of line %llx is %02x when CLEAN_BUSY reads 0, the dirty line held %02x", i,
                 (unsigned long long)leaving[k], h.mem->peek(line_addr(leaving[k]) + uint64_t(i)), written[k][size_t(i)]);
        break;
      }

  // One write-buffer entry lives from allocation to reuse for the B latency, the AW and up to
  // four W beats and a few cycles of issue, so L is taken as the latency plus 16. Runs with 14
  // or more writes in flight may hide waits for a free entry, each counted at L + 3.
  const uint64_t entry_life = uint64_t(kWriteLatency) + 16;
  uint64_t limit = kWalkBound + entry_life + full_runs * (entry_life + 3) + full_cycles;
  uint64_t taken = cleared == kNever ? kNever : cleared - drain_end;
  TB_INFO("walk: CLEAN_BUSY cleared %llu cycles after the drain ended (limit %llu); the traffic followed the walk over "
          "%d sets with %llu requests; at most %d writes in flight, %llu cycles in %llu runs with 14 or more",
          (unsigned long long)taken, (unsigned long long)limit, chaser.sets_reached, (unsigned long long)chaser.misses,
          most_writes, (unsigned long long)full_cycles, (unsigned long long)full_runs);
  if (cleared != kNever && taken > limit)
    TB_ERROR("CLEAN_BUSY cleared %llu cycles after the drain ended, the bound allows %llu", (unsigned long long)taken,
             (unsigned long long)limit);
  int missed = 0;
  for (int set = 0; set < kSets; ++set)
    if (chaser.per_set[size_t(set)] == 0) ++missed;
  if (missed) TB_ERROR("the traffic reached no request to %d of the %d sets during the walk", missed, kSets);
  if (h.mem->aw_count - aws_before < leaving.size())
    TB_ERROR("%llu writes during the walk for %zu dirty lines of the region", (unsigned long long)(h.mem->aw_count - aws_before),
             leaving.size());
  h.drain();

  // reads agree with memory
  for (size_t k = 0; k < leaving.size() && !h.stop(); k += 7)
    for (uint64_t half : {uint64_t(0), uint64_t(64)}) {
      Response rsp = transact(h, kOpRead, int(k % 3), line_addr(leaving[k]) + half, ~0ull, 5);
      expect_error(rsp, false, "read after the walk");
      expect_bytes(rsp, ~0ull, written[k].data() + half, "read of a line of the region after the walk");
    }
  h.drain();
}

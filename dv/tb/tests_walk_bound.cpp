#include <vector>

#include "regs.h"
#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kLeaveBase = 0x000000600000ull;  // region 6, leaves write-back
constexpr uint64_t kFloodBase = 0x000000A00000ull;  // in no region, default write-back
constexpr int kPinned = kWays - 1;
constexpr uint64_t kWalkBound = 32768;  // counted cycles of the walk in the specification
constexpr uint64_t kPoll = 8;

struct DirtyChunk {
  uint64_t addr;
  uint8_t data[kChunkBytes];
};

bool clean_busy(Harness& h) { return (h.apb_read(kRegCtrl) & kCtrlCleanBusy) != 0; }

DirtyChunk make_dirty(Harness& h, uint64_t line, int id) {
  h.model.track_line(line, false);
  DirtyChunk dirty;
  dirty.addr = line_addr(line);
  for (auto& byte : dirty.data) byte = uint8_t(h.rng.next());
  transact(h, kOpRead, kScopeDie, dirty.addr, ~0ull, id);
  transact(h, kOpWrite, kScopeDie, dirty.addr, ~0ull, id, dirty.data);
  return dirty;
}

void expect_memory(Harness& h, const DirtyChunk& dirty, const char* what) {
  for (int i = 0; i < kChunkBytes; ++i)
    if (h.mem->peek(dirty.addr + uint64_t(i)) != dirty.data[i]) {
      TB_ERROR("%s: memory byte %d of %llx is %02x, the dirty line held %02x", what, i,
               (unsigned long long)dirty.addr, h.mem->peek(dirty.addr + uint64_t(i)), dirty.data[i]);
      return;
    }
}

// Full-sector write-back writes to new lines of one set, each of which replaces the way that the
// held reads leave free.
class Flood {
 public:
  Flood(Harness& h, int set) : h_(h), set_(set) {}
  void attach() {
    h_.generator = [this](Request& req) { return next(req); };
  }
  uint64_t writes = 0;

 private:
  bool next(Request& req) {
    int id = int(writes % kRequesters);
    if (h_.outstanding(id) >= 4) return false;
    int tag = h_.alloc_tag(id);
    if (tag < 0) return false;
    uint64_t line = line_of(kFloodBase) + uint64_t(set_) + (writes + 1) * kSets;
    h_.model.track_line(line, false);
    req = make_request(kOpWrite, kScopeDie, line_addr(line) + (writes & 1 ? 64 : 0), ~0ull, id, tag);
    fill_random(h_, req);
    ++writes;
    return true;
  }
  Harness& h_;
  int set_;
};

// Pins every way of the set but one with reads whose fills are held, then makes a line of the
// leaving region dirty in the way left over. Returns the held lines.
std::vector<uint64_t> pin_set(Harness& h, int set, std::vector<std::pair<int, int>>& reads) {
  std::vector<uint64_t> held;
  for (int k = 0; k < kPinned; ++k) {
    uint64_t line = line_of(kWbBase) + uint64_t(set) + uint64_t(k) * kSets;
    h.model.track_line(line, false);
    h.mem->hold_line(line);
    held.push_back(line);
    int id = 40 + k;
    reads.push_back({id, post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, id)});
  }
  if (!wait_ar(h, h.mem->ar_count + kPinned)) TB_ERROR("set %d: the reads that pin its ways were not issued", set);
  return held;
}

void unpin_set(Harness& h, const std::vector<uint64_t>& held, const std::vector<std::pair<int, int>>& reads) {
  for (uint64_t line : held) h.mem->release_line(line);
  for (const auto& read : reads) h.wait_response(read.first, read.second);
}

}  // namespace

// CLEAN WALK UNDER REPLACEMENT
// Fifteen ways of one set are pinned by held fills, so every allocation in the set replaces the
// sixteenth way. That way holds a dirty line of a region that then leaves write-back, and during
// the walk a stream of full-sector write-back writes to new lines of the set replaces it again
// and again, so a visit that looked a line up finds another line there on its next visit. The
// walk must end within the bound of the specification, and the dirty line, written back by its
// eviction, must be in memory once CLEAN_BUSY reads 0. The last round holds the B of that
// eviction and stops the writes, and CLEAN_BUSY must stay set until the B is released. The
// traffic holds the pipeline little, so the check uses the bound on the whole walk time.
BZM_TEST(clean_walk_way_replaced) {
  standard_setup(h);
  h.request_idle = 0.0;
  h.response_stall = 0.0;
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 24;
  h.mem->config.ar_ready = 1.0;
  h.mem->config.aw_ready = 1.0;
  h.mem->config.w_ready = 1.0;

  const int sets[] = {0, 131, 255};
  for (int round = 0; round < 3 && !h.stop(); ++round) {
    int set = sets[round];
    bool hold_b = round == 2;
    h.program_region(6, kLeaveBase, kLeaveBase + kRegionSpan - 1, kPolicyWb);

    std::vector<std::pair<int, int>> reads;
    std::vector<uint64_t> held = pin_set(h, set, reads);
    DirtyChunk replaced = make_dirty(h, line_of(kLeaveBase) + uint64_t(set), 1);
    std::vector<DirtyChunk> walked;
    for (int k = 1; k <= 3; ++k) walked.push_back(make_dirty(h, line_of(kLeaveBase) + uint64_t((set + 40 * k) % kSets), 2));
    if (hold_b) h.mem->hold_write_line(line_of(replaced.addr));

    Flood flood(h, set);
    flood.attach();
    h.generate = true;
    uint64_t start = h.cycle;
    h.program_region(6, kLeaveBase, kLeaveBase + kRegionSpan - 1, kPolicyWt);

    if (hold_b) {
      h.run(1500);
      h.generate = false;
      h.run(3000);
      if (!clean_busy(h)) TB_ERROR("set %d: CLEAN_BUSY clear while the eviction of a dirty line had no B", set);
      h.mem->release_write_line(line_of(replaced.addr));
    }
    while (clean_busy(h) && !h.stop()) {
      if (h.cycle - start > kWalkBound) {
        TB_ERROR("set %d: CLEAN_BUSY still set %llu cycles after the region left write-back", set,
                 (unsigned long long)kWalkBound);
        break;
      }
      h.run(kPoll);
    }
    TB_INFO("set %d: walk of %llu cycles, %llu replacing writes", set, (unsigned long long)(h.cycle - start),
            (unsigned long long)flood.writes);
    if (flood.writes < 100) TB_ERROR("set %d: only %llu replacing writes sent during the walk", set,
                                     (unsigned long long)flood.writes);
    expect_memory(h, replaced, "line replaced during the walk");
    for (const DirtyChunk& dirty : walked) expect_memory(h, dirty, "line written back by the walk");

    h.generate = false;
    h.generator = nullptr;
    unpin_set(h, held, reads);
    h.drain();
  }
}

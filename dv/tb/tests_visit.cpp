#include <vector>

#include "regs.h"
#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kCleanBase = 0x000000600000ull;  // region 6, starts write-back
constexpr uint64_t kOtherBase = 0x000000900000ull;  // region 7
constexpr uint64_t kDefaultBase = 0x000000A00000ull;  // in no region
constexpr uint64_t kSectorMasks[] = {0x00000000FFFFFFFFull, 0xFFFFFFFF00000000ull, ~0ull};
constexpr uint64_t kWalkLimit = 40000;  // cycles a walk of an almost idle slice may take

struct DirtyLine {
  uint64_t addr;
  uint64_t mask;
  uint8_t data[kChunkBytes];
};

bool clean_busy(Harness& h) { return (h.apb_read(kRegCtrl) & kCtrlCleanBusy) != 0; }

// Polls CTRL.CLEAN_BUSY until it reads 0; returns the cycles it took.
uint64_t wait_clean(Harness& h, const char* what) {
  uint64_t start = h.cycle;
  while (clean_busy(h)) {
    if (h.stop()) break;
    if (h.cycle - start > kWalkLimit) {
      TB_ERROR("%s: CLEAN_BUSY still set after %llu cycles", what, (unsigned long long)kWalkLimit);
      break;
    }
    h.run(20);
  }
  return h.cycle - start;
}

// Fills the line, then writes part of it, so the written sectors are dirty.
DirtyLine make_dirty(Harness& h, uint64_t line, int pick, int id) {
  h.model.track_line(line, false);
  DirtyLine dirty;
  dirty.addr = line_addr(line) + (pick & 1 ? 64 : 0);
  dirty.mask = kSectorMasks[pick % 3];
  for (int i = 0; i < kChunkBytes; ++i) dirty.data[i] = uint8_t(h.rng.next());
  transact(h, kOpRead, kScopeDie, dirty.addr, ~0ull, id);
  transact(h, kOpWrite, kScopeDie, dirty.addr, dirty.mask, id, dirty.data);
  return dirty;
}

void expect_written_back(Harness& h, const std::vector<DirtyLine>& lines, const char* what) {
  for (const DirtyLine& dirty : lines)
    for (int i = 0; i < kChunkBytes; ++i)
      if ((dirty.mask >> i & 1) && h.mem->peek(dirty.addr + uint64_t(i)) != dirty.data[i]) {
        TB_ERROR("%s: memory byte %d of %llx is %02x, the dirty sector held %02x", what, i,
                 (unsigned long long)dirty.addr, h.mem->peek(dirty.addr + uint64_t(i)), dirty.data[i]);
        break;
      }
}

}  // namespace

// CLEAN WALK
// Region writes before the first write-back write start no walk. Dirty lines of a write-back
// region, several in one set, are written back when the region becomes write-through, and
// CTRL.CLEAN_BUSY reads set from the first read after the write until the last B. A dirty line of a region that stays write-back is left alone. A second walk is
// restarted by a region write while it runs, and a DEFAULT_POLICY change out of write-back cleans
// the lines in no region.
BZM_TEST(clean_walk_status) {
  standard_setup(h);
  h.program_region(6, kCleanBase, kCleanBase + kRegionSpan - 1, kPolicyWb);
  if (clean_busy(h)) TB_ERROR("CLEAN_BUSY set by the setup, before any write-back write");

  std::vector<DirtyLine> lines;
  for (int k = 0; k < 6; ++k) lines.push_back(make_dirty(h, line_of(kCleanBase) + 77 + uint64_t(k) * kSets, k, 1));
  for (int k = 0; k < 4; ++k) lines.push_back(make_dirty(h, line_of(kCleanBase) + 200 + uint64_t(k), k + 1, 2));
  make_dirty(h, line_of(kWbBase) + 77, 2, 3);
  h.drain();
  if (clean_busy(h)) TB_ERROR("CLEAN_BUSY set with no walk started");

  uint64_t aw = h.mem->aw_count;
  h.program_region(6, kCleanBase, kCleanBase + kRegionSpan - 1, kPolicyWt);
  if (!clean_busy(h)) TB_ERROR("CLEAN_BUSY clear in the first read after the region left write-back");
  uint64_t cycles = wait_clean(h, "write-back to write-through");
  TB_INFO("clean walk over %zu dirty lines took %llu cycles", lines.size(), (unsigned long long)cycles);
  if (h.mem->aw_count != aw + lines.size())
    TB_ERROR("%llu AXI writes during the walk, expected one per dirty line (%zu)",
             (unsigned long long)(h.mem->aw_count - aw), lines.size());
  expect_written_back(h, lines, "walk");

  // the lines stay valid and clean: no further write at eviction time, and DIE reads hit
  uint64_t reads = h.mem->ar_count;
  for (const DirtyLine& dirty : lines) {
    Response rsp = transact(h, kOpRead, kScopeDie, dirty.addr, ~0ull, 4);
    expect_bytes(rsp, dirty.mask, dirty.data, "DIE read after the walk");
  }
  if (h.mem->ar_count != reads) TB_ERROR("the walk dropped lines it should have kept valid");

  // a write-back region again starts nothing; dirty lines, then a walk restarted by region 7
  h.program_region(6, kCleanBase, kCleanBase + kRegionSpan - 1, kPolicyWb);
  if (clean_busy(h)) TB_ERROR("CLEAN_BUSY set by a region that became write-back");
  std::vector<DirtyLine> again;
  for (int k = 0; k < 5; ++k) again.push_back(make_dirty(h, line_of(kCleanBase) + 30 + uint64_t(k) * kSets, k, 5));
  h.drain();
  aw = h.mem->aw_count;
  h.program_region(6, kCleanBase, kCleanBase + kRegionSpan - 1, kPolicyUc);
  h.run(uint64_t(h.rng.range(0, 600)));
  h.program_region(7, kOtherBase, kOtherBase + kRegionSpan - 1, kPolicyStream);
  if (!clean_busy(h)) TB_ERROR("CLEAN_BUSY clear after the second region write");
  wait_clean(h, "restarted walk");
  if (h.mem->aw_count != aw + again.size())
    TB_ERROR("%llu AXI writes in the restarted walk, expected %zu", (unsigned long long)(h.mem->aw_count - aw),
             again.size());
  expect_written_back(h, again, "restarted walk");

  // default policy out of write-back
  std::vector<DirtyLine> unmapped;
  for (int k = 0; k < 3; ++k) unmapped.push_back(make_dirty(h, line_of(kDefaultBase) + 9 + uint64_t(k), k, 6));
  h.drain();
  aw = h.mem->aw_count;
  h.apb_write(kRegCtrl, uint32_t(kModeScoped) | uint32_t(kPolicyWt) << 4);
  if (!clean_busy(h)) TB_ERROR("CLEAN_BUSY clear after DEFAULT_POLICY left write-back");
  wait_clean(h, "default policy");
  if (h.mem->aw_count != aw + unmapped.size())
    TB_ERROR("%llu AXI writes after DEFAULT_POLICY left write-back, expected %zu",
             (unsigned long long)(h.mem->aw_count - aw), unmapped.size());
  expect_written_back(h, unmapped, "default policy");
  h.apb_write(kRegCtrl, uint32_t(kModeScoped) | uint32_t(kPolicyWb) << 4);
  if (clean_busy(h)) TB_ERROR("CLEAN_BUSY set by DEFAULT_POLICY returning to write-back");
  h.drain();
}

// EPOCH SCRUBBER
// A line filled at DEVICE scope in epoch 0 is left alone while a remote writer updates it and
// 65,536 DEVICE acquires bring the 16-bit epoch back to 0. Without the scrubber the line would
// compare fresh again and the DEVICE read would return the stale value.
BZM_TEST(scrub_epoch_wrap) {
  standard_setup(h);
  h.request_idle = 0.0;
  h.response_stall = 0.0;
  uint64_t line = line_of(kWtBase) + 123;
  h.model.track_line(line, false);
  uint64_t addr = line_addr(line);
  transact(h, kOpRead, kScopeDevice, addr, ~0ull, 0);

  h.model.hand_over(line);
  uint8_t remote[kChunkBytes];
  for (int i = 0; i < kChunkBytes; ++i) {
    remote[i] = uint8_t(h.mem->peek(addr + uint64_t(i)) ^ uint8_t(h.rng.range(1, 255)));
    h.mem->remote_write(h.cycle, addr + uint64_t(i), remote[i], kScopeDevice);
  }
  h.tick();

  const int acquires = 1 << 16;
  const int first_id = 8;
  int sent = 0;
  while (sent < acquires && !h.stop()) {
    std::vector<std::pair<int, int>> batch;
    for (int id = first_id; id < kRequesters && sent < acquires; ++id, ++sent)
      batch.push_back({id, post(h, kOpAcquire, kScopeDevice, 0, 0, id)});
    for (auto& acquire : batch) h.wait_response(acquire.first, acquire.second);
  }
  Response rsp = transact(h, kOpRead, kScopeDevice, addr, ~0ull, first_id);
  expect_error(rsp, false, "DEVICE read after the epoch wrapped");
  expect_bytes(rsp, ~0ull, remote, "DEVICE read of a line untouched for 65,536 acquires");
  h.drain();
}

// A write-back region under random traffic (writes, acquires and releases from every group) is
// made write-through while the traffic runs. Once CLEAN_BUSY reads 0 no dirty sector of the
// region may be left: after the traffic stops, a remote writer rewrites every line and releases
// at DEVICE, and DEVICE reads after a DEVICE acquire, and memory after the lines are evicted,
// must hold the remote values.
BZM_TEST(clean_walk_under_traffic) {
  standard_setup(h);
  h.program_region(6, kCleanBase, kCleanBase + kRegionSpan - 1, kPolicyWb);
  const int first_set = 100, sets = 6;
  Pool pool;
  add_lines(h, pool, kCleanBase, 24, sets, false, first_set);
  add_lines(h, pool, kWtBase, 12, 4, false, 40);
  std::vector<uint64_t> region_lines(pool.local.begin(), pool.local.begin() + 24);
  TrafficMix mix;
  mix.bad = 0;
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();
  h.generate = true;
  h.run(uint64_t(h.rng.range(2000, 4000)));

  h.program_region(6, kCleanBase, kCleanBase + kRegionSpan - 1, kPolicyWt);
  uint64_t cycles = wait_clean(h, "walk under traffic");
  TB_INFO("clean walk under traffic took %llu cycles", (unsigned long long)cycles);
  h.run(uint64_t(h.rng.range(0, 1000)));
  h.generate = false;
  h.drain();

  std::vector<std::vector<uint8_t>> remote(region_lines.size(), std::vector<uint8_t>(kLineBytes));
  for (size_t k = 0; k < region_lines.size(); ++k) {
    h.model.hand_over(region_lines[k]);
    uint64_t addr = line_addr(region_lines[k]);
    for (int i = 0; i < kLineBytes; ++i) {
      remote[k][size_t(i)] = uint8_t(h.mem->peek(addr + uint64_t(i)) ^ uint8_t(h.rng.range(1, 255)));
      h.mem->remote_write(h.cycle, addr + uint64_t(i), remote[k][size_t(i)], kScopeDevice);
    }
  }
  h.tick();
  transact(h, kOpAcquire, kScopeDevice, 0, 0, 0);
  for (size_t k = 0; k < region_lines.size() && !h.stop(); ++k)
    for (int half = 0; half < 2; ++half) {
      Response rsp = transact(h, kOpRead, kScopeDevice, line_addr(region_lines[k]) + uint64_t(64 * half), ~0ull, 0);
      expect_error(rsp, false, "DEVICE read after the walk");
      expect_bytes(rsp, ~0ull, remote[k].data() + 64 * half, "DEVICE read of a line the walk cleaned");
    }

  // evict the region's lines through their sets
  for (int set = first_set; set < first_set + sets && !h.stop(); ++set)
    for (int k = 1; k <= 20; ++k) {
      uint64_t other = line_of(kWbBase) + uint64_t(set) + uint64_t(k) * kSets;
      h.model.track_line(other, false);
      transact(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 2);
    }
  h.drain();
  for (size_t k = 0; k < region_lines.size(); ++k)
    for (int i = 0; i < kLineBytes; ++i)
      if (h.mem->peek(line_addr(region_lines[k]) + uint64_t(i)) != remote[k][size_t(i)]) {
        TB_ERROR("memory byte %d of line %llx is %02x after eviction, the remote write left %02x", i,
                 (unsigned long long)region_lines[k], h.mem->peek(line_addr(region_lines[k]) + uint64_t(i)),
                 remote[k][size_t(i)]);
        break;
      }
}

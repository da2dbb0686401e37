#include <vector>

#include "regs.h"
#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kWalkBase = 0x000000600000ull;  // region 6, starts write-back

}  // namespace

// SECOND ENTRY ON A LINE
// A DIE read allocates E1 on an absent write-through line, and a remote writer releases the
// line at DEVICE or SYSTEM. After an acquire at that scope a read at the scope finds only the
// narrower E1. In the first rounds E1 has received no beat, so the read supersedes it. In the
// later rounds E1 is stopped after 1 to 3 of its 4 beats, where the read may allocate a second
// entry or wait for E1. Either way E1's targets get the line as it was at E1's AR, the newer
// read gets the remote data, and the line then hits with the remote data.
BZM_TEST(second_entry_on_line) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  h.mem->config.interleave = true;
  h.mem->config.latency_min = 40;
  h.mem->config.latency_max = 80;
  const int acquirer = 24;
  for (int round = 0; round < 8 && !h.stop(); ++round) {
    uint64_t line = line_of(kWtBase) + 300 + uint64_t(round);
    h.model.track_line(line, true);
    uint64_t addr = line_addr(line);
    uint8_t before[kLineBytes];
    memory_line(h, line, before);

    int lower = post(h, kOpRead, kScopeDie, addr, ~0ull, 0);
    int first = wait_line_ar(h, line);
    if (first < 0) {
      TB_ERROR("round %d: no AR for the DIE read", round);
      break;
    }
    int beats = round < 2 ? 0 : 1 + round % 3;
    if (beats == 0) {
      h.mem->hold_read_id(first);
    } else {
      h.mem->stop_read_after(first, beats);
      uint64_t r_beats = h.mem->r_beats;
      for (int i = 0; i < 600 && h.mem->r_beats < r_beats + uint64_t(beats) && !h.stop(); ++i) h.tick();
      h.run(10);
      if (h.mem->r_beats != r_beats + uint64_t(beats))
        TB_ERROR("round %d: the memory model sent %llu beats of E1, expected %d", round,
                 (unsigned long long)(h.mem->r_beats - r_beats), beats);
    }
    int upper = post(h, kOpRead, kScopeDie, addr + 64, ~0ull, 4);

    int scope = round & 1 ? kScopeSystem : kScopeDevice;
    uint8_t remote[kLineBytes];
    remote_line(h, line, scope, remote);
    Response acquire = transact(h, kOpAcquire, scope, 0, 0, acquirer);
    expect_error(acquire, false, "acquire past a narrower entry");
    int newer = post(h, kOpRead, scope, addr + 64, ~0ull, acquirer);
    h.run(uint64_t(h.rng.range(20, 120)));
    if (beats == 0) {
      h.mem->release_read_id(first);
    } else {
      h.mem->resume_read(first);
    }

    char what[96];
    std::snprintf(what, sizeof what, "round %d: target of E1 after %d beats", round, beats);
    Response rsp = result(h, 0, lower);
    expect_error(rsp, false, what);
    expect_bytes(rsp, ~0ull, before, what);
    rsp = result(h, 4, upper);
    expect_error(rsp, false, what);
    expect_bytes(rsp, ~0ull, before + 64, what);
    std::snprintf(what, sizeof what, "round %d: read at the wider scope after %d beats of E1", round, beats);
    rsp = result(h, acquirer, newer);
    expect_error(rsp, false, what);
    expect_bytes(rsp, ~0ull, remote + 64, what);

    h.run(50);
    for (uint64_t half : {uint64_t(0), uint64_t(64)}) {
      Response hit = transact(h, kOpRead, scope, addr + half, ~0ull, acquirer);
      expect_error(hit, false, "read after both fills");
      expect_bytes(hit, ~0ull, remote + half, "read after both fills");
    }
    h.drain();
  }
}

// FORWARD FROM A FULL WRITE BUFFER
// A dirty write-back line is evicted by reads of its set and its B held. Fifteen write-through
// writes to other lines, each with its B held, fill the other write buffer entries. Reads of the
// evicted line are then served from the eviction data without an AXI read, and after the B's
// return every written line reads back its data.
BZM_TEST(forward_with_write_buffer_full) {
  standard_setup(h);
  h.response_stall = 0.0;
  const int set = 37;
  auto line_at = [&](int k) { return line_of(kWbBase) + uint64_t(set) + uint64_t(k) * kSets; };
  uint64_t target = line_at(0);
  h.model.track_line(target, false);
  uint8_t low[kChunkBytes], high[kChunkBytes];
  random_chunk(h, low);
  random_chunk(h, high);
  expect_error(transact(h, kOpWrite, kScopeDie, line_addr(target), ~0ull, 1, low), false, "write");
  expect_error(transact(h, kOpWrite, kScopeDie, line_addr(target) + 64, ~0ull, 1, high), false, "write");
  h.mem->hold_write_line(target);

  // Clean lines of the set until the target is written back. The later read of the target then
  // finds a clean victim and needs no write buffer entry of its own.
  bool evicted = false;
  for (int k = 1; k < 32 && !evicted && !h.stop(); ++k) {
    uint64_t line = line_at(k);
    h.model.track_line(line, false);
    transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 2);
    for (int i = 0; i < 200 && !h.stop(); ++i) {
      h.tick();
      if (h.mem->aw_count && line_of(h.mem->last_aw_addr) == target) evicted = true;
    }
  }
  if (!evicted) {
    TB_ERROR("line %llx not written back after 31 other lines of its set", (unsigned long long)target);
    return;
  }
  for (int i = 0; i < 2000 && h.mem->writes_in_flight() > 1 && !h.stop(); ++i) h.tick();
  if (h.mem->writes_in_flight() != 1)
    TB_ERROR("%d AXI writes in flight, expected only the held eviction", h.mem->writes_in_flight());

  // fifteen write-through writes, each held at B
  std::vector<uint64_t> through;
  std::vector<std::vector<uint8_t>> through_data;
  for (int i = 0; i < kWriteBuffers - 1; ++i) {
    uint64_t line = line_of(kWtBase) + 500 + uint64_t(i);
    h.model.track_line(line, false);
    h.mem->hold_write_line(line);
    through.push_back(line);
    through_data.emplace_back(kChunkBytes);
    random_chunk(h, through_data.back().data());
    Response ack = transact(h, kOpWrite, kScopeDevice, line_addr(line), ~0ull, 8 + i, through_data.back().data());
    expect_error(ack, false, "write-through write into the write buffer");
  }

  int reads_before = h.mem->ar_per_line[target];
  int tag_low = post(h, kOpRead, kScopeDie, line_addr(target), ~0ull, 3);
  int tag_high = post(h, kOpRead, kScopeDie, line_addr(target) + 64, ~0ull, 4);
  uint64_t start = h.cycle;
  while (!(answered(h, 3, tag_low) && answered(h, 4, tag_high)) && h.cycle - start < 3000 && !h.stop()) h.tick();
  if (!(answered(h, 3, tag_low) && answered(h, 4, tag_high)))
    TB_ERROR("reads of the evicted line not answered while every write buffer entry waits for B");
  if (h.mem->ar_per_line[target] != reads_before)
    TB_ERROR("evicted line read downstream while its eviction held every sector");

  h.mem->release_write_line(target);
  for (uint64_t line : through) h.mem->release_write_line(line);
  Response rsp_low = result(h, 3, tag_low);
  Response rsp_high = result(h, 4, tag_high);
  expect_error(rsp_low, false, "read forwarded from a full write buffer");
  expect_error(rsp_high, false, "read forwarded from a full write buffer");
  expect_bytes(rsp_low, ~0ull, low, "lower half forwarded from a full write buffer");
  expect_bytes(rsp_high, ~0ull, high, "upper half forwarded from a full write buffer");
  expect_error(transact(h, kOpRelease, kScopeDevice, 0, 0, 8), false, "release after the B's");
  for (size_t i = 0; i < through.size() && !h.stop(); ++i) {
    Response rsp = transact(h, kOpRead, kScopeSystem, line_addr(through[i]), ~0ull, 40);
    expect_bytes(rsp, ~0ull, through_data[i].data(), "write-through line after its B");
  }
  h.drain();
}

// RESET IN A CLEAN WALK
// Dirty lines of a write-back region in many sets, then the region becomes write-through and the
// slice is reset while CLEAN_BUSY is set. The reset ends the walk: CLEAN_BUSY reads 0, the
// region table is back at its reset value, and traffic after the reset checks clean.
BZM_TEST(reset_in_clean_walk) {
  for (int round = 0; round < 3 && !h.stop(); ++round) {
    standard_setup(h);
    h.program_region(6, kWalkBase, kWalkBase + kRegionSpan - 1, kPolicyWb);
    for (int k = 0; k < 24; ++k) {
      uint64_t line = line_of(kWalkBase) + uint64_t(k) * 11;
      h.model.track_line(line, false);
      uint8_t data[kChunkBytes];
      random_chunk(h, data);
      transact(h, kOpWrite, kScopeDie, line_addr(line) + (k & 1 ? 64 : 0), ~0ull, k, data);
    }
    h.drain();
    h.program_region(6, kWalkBase, kWalkBase + kRegionSpan - 1, kPolicyWt);
    if (!(h.apb_read(kRegCtrl) & kCtrlCleanBusy)) TB_ERROR("round %d: CLEAN_BUSY clear after the region left write-back", round);
    h.run(uint64_t(h.rng.range(10, 300)));
    bool busy = (h.apb_read(kRegCtrl) & kCtrlCleanBusy) != 0;
    if (!busy) TB_ERROR("round %d: the walk ended before the reset", round);

    Request first = make_request(kOpRead, kScopeDie, line_addr(line_of(kWalkBase)), ~0ull, 5, 1);
    if (!h.reset_slice(1 + round * 7, {first})) return;
    Response rsp;
    if (!h.wait_response(first.id, first.tag, &rsp)) return;
    check_first_accept(h, first);
    expect_error(rsp, false, "read in the first cycle after reset");
    if (h.apb_read(kRegCtrl) & kCtrlCleanBusy) TB_ERROR("round %d: CLEAN_BUSY set after reset", round);
    if (h.apb_read(region_reg(6, kRegRegionCtrl)) != 0) TB_ERROR("round %d: REGION_CTRL(6) kept its value over reset", round);
    h.drain();

    Pool pool;
    add_lines(h, pool, kWbBase, 24, 6, false);
    add_lines(h, pool, kWtBase, 16, 4, false);
    TrafficMix mix;
    RandomTraffic traffic(h, pool, mix);
    traffic.attach();
    h.program_region(0, kWbBase, kWbBase + kRegionSpan - 1, kPolicyWb);
    h.program_region(1, kWtBase, kWtBase + kRegionSpan - 1, kPolicyWt);
    run_traffic(h, pool, 1500, 0.0);
  }
}

// FAIRNESS PERIOD AT THE CREDIT LATENCY
// Credits are ready five cycles after a period end, so with FAIR_PERIOD 5 every computation meets
// the next period end and is dropped, and with 6 the credits last one cycle. Hot-spot sector
// reads keep every entry busy with misses queued, under both and around them.
BZM_TEST(fair_period_edge) {
  standard_setup(h);
  Pool pool;
  add_lines(h, pool, kStreamBase, 32, 16, false, 20);
  add_lines(h, pool, kWbBase, 8, 8, false, 60);
  TrafficMix mix;
  mix.read = 85;
  mix.write = 5;
  mix.acquire = 5;
  mix.release = 5;
  mix.max_outstanding = 8;
  mix.sector_reads = true;
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();
  h.request_idle = 0.0;
  h.mem->config.latency_min = 100;
  h.mem->config.latency_max = 200;
  h.generate = true;
  for (uint32_t period : {5u, 6u, 4u, 5u}) {
    h.apb_write(kRegFairPeriod, period);
    uint32_t readback = h.apb_read(kRegFairPeriod);
    if (readback != period) TB_ERROR("FAIR_PERIOD reads %u after a write of %u", readback, period);
    h.run(2000);
    if (h.stop()) return;
  }
  h.drain();
}

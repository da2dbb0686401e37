#include <algorithm>

#include "tests.h"
#include "traffic.h"

namespace {

struct RegisterKind {
  bool mapped;
  bool writable;
  uint32_t mask;  // bits that read back what was written
};

RegisterKind register_kind(uint32_t addr) {
  switch (addr) {
    case kRegId: return {true, false, 0};
    case kRegCtrl: return {true, true, 0x33};
    case kRegFairPeriod: return {true, true, 0xFFFF};
    case kRegErrStatus: return {true, true, 0};
    case kRegIrqEnable: return {true, true, 0xF};
    case kRegFwtCtrl: return {true, true, 0};
    case kRegCntCtrl: return {true, true, 0};
    default: break;
  }
  if (addr >= kRegCntMerge && addr <= kRegCntPoisonDrop) return {true, false, 0};
  if (addr >= reg_cnt_alloc(0) && addr <= reg_cnt_alloc(kGroups - 1)) return {true, false, 0};
  if (addr >= kRegRegionBase && addr < kRegRegionBase + kRegions * kRegRegionStride) {
    switch ((addr - kRegRegionBase) % kRegRegionStride) {
      case kRegRegionBaseLo:
      case kRegRegionLimitLo: return {true, true, 0xFFFFF000u};
      case kRegRegionBaseHi:
      case kRegRegionLimitHi: return {true, true, 0xFFFF};
      case kRegRegionCtrl: return {true, true, 0x31};
      default: break;
    }
  }
  return {false, false, 0};
}

uint64_t latency_of(Harness& h, int id, int tag) {
  return h.answer_cycle[Harness::key(id, tag)] - h.accept_cycle[Harness::key(id, tag)];
}

void pool_all_policies(Harness& h, Pool& pool, int lines, int sets, bool remote) {
  int set = 60;
  for (int policy : {kPolicyWb, kPolicyWt, kPolicyStream, kPolicyUc}) {
    add_lines(h, pool, policy_base(policy), lines, sets, false, set);
    set += sets;
    if (remote && policy != kPolicyWb) {
      add_lines(h, pool, policy_base(policy), 2, 1, true, set);
      set += 1;
    }
  }
}

}  // namespace

// REGISTER MAP
// Every offset of the APB window is read and written. Unmapped offsets and read-only registers
// answer a write with PSLVERR and keep their value, read-write fields read back, and a reset
// returns every register to its reset value.
BZM_TEST(register_map) {
  h.reset_slice();
  for (uint32_t addr = 0; addr < 0x1000 && !h.stop(); addr += 4) {
    RegisterKind kind = register_kind(addr);
    bool slverr = false;
    uint32_t before = h.apb_read(addr, &slverr);
    if (slverr == kind.mapped) TB_ERROR("read of %03x: PSLVERR %d, expected %d", addr, slverr, !kind.mapped);
    if (!kind.mapped && before != 0) TB_ERROR("unmapped read of %03x returned %08x", addr, before);
    if (addr == kRegCntCtrl && before != 0) TB_ERROR("CNT_CTRL reads %08x, expected 0", before);

    uint32_t pattern = kind.mask ? kind.mask : 0xFFFFFFFFu;
    if (addr == kRegFwtCtrl || addr == kRegCntCtrl || addr == kRegErrStatus) pattern = 0xFFFFFFFEu;
    h.apb_write(addr, pattern, &slverr);
    if (slverr == kind.writable) TB_ERROR("write of %03x: PSLVERR %d, expected %d", addr, slverr, !kind.writable);
    uint32_t after = h.apb_read(addr);
    if (!kind.writable && after != before) TB_ERROR("%03x changed from %08x to %08x by a refused write", addr, before, after);
    if (kind.mask && (after & kind.mask) != (pattern & kind.mask))
      TB_ERROR("%03x reads %08x after writing %08x", addr, after, pattern);
    if (kind.mask) {
      h.apb_write(addr, 0);
      if (h.apb_read(addr) & kind.mask) TB_ERROR("%03x keeps bits after writing 0", addr);
    }
  }

  // a reset restores everything
  h.apb_write(kRegCtrl, 0x32);
  h.apb_write(kRegFairPeriod, 7);
  h.apb_write(kRegIrqEnable, 0xF);
  h.program_region(3, 0x000012345000ull, 0x000012346FFFull, kPolicyStream);
  h.reset_slice();
  uint32_t ctrl = h.apb_read(kRegCtrl), period = h.apb_read(kRegFairPeriod), irq = h.apb_read(kRegIrqEnable);
  if ((ctrl & 0x33) != 0 || (period & 0xFFFF) != kFairPeriodReset || (irq & 0xF) != 0)
    TB_ERROR("after reset CTRL %08x FAIR_PERIOD %08x IRQ_ENABLE %08x", ctrl, period, irq);
  // the interface gives no reset value for the staged base and limit
  for (int region = 0; region < kRegions; ++region)
    if (h.apb_read(region_reg(region, kRegRegionCtrl)) & 0x31) TB_ERROR("REGION_CTRL(%d) not cleared by reset", region);

  // a region held only in staged registers has no effect, the commit applies base and limit at once
  uint64_t line = line_of(0x000012345000ull);
  h.model.track_line(line, false);
  h.apb_write(region_reg(2, kRegRegionBaseLo), 0x12345000u);
  h.apb_write(region_reg(2, kRegRegionBaseHi), 0);
  h.apb_write(region_reg(2, kRegRegionLimitLo), 0x12345000u);
  h.apb_write(region_reg(2, kRegRegionLimitHi), 0);
  uint64_t aw = h.mem->aw_count;
  transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 3);
  h.drain();
  if (h.mem->aw_count != aw) TB_ERROR("a staged uncached region took effect before its commit");
  h.apb_write(region_reg(2, kRegRegionCtrl), 1u | uint32_t(kPolicyUc) << 4);
  transact(h, kOpWrite, kScopeDie, line_addr(line) + 64, ~0ull, 3);
  h.drain();
  // The line left write-back dirty, so the clean walk adds its own write-back.
  for (uint64_t start = h.cycle; h.apb_read(kRegCtrl) & kCtrlCleanBusy;) {
    if (h.stop() || h.cycle - start > 40000) {
      TB_ERROR("CLEAN_BUSY still set 40,000 cycles after the commit");
      return;
    }
    h.run(20);
  }
  if (h.mem->aw_count != aw + 2)
    TB_ERROR("%llu AXI writes after the commit, expected 2 (the uncached write and the clean walk's write-back)",
             (unsigned long long)(h.mem->aw_count - aw));
}

// COUNTERS
// CNT_ALLOC, CNT_MERGE and the byte counters against counts the testbench knows exactly, and
// CNT_ACQ_STALL against the cycles the acquires were seen waiting.
BZM_TEST(counters_alloc_merge) {
  standard_setup(h);
  h.response_stall = 0.0;
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  for (int group = 0; group < kGroups && !h.stop(); ++group) {
    for (int i = 0; i <= group % 4; ++i) {
      uint64_t line = line_of(kWbBase) + uint64_t(group * 4 + i);
      h.model.track_line(line, false);
      transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, group * 4 + (i & 3));
    }
  }
  for (int group = 0; group < kGroups; ++group) {
    uint32_t count = h.apb_read(reg_cnt_alloc(group));
    if (count != uint32_t(group % 4 + 1))
      TB_ERROR("CNT_ALLOC(%d) %u after %d misses on new lines", group, count, group % 4 + 1);
  }
  if (h.apb_read(kRegCntMerge) != 0) TB_ERROR("CNT_MERGE counts without a merge");

  // one entry held with twelve merged reads
  uint64_t hot = line_of(kWbBase) + 100;
  h.model.track_line(hot, false);
  h.mem->hold_line(hot);
  std::vector<std::pair<int, int>> reads;
  for (int i = 0; i < 12; ++i) {
    int id = 4 * i + 1;
    reads.push_back({id, post(h, kOpRead, kScopeDie, line_addr(hot) + (i & 1 ? 64 : 0), ~0ull, id)});
  }
  h.run(100);
  int acquire = post(h, kOpAcquire, kScopeDie, 0, 0, 60);
  h.run(150);
  h.mem->release_line(hot);
  for (auto& read : reads) result(h, read.first, read.second);
  result(h, 60, acquire);
  h.run(4);
  uint32_t merges = h.apb_read(kRegCntMerge);
  if (merges != 11) TB_ERROR("CNT_MERGE %u, expected 11 reads merged into one entry", merges);
  uint32_t stall = h.apb_read(kRegCntAcqStall);
  uint64_t waited = latency_of(h, 60, acquire);
  if (stall == 0 || stall > waited)
    TB_ERROR("CNT_ACQ_STALL %u for one acquire seen waiting %llu cycles", stall, (unsigned long long)waited);
  h.drain();
  check_counters(h, r_base, w_base);

  // a clear zeroes every counter
  h.apb_write(kRegCntCtrl, 1);
  h.run(2);
  for (uint32_t addr = kRegCntMerge; addr <= kRegCntPoisonDrop; addr += 4)
    if (h.apb_read(addr) != 0) TB_ERROR("counter %03x not cleared by CNT_CTRL", addr);
  for (int group = 0; group < kGroups; ++group)
    if (h.apb_read(reg_cnt_alloc(group)) != 0) TB_ERROR("CNT_ALLOC(%d) not cleared by CNT_CTRL", group);
}

// RELEASES
// Three releases of one requester may be outstanding. A fourth is accepted into the port stage
// and waits there until the first is answered, with the read behind it, and releases are
// answered in acceptance order.
BZM_TEST(release_limit) {
  standard_setup(h);
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 300;
  h.mem->config.aw_ready = 1.0;
  h.mem->config.w_ready = 1.0;
  h.response_stall = 0.0;
  for (int round = 0; round < 3 && !h.stop(); ++round) {
    const int id = 9 + round;
    uint64_t line = line_of(round == 1 ? kUcBase : kWtBase) + 30 + uint64_t(round);
    h.model.track_line(line, false);
    transact(h, kOpWrite, kScopeDevice, line_addr(line), ~0ull, id);
    int tags[4];
    for (int i = 0; i < 4; ++i) {
      if (round == 2 && i == 2) post(h, kOpWrite, kScopeSystem, line_addr(line) + 64, ~0ull, id);
      tags[i] = post(h, kOpRelease, i & 1 ? kScopeSystem : kScopeDevice, 0, 0, id);
    }
    int other = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 40);
    for (int i = 0; i < 4; ++i) result(h, id, tags[i]);
    result(h, 40, other);
    uint64_t first_answer = h.answer_cycle[Harness::key(id, tags[0])];
    for (int i = 0; i < 3; ++i)
      if (h.accept_cycle[Harness::key(id, tags[i])] >= first_answer)
        TB_ERROR("release %d accepted only after the first was answered", i + 1);
    // the read behind the fourth release enters the pipeline only after that release
    if (h.answer_cycle[Harness::key(40, other)] <= first_answer)
      TB_ERROR("the read behind a fourth release answered before the first release was");
    for (int i = 1; i < 4; ++i)
      if (h.answer_cycle[Harness::key(id, tags[i])] <= h.answer_cycle[Harness::key(id, tags[i - 1])])
        TB_ERROR("release %d answered before release %d", i + 1, i);
    h.drain();
  }
}

// A fourth release of one requester waits in the port stage for release room while an acquire
// of another requester is accepted behind it. The acquire has nothing to wait for, so it must
// leave the stage ahead of the release and be answered within 8 cycles of its acceptance, long
// before the first release is answered.
BZM_TEST(acquire_passes_staged_release) {
  standard_setup(h);
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 300;
  h.mem->config.aw_ready = 1.0;
  h.mem->config.w_ready = 1.0;
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  for (int round = 0; round < 2 && !h.stop(); ++round) {
    const int id = 12 + round;
    const int acquirer = 40 + round;
    uint64_t line = line_of(kWtBase) + 40 + uint64_t(round);
    h.model.track_line(line, false);
    transact(h, kOpWrite, kScopeDevice, line_addr(line), ~0ull, id);
    int releases[4];
    for (int i = 0; i < 4; ++i) releases[i] = post(h, kOpRelease, kScopeDevice, 0, 0, id);
    int acquire = post(h, kOpAcquire, round == 0 ? kScopeDevice : kScopeSystem, 0, 0, acquirer);
    expect_error(result(h, acquirer, acquire), false, "acquire");
    for (int i = 0; i < 4; ++i) result(h, id, releases[i]);
    uint64_t first_answer = h.answer_cycle[Harness::key(id, releases[0])];
    uint64_t acquire_accept = h.accept_cycle[Harness::key(acquirer, acquire)];
    if (acquire_accept >= first_answer)
      TB_ERROR("round %d: the acquire was accepted only after the first release was answered", round);
    if (latency_of(h, acquirer, acquire) > 8)
      TB_ERROR("round %d: acquire behind a fourth release answered %llu cycles after acceptance, above 8",
               round, (unsigned long long)latency_of(h, acquirer, acquire));
    h.drain();
  }
}

// FULL QUEUES
// Twenty-four DEVICE acquires wait for a held DEVICE fill, more than the 16 fence slots. A SYSTEM
// acquire with nothing to wait for is still answered within 8 cycles, and releases without
// writes are answered.
BZM_TEST(fence_slots_full) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  uint64_t line = line_of(kWtBase) + 50;
  h.model.track_line(line, false);
  h.mem->hold_line(line);
  int read = post(h, kOpRead, kScopeDevice, line_addr(line), ~0ull, 0);
  h.run(60);
  std::vector<std::pair<int, int>> acquires;
  for (int i = 0; i < 24; ++i) acquires.push_back({4 + i, post(h, kOpAcquire, kScopeDevice, 0, 0, 4 + i)});
  h.run(100);
  int system = post(h, kOpAcquire, kScopeSystem, 0, 0, 40);
  std::vector<std::pair<int, int>> releases;
  for (int i = 0; i < 4; ++i) releases.push_back({44 + i, post(h, kOpRelease, kScopeDevice, 0, 0, 44 + i)});
  h.run(300);
  if (!answered(h, 40, system))
    TB_ERROR("SYSTEM acquire with an empty wait not answered while the fence slots were full");
  else if (latency_of(h, 40, system) > 8)
    TB_ERROR("SYSTEM acquire with an empty wait answered after %llu cycles with the fence slots full",
             (unsigned long long)latency_of(h, 40, system));
  for (auto& acquire : acquires)
    if (answered(h, acquire.first, acquire.second)) TB_ERROR("DEVICE acquire answered while its DEVICE fill was held");
  h.mem->release_line(line);
  result(h, 0, read);
  for (auto& acquire : acquires) result(h, acquire.first, acquire.second);
  for (auto& release : releases) result(h, release.first, release.second);
  h.drain();
}

// Twenty-four write-through writes to different lines against a slow write channel, more than
// the 16 write buffer entries. Every write is answered and every line reads back.
BZM_TEST(write_buffer_full) {
  standard_setup(h);
  h.mem->config.aw_ready = 0.05;
  h.mem->config.latency_min = 300;
  h.mem->config.latency_max = 400;
  std::vector<std::pair<int, int>> writes;
  std::vector<std::vector<uint8_t>> data;
  for (int i = 0; i < 24; ++i) {
    uint64_t line = line_of(i & 1 ? kUcBase : kWtBase) + 70 + uint64_t(i);
    h.model.track_line(line, false);
    data.emplace_back(kChunkBytes);
    for (auto& byte : data.back()) byte = uint8_t(h.rng.next());
    writes.push_back({i, post(h, kOpWrite, kScopeDevice, line_addr(line), ~0ull, i, data.back().data())});
  }
  for (auto& write : writes) expect_error(result(h, write.first, write.second), false, "write against a full write buffer");
  h.mem->config.aw_ready = 0.8;
  for (int i = 0; i < 24; ++i) transact(h, kOpRelease, kScopeDevice, 0, 0, i);
  for (int i = 0; i < 24 && !h.stop(); ++i) {
    uint64_t line = line_of(i & 1 ? kUcBase : kWtBase) + 70 + uint64_t(i);
    Response rsp = transact(h, kOpRead, kScopeSystem, line_addr(line), ~0ull, 40);
    expect_bytes(rsp, ~0ull, data[size_t(i)].data(), "read after a full write buffer");
  }
  h.drain();
}

// RANDOM TRAFFIC AT THE LIMITS
// Few lines, slow memory and a stalled response port fill the entries, targets and replay queue.
BZM_TEST(rand_full_queues) {
  standard_setup(h);
  h.response_stall = 0.5;
  h.request_idle = 0.0;
  h.mem->config.latency_min = 250;
  h.mem->config.latency_max = 400;
  h.mem->config.ar_ready = 0.3;
  Pool pool;
  pool_all_policies(h, pool, 3, 1, true);
  TrafficMix mix;
  mix.max_outstanding = 8;
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();
  run_traffic(h, pool, 12000, 0.01);
}

// Every port ready and no bubbles, then a response port that is almost never ready.
BZM_TEST(rand_stall_extremes) {
  standard_setup(h);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Pool pool;
  pool_all_policies(h, pool, 8, 4, true);
  TrafficMix mix;
  mix.max_outstanding = 6;
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();
  h.request_idle = 0.0;
  h.response_stall = 0.0;
  h.mem->config.ar_ready = 1.0;
  h.mem->config.aw_ready = 1.0;
  h.mem->config.w_ready = 1.0;
  h.mem->config.latency_min = 40;
  h.mem->config.latency_max = 45;
  run_traffic(h, pool, 6000, 0.01);
  h.response_stall = 0.95;
  h.mem->config.ar_ready = 0.05;
  h.mem->config.aw_ready = 0.05;
  h.mem->config.w_ready = 0.05;
  h.mem->config.r_gap = 0.7;
  run_traffic(h, pool, 6000, 0.01);
  if (!h.stop()) check_counters(h, r_base, w_base);
}

// Hot-spot reads while FAIR_PERIOD moves between 0, 1, a few cycles and its largest value.
BZM_TEST(rand_fair_period) {
  standard_setup(h);
  Pool pool;
  add_lines(h, pool, kWbBase, 4, 4, false, 10);
  add_lines(h, pool, kStreamBase, 32, 16, false, 20);
  add_lines(h, pool, kUcBase, 8, 8, false, 40);
  TrafficMix mix;
  mix.read = 80;
  mix.write = 10;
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
  for (uint32_t period : {0u, 1u, 3u, 0xFFFFu, 64u}) {
    h.apb_write(kRegFairPeriod, period);
    h.run(2500);
    if (h.stop()) return;
  }
  h.drain();
}

// Resets under traffic with fill and write errors injected, each followed by a request in the
// first ready cycle.
BZM_TEST(reset_errors_traffic) {
  for (int round = 0; round < 3 && !h.stop(); ++round) {
    standard_setup(h, round);
    Pool pool;
    pool_all_policies(h, pool, 4, 2, true);
    h.mem->config.error_lines.clear();
    for (size_t i = 0; i < pool.local.size(); i += 2) h.mem->config.error_lines.insert(pool.local[i]);
    h.mem->config.read_error = 0.3;
    h.mem->config.write_error = 0.3;
    uint64_t line = pool.local[1];
    Request first = make_request(kOpWrite, kScopeDie, line_addr(line), ~0ull, 5, 33);
    fill_random(h, first);
    if (!reset_under_traffic(h, pool, 500, 2500, {first})) return;
    h.wait_response(5, 33);
    check_first_accept(h, first);
    if (h.apb_read(kRegErrStatus) != 0) TB_ERROR("ERR_STATUS not cleared by reset");
    if (h.apb_read(kRegFwtCtrl) & 0x1F) TB_ERROR("failed-write table not cleared by reset");
    h.drain();
  }
}

// Twenty lines a set in 16 sets, so write hits set dirty bits at T2 while fills and evictions
// update the tags of the same sets and ways.
BZM_TEST(rand_hits_and_fills) {
  standard_setup(h);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Pool pool;
  add_lines(h, pool, kWbBase, 256, 16, false, 80);
  add_lines(h, pool, kWtBase, 64, 16, false, 80);
  TrafficMix mix;
  mix.read = 50;
  mix.write = 45;
  mix.acquire = 3;
  mix.release = 2;
  mix.max_outstanding = 8;
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();
  h.request_idle = 0.0;
  h.response_stall = 0.05;
  h.mem->config.latency_min = 40;
  h.mem->config.latency_max = 120;
  run_traffic(h, pool, 15000, 0.0);
  if (!h.stop()) check_counters(h, r_base, w_base);
}

#include "tests.h"

#include <algorithm>
#include <cmath>

#include "traffic.h"

std::map<std::string, TestFunction>& test_registry() {
  static std::map<std::string, TestFunction> registry;
  return registry;
}

namespace {

void random_run(Harness& h, const std::vector<int>& policies, bool remote, uint64_t cycles,
                const TrafficMix& mix = TrafficMix()) {
  standard_setup(h);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Pool pool;
  int set = 0;
  for (int policy : policies) {
    add_lines(h, pool, policy_base(policy), 12, 4, false, set);
    set += 4;
    if (remote && policy != kPolicyWb) {
      add_lines(h, pool, policy_base(policy), 6, 3, true, set);
      set += 3;
    }
  }
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();
  run_traffic(h, pool, cycles, remote ? 0.01 : 0.0);
  if (!h.stop()) check_counters(h, r_base, w_base);
}

// R and W beats seen by the end of each cycle, so a counter read can be matched cycle for cycle.
class BeatHistory {
 public:
  explicit BeatHistory(Harness& h) : h_(h), first_(h.cycle) {
    h.tick_hook = [this](uint64_t cycle) {
      while (first_ + reads_.size() <= cycle) {
        reads_.push_back(h_.mem->r_beats);
        writes_.push_back(h_.mem->w_beats);
      }
    };
  }
  ~BeatHistory() { h_.tick_hook = nullptr; }
  uint64_t r_beats(uint64_t cycle) const { return at(reads_, cycle); }
  uint64_t w_beats(uint64_t cycle) const { return at(writes_, cycle); }

 private:
  uint64_t at(const std::vector<uint64_t>& beats, uint64_t cycle) const {
    if (cycle < first_ || beats.empty()) {
      TB_ERROR("no beat count recorded for cycle %llu", (unsigned long long)cycle);
      return 0;
    }
    return beats[std::min<size_t>(size_t(cycle - first_), beats.size() - 1)];
  }
  Harness& h_;
  uint64_t first_;
  std::vector<uint64_t> reads_, writes_;
};

}  // namespace

// SMOKE
BZM_TEST(smoke) {
  standard_setup(h);
  uint32_t id = h.apb_read(kRegId);
  if (id != kIdValue) TB_ERROR("ID register %08x, expected %08x", id, kIdValue);
  const int policies[] = {kPolicyWb, kPolicyWt, kPolicyStream, kPolicyUc};
  for (int policy : policies) {
    uint64_t line = line_of(policy_base(policy)) + 5;
    h.model.track_line(line, false);
    uint64_t addr = line_addr(line) + 64;
    Response first = transact(h, kOpRead, kScopeDie, addr, ~0ull, 1);
    expect_error(first, false, "first read");
    uint8_t data[kChunkBytes];
    for (int i = 0; i < kChunkBytes; ++i) data[i] = uint8_t(h.rng.next());
    Response ack = transact(h, kOpWrite, kScopeSystem, addr, ~0ull, 2, data);
    expect_error(ack, false, "write");
    Response second = transact(h, kOpRead, kScopeSystem, addr, ~0ull, 3);
    expect_error(second, false, "read after write");
    expect_bytes(second, ~0ull, data, policy_name(policy));
    if (h.stop()) return;
  }
  h.drain();
}

// RANDOM TRAFFIC, ONE POLICY AT A TIME
BZM_TEST(rand_wb) {
  h.model.expect_no_aw = true;
  random_run(h, {kPolicyWb}, false, 20000);
}

BZM_TEST(rand_wt) { random_run(h, {kPolicyWt}, true, 20000); }

BZM_TEST(rand_stream) { random_run(h, {kPolicyStream}, true, 20000); }

BZM_TEST(rand_uc) { random_run(h, {kPolicyUc}, true, 20000); }

BZM_TEST(rand_mixed) { random_run(h, {kPolicyWb, kPolicyWt, kPolicyStream, kPolicyUc}, true, 40000); }

BZM_TEST(rand_backpressure) {
  h.response_stall = 0.6;
  h.mem->config.ar_ready = 0.3;
  h.mem->config.aw_ready = 0.3;
  h.mem->config.w_ready = 0.3;
  h.mem->config.r_gap = 0.3;
  random_run(h, {kPolicyWb, kPolicyWt, kPolicyStream, kPolicyUc}, true, 30000);
}

// R beats of different IDs interleave, which AXI4 allows.
BZM_TEST(rand_interleave) {
  h.mem->config.interleave = true;
  h.mem->config.latency_min = 40;
  h.mem->config.latency_max = 80;
  random_run(h, {kPolicyWb, kPolicyWt, kPolicyStream, kPolicyUc}, true, 30000);
}

// Reads of one line in every way of two sets, so victims are chosen and dirty lines evicted.
BZM_TEST(rand_evict) {
  standard_setup(h);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Pool pool;
  add_lines(h, pool, kWbBase, 48, 2, false, 7);
  add_lines(h, pool, kWtBase, 12, 1, false, 7);
  TrafficMix mix;
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();
  run_traffic(h, pool, 30000, 0.0);
  if (!h.stop()) check_counters(h, r_base, w_base);
}

// MERGE MODES
BZM_TEST(rand_conservative) {
  standard_setup(h, kModeConservative);
  Pool pool;
  add_lines(h, pool, kWbBase, 12, 4, false);
  add_lines(h, pool, kWtBase, 12, 4, false, 8);
  add_lines(h, pool, kStreamBase, 8, 4, true, 16);
  RandomTraffic traffic(h, pool, TrafficMix());
  traffic.attach();
  run_traffic(h, pool, 20000, 0.01);
}

BZM_TEST(rand_nomerge) {
  standard_setup(h, kModeNoMerge);
  Pool pool;
  add_lines(h, pool, kWbBase, 12, 4, false);
  add_lines(h, pool, kUcBase, 12, 4, false, 8);
  add_lines(h, pool, kWtBase, 8, 4, true, 16);
  RandomTraffic traffic(h, pool, TrafficMix());
  traffic.attach();
  run_traffic(h, pool, 20000, 0.01);
}

// Merge mode and region policies rewritten under traffic (use case 6).
BZM_TEST(rand_mode_change) {
  standard_setup(h);
  Pool pool;
  add_lines(h, pool, kWbBase, 12, 4, false);
  add_lines(h, pool, kWtBase, 12, 4, false, 8);
  add_lines(h, pool, kStreamBase, 8, 4, true, 16);
  RandomTraffic traffic(h, pool, TrafficMix());
  traffic.attach();
  h.generate = true;
  for (int step = 0; step < 12 && !h.stop(); ++step) {
    for (int i = 0; i < 2000 && !h.stop(); ++i) {
      if (h.rng.chance(0.01)) remote_write(h, pool);
      h.tick();
    }
    if (h.rng.chance(0.5)) {
      h.apb_write(kRegCtrl, uint32_t(h.rng.range(0, 2)));
    } else {
      // remote lines stay out of write-back, which is private to the die
      int policy = h.rng.range(0, 3);
      h.program_region(0, kWbBase, kWbBase + kRegionSpan - 1, policy);
      h.program_region(1, kWtBase, kWtBase + kRegionSpan - 1, h.rng.range(1, 3));
    }
  }
  h.drain();
}

// MALFORMED REQUESTS
BZM_TEST(bad_requests) {
  standard_setup(h);
  uint64_t line = line_of(kWbBase) + 3;
  h.model.track_line(line, false);
  uint64_t addr = line_addr(line);
  Response before = transact(h, kOpRead, kScopeDie, addr, ~0ull, 0);
  expect_error(before, false, "first read");

  for (int op = kOpDrop + 1; op < 8; ++op) {
    Response rsp = transact(h, op, kScopeDie, addr, ~0ull, 1);
    expect_error(rsp, true, "unknown op");
    if (rsp.op != kRspReadData) TB_ERROR("unknown op %d answered with op %d, expected READ_DATA", op, rsp.op);
  }
  for (int op = 0; op <= kOpDrop; ++op) {
    Response rsp = transact(h, op, kScopeReserved, addr, ~0ull, 2);
    expect_error(rsp, true, "reserved scope");
  }
  Response empty_read = transact(h, kOpRead, kScopeDie, addr, 0, 3);
  expect_error(empty_read, true, "read with empty mask");
  Response empty_write = transact(h, kOpWrite, kScopeDie, addr, 0, 3);
  expect_error(empty_write, true, "write with empty mask");
  Response empty_drop = transact(h, kOpDrop, kScopeDie, addr, 0, 3);
  expect_error(empty_drop, true, "drop with empty mask");
  Response bad_write = transact(h, kOpWrite, kScopeReserved, addr, ~0ull, 4);
  expect_error(bad_write, true, "write with reserved scope");
  Response unknown_write = transact(h, 5, kScopeDie, addr, ~0ull, 4);
  expect_error(unknown_write, true, "unknown op with data");

  // no effect: the line still reads as before, at every scope
  for (int scope = 0; scope < 3; ++scope) {
    Response after = transact(h, kOpRead, scope, addr, ~0ull, 5);
    expect_error(after, false, "read after malformed requests");
    expect_bytes(after, ~0ull, before.data, "line changed by a malformed request");
  }
  h.drain();
}

// RESET UNDER TRAFFIC
BZM_TEST(reset_mid_traffic) {
  for (int round = 0; round < 3 && !h.stop(); ++round) {
    standard_setup(h);
    Pool pool;
    add_lines(h, pool, kWbBase, 8, 4, false);
    add_lines(h, pool, kWtBase, 8, 4, false, 4);
    add_lines(h, pool, kUcBase, 4, 2, true, 8);

    // reset with requests, fills and writes in flight, and a read waiting for the first ready cycle
    uint64_t line = pool.local[0];
    Request first = make_request(kOpRead, kScopeSystem, line_addr(line), ~0ull, 9, 17);
    if (!reset_under_traffic(h, pool, 300, 3000, {first})) return;
    h.model.track_line(line, false);
    h.wait_response(9, 17);
    check_first_accept(h, first);
    h.drain();
  }
}

// ERRORS ON FILLS
// Sixteen reads merge into one write-back fill that returns SLVERR. Each gets an error, the line's
// sectors stay poisoned, and a full-sector write clears the poison of one of them.
BZM_TEST(err_fill_slverr16) {
  standard_setup(h);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  h.apb_write(kRegIrqEnable, 0xF);
  uint64_t line = line_of(kWbBase) + 40;
  h.model.track_line(line, false);
  h.mem->hold_line(line);
  h.mem->force_read_error(line, kRespSlvErr);
  std::vector<std::pair<int, int>> sent;
  for (int i = 0; i < 16; ++i) {
    int id = i * 4;
    int tag = h.alloc_tag(id);
    h.send(make_request(kOpRead, kScopeDie, line_addr(line) + (i & 1 ? 64 : 0), ~0ull, id, tag));
    sent.push_back({id, tag});
  }
  h.run(300);
  h.mem->release_line(line);
  for (auto& target : sent) {
    Response rsp;
    if (!h.wait_response(target.first, target.second, &rsp)) return;
    expect_error(rsp, true, "merged target of a failed fill");
  }
  if (h.mem->ar_per_line[line] != 1)
    TB_ERROR("%d AXI reads of the line, expected one fill for 16 merged die-scope reads",
             h.mem->ar_per_line[line]);

  uint32_t status = h.apb_read(kRegErrStatus);
  if (!(status & kErrRd)) TB_ERROR("ERR_STATUS %08x lacks RD_ERR after SLVERR", status);
  h.run(2);
  // poisoned sectors answer with error until written whole
  Response poisoned = transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 1);
  expect_error(poisoned, true, "read of a poisoned sector");
  uint8_t data[kChunkBytes];
  for (auto& byte : data) byte = uint8_t(h.rng.next());
  Response write = transact(h, kOpWrite, kScopeDie, line_addr(line), 0xFFFFFFFFull, 2, data);
  expect_error(write, false, "full-sector write to a poisoned sector");
  Response cleared = transact(h, kOpRead, kScopeDie, line_addr(line), 0xFFFFFFFFull, 3);
  expect_error(cleared, false, "read of the rewritten sector");
  expect_bytes(cleared, 0xFFFFFFFFull, data, "rewritten sector");
  Response still = transact(h, kOpRead, kScopeDie, line_addr(line), 0xFFFFFFFF00000000ull, 4);
  expect_error(still, true, "read of a sector still poisoned");

  h.run(2);
  status = h.apb_read(kRegErrStatus);
  h.apb_write(kRegErrStatus, status);
  uint32_t after = h.apb_read(kRegErrStatus);
  if (after & kErrRd) TB_ERROR("ERR_STATUS RD_ERR not cleared by writing 1");
  h.drain();
  check_counters(h, r_base, w_base);
}

// DECERR on a streaming fill reaches the merged targets and poisons nothing.
BZM_TEST(err_fill_decerr_stream) {
  standard_setup(h);
  uint64_t line = line_of(kStreamBase) + 9;
  h.model.track_line(line, false);
  h.mem->hold_line(line);
  h.mem->force_read_error(line, kRespDecErr);
  std::vector<std::pair<int, int>> sent;
  for (int i = 0; i < 6; ++i) {
    int id = 3 + i;
    int tag = h.alloc_tag(id);
    h.send(make_request(kOpRead, kScopeDevice, line_addr(line), 0xFFull << (8 * i), id, tag));
    sent.push_back({id, tag});
  }
  h.run(200);
  h.mem->release_line(line);
  int errors = 0;
  for (auto& target : sent) {
    Response rsp;
    if (!h.wait_response(target.first, target.second, &rsp)) return;
    errors += rsp.error;
  }
  if (errors == 0) TB_ERROR("no read of the failed streaming fill got an error");
  h.run(10);
  Response later = transact(h, kOpRead, kScopeDevice, line_addr(line), ~0ull, 20);
  expect_error(later, false, "streaming read after a failed no-allocate fill");
  h.drain();
}

// WRITE RESPONSE ERRORS
BZM_TEST(err_bresp) {
  standard_setup(h);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  h.apb_write(kRegIrqEnable, kErrWr);
  uint64_t line = line_of(kWtBase) + 77;
  h.model.track_line(line, false);
  h.mem->force_write_error(line, kRespSlvErr);
  uint8_t data[kChunkBytes];
  for (auto& byte : data) byte = uint8_t(h.rng.next());
  transact(h, kOpWrite, kScopeSystem, line_addr(line), ~0ull, 6, data);
  Response release = transact(h, kOpRelease, kScopeSystem, 0, 0, 6);
  expect_error(release, true, "release after a write whose B failed");
  h.run(4);

  uint32_t status = h.apb_read(kRegErrStatus);
  if (!(status & kErrWr)) TB_ERROR("ERR_STATUS %08x lacks WR_ERR after a BRESP error", status);
  uint32_t in_table = h.apb_read(kRegFwtCtrl) & 0x1F;
  if (in_table != 1) TB_ERROR("FWT_CTRL reports %u lines in the failed-write table, expected 1", in_table);
  uint64_t reads_before = h.mem->ar_per_line[line];
  Response missed = transact(h, kOpRead, kScopeSystem, line_addr(line), ~0ull, 7);
  expect_error(missed, true, "read that misses on a line in the failed-write table");
  if (h.mem->ar_per_line[line] != reads_before)
    TB_ERROR("read of a line in the failed-write table went downstream");

  // the specification gives no latency for the clear, so allow a few cycles
  h.apb_write(kRegFwtCtrl, 1);
  h.run(8);
  in_table = h.apb_read(kRegFwtCtrl) & 0x1F;
  if (in_table != 0) TB_ERROR("failed-write table holds %u lines after clear", in_table);
  Response after = transact(h, kOpRead, kScopeSystem, line_addr(line), ~0ull, 8);
  expect_error(after, false, "read after the failed-write table was cleared");
  h.apb_write(kRegErrStatus, kErrWr);
  if (h.apb_read(kRegErrStatus) & kErrWr) TB_ERROR("WR_ERR not cleared by writing 1");
  h.drain();
  check_counters(h, r_base, w_base);
}

// Random traffic with SLVERR, DECERR and BRESP errors injected on a third of the lines.
BZM_TEST(rand_errors) {
  standard_setup(h);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Pool pool;
  add_lines(h, pool, kWbBase, 12, 4, false);
  add_lines(h, pool, kWtBase, 12, 4, false, 4);
  add_lines(h, pool, kUcBase, 6, 3, true, 8);
  for (size_t i = 0; i < pool.local.size(); i += 3) h.mem->config.error_lines.insert(pool.local[i]);
  h.mem->config.error_lines.insert(pool.remote[0]);
  h.mem->config.read_error = 0.2;
  h.mem->config.write_error = 0.2;
  RandomTraffic traffic(h, pool, TrafficMix());
  traffic.attach();
  run_traffic(h, pool, 20000, 0.01);
  if (!h.stop()) check_counters(h, r_base, w_base);
}

// CORNER CASES
// A partial write lands on a sector whose fill is in flight.
BZM_TEST(partial_write_on_fill) {
  standard_setup(h);
  uint64_t line = line_of(kWbBase) + 21;
  h.model.track_line(line, false);
  h.mem->hold_line(line);
  int tag = h.alloc_tag(10);
  h.send(make_request(kOpRead, kScopeDevice, line_addr(line), ~0ull, 10, tag));
  h.run(50);
  uint8_t data[kChunkBytes];
  for (auto& byte : data) byte = uint8_t(h.rng.next());
  int write_tag = h.alloc_tag(11);
  Request write = make_request(kOpWrite, kScopeDie, line_addr(line), 0x00FF00F0ull, 11, write_tag);
  std::memcpy(write.data, data, kChunkBytes);
  h.send(write);
  h.run(100);
  h.mem->release_line(line);
  h.wait_response(10, tag);
  h.wait_response(11, write_tag);
  Response after = transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 12);
  expect_bytes(after, 0x00FF00F0ull, data, "partial write merged into a fill");
  uint8_t memory[kChunkBytes];
  for (int i = 0; i < kChunkBytes; ++i) memory[i] = h.mem->peek(line_addr(line) + uint64_t(i));
  expect_bytes(after, ~0x00FF00F0ull, memory, "fill bytes around a partial write");
  h.drain();
}

// Every way of a set is pinned by pending fills, so a seventeenth line of the set must wait.
BZM_TEST(pinned_set) {
  standard_setup(h);
  std::vector<uint64_t> lines;
  for (int way = 0; way < 17; ++way) {
    uint64_t line = line_of(kWbBase) + 100 + uint64_t(way) * kSets;
    h.model.track_line(line, false);
    lines.push_back(line);
  }
  for (int way = 0; way < 16; ++way) {
    uint8_t data[kChunkBytes];
    for (auto& byte : data) byte = uint8_t(h.rng.next());
    transact(h, kOpWrite, kScopeDie, line_addr(lines[size_t(way)]), ~0ull, way, data);
  }
  // new lines of the same set, each fill held
  std::vector<uint64_t> fresh;
  for (int way = 0; way < 17; ++way) {
    uint64_t line = line_of(kWbBase) + 100 + uint64_t(way + 17) * kSets;
    h.model.track_line(line, false);
    fresh.push_back(line);
    h.mem->hold_line(line);
  }
  std::vector<std::pair<int, int>> sent;
  for (int way = 0; way < 17; ++way) {
    int id = 20 + way;
    int tag = h.alloc_tag(id);
    h.send(make_request(kOpRead, kScopeDie, line_addr(fresh[size_t(way)]), ~0ull, id, tag));
    sent.push_back({id, tag});
  }
  h.run(600);
  int early = 0;
  for (auto& target : sent) early += h.answers.count(Harness::key(target.first, target.second));
  if (early) TB_ERROR("%d reads answered while all fills of the set were held", early);
  for (uint64_t line : fresh) h.mem->release_line(line);
  for (auto& target : sent) h.wait_response(target.first, target.second);
  // the first sixteen lines were evicted, so their data must come back from memory
  for (int way = 0; way < 16; ++way) transact(h, kOpRead, kScopeSystem, line_addr(lines[size_t(way)]), ~0ull, 50);
  h.drain();
}

// The target table fills (512 targets on four entries) while MSHR entries are free.
BZM_TEST(target_table_full) {
  standard_setup(h);
  std::vector<uint64_t> lines;
  for (int i = 0; i < 4; ++i) {
    uint64_t line = line_of(kWbBase) + 200 + uint64_t(i);
    h.model.track_line(line, false);
    h.mem->hold_line(line);
    lines.push_back(line);
  }
  uint64_t other = line_of(kWbBase) + 300;
  h.model.track_line(other, false);
  std::vector<std::pair<int, int>> sent;
  for (int i = 0; i < 600; ++i) {
    int id = i % kRequesters;
    int tag = h.alloc_tag(id);
    uint64_t line = lines[size_t(i % 4)];
    h.send(make_request(kOpRead, kScopeDie, line_addr(line) + (i & 4 ? 64 : 0), ~0ull, id, tag));
    sent.push_back({id, tag});
  }
  int tag = h.alloc_tag(63);
  h.send(make_request(kOpRead, kScopeDie, line_addr(other), ~0ull, 63, tag));
  sent.push_back({63, tag});
  h.run(1500);
  for (uint64_t line : lines) h.mem->release_line(line);
  for (auto& target : sent) h.wait_response(target.first, target.second, nullptr, 50000);
  for (uint64_t line : lines)
    if (h.mem->ar_per_line[line] != 1)
      TB_ERROR("line %llx read %d times downstream, expected once", (unsigned long long)line,
               h.mem->ar_per_line[line]);
  h.drain();
}

// REGISTERS
BZM_TEST(registers) {
  h.reset_slice();
  struct ResetValue {
    uint32_t addr, value, mask;
  };
  const ResetValue values[] = {{kRegId, kIdValue, ~0u},          {kRegCtrl, 0, 0x33},
                               {kRegFairPeriod, kFairPeriodReset, 0xFFFF},
                               {kRegErrStatus, 0, 0xF},          {kRegIrqEnable, 0, 0xF},
                               {kRegFwtCtrl, 0, 0x1F},           {kRegCntMerge, 0, ~0u},
                               {kRegCntRdBytesLo, 0, ~0u},       {kRegCntRdBytesHi, 0, ~0u},
                               {kRegCntRdErr, 0, ~0u},           {kRegCntWrErr, 0, ~0u},
                               {kRegCntPoisonDrop, 0, ~0u}};
  for (const auto& value : values) {
    bool slverr = false;
    uint32_t read = h.apb_read(value.addr, &slverr);
    if (slverr) TB_ERROR("PSLVERR on mapped register %03x", value.addr);
    if ((read & value.mask) != value.value)
      TB_ERROR("register %03x reads %08x after reset, expected %08x", value.addr, read, value.value);
  }
  for (int region = 0; region < kRegions; ++region) {
    uint32_t ctrl = h.apb_read(region_reg(region, kRegRegionCtrl));
    if (ctrl & 1) TB_ERROR("region %d enabled after reset", region);
  }
  h.apb_write(kRegCtrl, 0x21);
  h.apb_write(kRegFairPeriod, 1000);
  h.apb_write(kRegIrqEnable, 0x5);
  h.program_region(6, 0x123456789000ull, 0x12345678AFFFull, kPolicyUc);
  const uint32_t checked[] = {kRegCtrl, kRegFairPeriod, kRegIrqEnable, region_reg(6, kRegRegionCtrl)};
  for (uint32_t addr : checked) {
    uint32_t expected, mask;
    h.model.register_readback(addr, expected, mask);
    uint32_t read = h.apb_read(addr);
    if ((read & mask) != (expected & mask))
      TB_ERROR("register %03x reads %08x, expected %08x", addr, read, expected);
  }
  const uint32_t unmapped[] = {0x01C, 0x044, 0x07C, 0x0C0, 0x0FC, 0x114, 0x1F4, 0x200, 0xFFC};
  for (uint32_t addr : unmapped) {
    bool slverr = false;
    h.apb_read(addr, &slverr);
    if (!slverr) TB_ERROR("no PSLVERR on unmapped address %03x", addr);
  }
  // a read proves the port still works after the register traffic
  uint64_t line = line_of(0x123456789000ull);
  h.model.track_line(line, false);
  transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 1);
  h.drain();
}

// USE CASE 1, STREAMING MISSES AT MEMORY BANDWIDTH
BZM_TEST(uc1_stream_bw) {
  standard_setup(h);
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 128;
  h.mem->config.w_ready = 1.0;
  h.mem->config.aw_ready = 1.0;
  h.request_idle = 0.0;
  h.response_stall = 0.0;
  Pool pool;
  for (int i = 0; i < 4096; ++i) {
    uint64_t line = line_of(kStreamBase) + uint64_t(i) * 3 % 8192;
    h.model.track_line(line, false);
    pool.local.push_back(line);
  }
  TrafficMix mix;
  mix.read = 1;
  mix.write = 0;
  mix.acquire = 0;
  mix.release = 0;
  mix.bad = 0;
  mix.sector_reads = true;
  mix.max_outstanding = 8;
  mix.scope_max = kScopeDie;
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();
  h.apb_write(kRegCntCtrl, 1);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  BeatHistory history(h);
  h.run(4);
  h.generate = true;
  const uint64_t window = 200000;
  uint64_t counter_from = h.cycle - 2;  // a counter read returns the events up to two cycles before its setup
  uint64_t counter_base = h.read_counter64(kRegCntRdBytesLo);
  uint64_t start = h.cycle;
  while (h.cycle < start + window && !h.stop()) h.tick();
  uint64_t beats = h.mem->r_beats - r_base;
  uint64_t counter_to = h.cycle - 2;
  uint64_t counter_bytes = h.read_counter64(kRegCntRdBytesLo) - counter_base;
  if (h.stop()) {
    std::printf("UC1 read bandwidth: not measured, the run stopped at cycle %llu\n", (unsigned long long)h.cycle);
    return;
  }
  h.drain();
  double bandwidth = double(beats) / double(window);
  double counted = double(counter_bytes) / 32.0 / double(counter_to - counter_from);
  uint64_t seen = history.r_beats(counter_to) - history.r_beats(counter_from);
  std::printf("UC1 read bandwidth: %.4f of one R beat per cycle over %llu cycles (target >= 0.90) %s\n",
              bandwidth, (unsigned long long)window, bandwidth >= 0.90 ? "MET" : "MISSED");
  std::printf("UC1 read bandwidth from CNT_RD_BYTES: %.4f over cycles %llu to %llu (%llu bytes, testbench %llu)\n",
              counted, (unsigned long long)counter_from + 1, (unsigned long long)counter_to,
              (unsigned long long)counter_bytes, (unsigned long long)(32 * seen));
  if (bandwidth < 0.90) TB_ERROR("use case 1 read bandwidth %.4f below 0.90", bandwidth);
  if (counter_bytes != 32 * seen)
    TB_ERROR("CNT_RD_BYTES rose by %llu over the window, the testbench saw %llu R beats (%llu bytes)",
             (unsigned long long)counter_bytes, (unsigned long long)seen, (unsigned long long)(32 * seen));
  check_counters(h, r_base, w_base);
}

// USE CASE 5, ALL HITS WITH 25% PARTIAL WRITES
BZM_TEST(uc5_hit_rate) {
  standard_setup(h);
  h.request_idle = 0.0;
  h.response_stall = 0.0;
  Pool pool;
  add_lines(h, pool, kWbBase, 256, 128, false);
  h.model.expect_no_aw = true;
  for (size_t i = 0; i < pool.local.size(); ++i)
    for (int half = 0; half < 2; ++half) {
      int id = int(i % kRequesters);
      int tag;
      while (((tag = h.alloc_tag(id)) < 0 || h.outstanding(id) >= 4) && !h.stop()) h.tick();
      if (h.stop()) return;
      Request req = make_request(kOpWrite, kScopeDie, line_addr(pool.local[i]) + uint64_t(half) * 64, ~0ull, id, tag);
      fill_random(h, req);
      h.send(req);
      while (h.queued() > 8 && !h.stop()) h.tick();
    }
  h.drain();
  TrafficMix mix;
  mix.read = 50;
  mix.write = 50;
  mix.acquire = 0;
  mix.release = 0;
  mix.bad = 0;
  mix.partial = 0.5;
  mix.max_outstanding = 8;
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();
  BeatHistory history(h);
  h.generate = true;
  h.run(2000);
  uint64_t counter_from = h.cycle - 2;
  uint64_t read_base = h.read_counter64(kRegCntRdBytesLo), write_base = h.read_counter64(kRegCntWrBytesLo);
  uint64_t accepted_base = h.accepted;
  const uint64_t window = 20000;
  h.run(window);
  double rate = double(h.accepted - accepted_base) / double(window);
  uint64_t counter_to = h.cycle - 2;
  uint64_t read_bytes = h.read_counter64(kRegCntRdBytesLo) - read_base;
  uint64_t write_bytes = h.read_counter64(kRegCntWrBytesLo) - write_base;
  if (h.stop()) {
    std::printf("UC5 accepted requests per cycle: not measured, the run stopped at cycle %llu\n",
                (unsigned long long)h.cycle);
    return;
  }
  h.drain();
  // the write counter is read 4 cycles after the read counter
  uint64_t r_seen = history.r_beats(counter_to) - history.r_beats(counter_from);
  uint64_t w_seen = history.w_beats(counter_to + 4) - history.w_beats(counter_from + 4);
  std::printf("UC5 accepted requests per cycle on all-hit traffic: %.4f over %llu cycles (target >= 0.95) %s\n",
              rate, (unsigned long long)window, rate >= 0.95 ? "MET" : "MISSED");
  std::printf("UC5 downstream bytes in the window from CNT_RD_BYTES and CNT_WR_BYTES: %llu read, %llu written "
              "(testbench %llu and %llu)\n",
              (unsigned long long)read_bytes, (unsigned long long)write_bytes, (unsigned long long)(32 * r_seen),
              (unsigned long long)(32 * w_seen));
  if (rate < 0.95) TB_ERROR("use case 5 rate %.4f below 0.95", rate);
  if (read_bytes != 32 * r_seen || write_bytes != 32 * w_seen)
    TB_ERROR("byte counters disagree with the testbench's count of R and W beats over the window");
}

// An acquire is accepted in the cycles around the return of the fill it must wait for.
BZM_TEST(acquire_at_fill_return) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 60;
  for (int offset = -4; offset <= 4 && !h.stop(); ++offset) {
    uint64_t line = line_of(kWtBase) + 400 + uint64_t(offset + 4) * 3;
    h.model.track_line(line, false);
    int tag = h.alloc_tag(1);
    h.send(make_request(kOpRead, kScopeSystem, line_addr(line), ~0ull, 1, tag));
    while (!h.accept_cycle.count(Harness::key(1, tag)) && !h.stop()) h.tick();
    uint64_t ar_seen = h.mem->ar_count;
    while (h.mem->ar_count == ar_seen && !h.stop()) h.tick();
    // the four beats end about 64 cycles after the AR
    h.run(uint64_t(60 + 3 + offset - 1));
    Response ack = transact(h, kOpAcquire, kScopeSystem, 0, 0, 2);
    expect_error(ack, false, "acquire");
    h.wait_response(1, tag);
    h.drain();
  }
}

// USE CASE 2, ACQUIRE LATENCY AND FLAG HAND-OFF
BZM_TEST(uc2_acquire_latency) {
  for (int mode : {kModeScoped, kModeConservative}) {
    standard_setup(h, mode);
    h.response_stall = 0.0;
    h.request_idle = 0.0;
    std::vector<std::pair<int, int>> held;
    for (int i = 0; i < 8; ++i) {
      uint64_t line = line_of(kWbBase) + 600 + uint64_t(i);
      h.model.track_line(line, false);
      h.mem->hold_line(line);
      int tag = h.alloc_tag(i);
      h.send(make_request(kOpRead, kScopeDie, line_addr(line), ~0ull, i, tag));
      held.push_back({i, tag});
    }
    h.run(100);
    int tag = h.alloc_tag(40);
    h.send(make_request(kOpAcquire, kScopeDevice, 0, 0, 40, tag));
    h.run(300);
    for (int i = 0; i < 8; ++i) h.mem->release_line(line_of(kWbBase) + 600 + uint64_t(i));
    h.wait_response(40, tag);
    for (auto& read : held) h.wait_response(read.first, read.second);
    uint64_t accepted = h.accept_cycle[Harness::key(40, tag)];
    uint64_t latency = h.answer_cycle[Harness::key(40, tag)] - accepted;
    uint32_t stall = h.apb_read(kRegCntAcqStall);
    h.drain();
    if (h.stop()) {
      std::printf("UC2 acquire latency: not measured, the run stopped at cycle %llu\n", (unsigned long long)h.cycle);
      return;
    }
    if (mode == kModeScoped) {
      std::printf("UC2 device acquire with only die fills pending: answered %llu cycles after acceptance "
                  "(target <= 8) %s\n",
                  (unsigned long long)latency, latency <= 8 ? "MET" : "MISSED");
      if (latency > 8) TB_ERROR("use case 2 acquire latency %llu above 8 cycles", (unsigned long long)latency);
    } else {
      std::printf("UC2 conservative mode: same acquire answered after %llu cycles, CNT_ACQ_STALL %u\n",
                  (unsigned long long)latency, stall);
    }
  }
}

// Producers write data and a flag remotely and release; consumers poll, acquire and read the data.
BZM_TEST(uc2_flag_handoff) {
  standard_setup(h);
  uint64_t flag_line = line_of(kWtBase) + 700;
  std::vector<uint64_t> data_lines;
  h.model.track_line(flag_line, true);
  for (int i = 0; i < 4; ++i) {
    data_lines.push_back(line_of(kWtBase) + 710 + uint64_t(i));
    h.model.track_line(data_lines.back(), true);
  }
  int stale = 0;
  for (int round = 0; round < 12 && !h.stop(); ++round) {
    int scope = h.rng.chance(0.5) ? kScopeDevice : kScopeSystem;
    int consumer = h.rng.range(0, 63);
    // warm the consumer's view of the data so a stale copy is present
    for (uint64_t line : data_lines) transact(h, kOpRead, scope, line_addr(line), ~0ull, consumer);
    uint8_t value = uint8_t(round + 1);
    for (uint64_t line : data_lines)
      for (int b = 0; b < 64; ++b) h.mem->remote_write(h.cycle, line_addr(line) + uint64_t(b), value, scope);
    h.mem->remote_write(h.cycle, line_addr(flag_line), value, scope);
    h.tick();
    for (int poll = 0; poll < 200; ++poll) {
      Response flag = transact(h, kOpRead, scope, line_addr(flag_line), 1, consumer);
      if (!flag.error && flag.data[0] == value) break;
      transact(h, kOpAcquire, scope, 0, 0, consumer);
    }
    transact(h, kOpAcquire, scope, 0, 0, consumer);
    for (uint64_t line : data_lines) {
      Response data = transact(h, kOpRead, scope, line_addr(line), ~0ull, consumer);
      for (int b = 0; b < 64; ++b)
        if (data.data[b] != value) {
          ++stale;
          break;
        }
    }
  }
  h.drain();
  if (h.stop()) {
    std::printf("UC2 flag hand-off: not measured, the run stopped at cycle %llu\n", (unsigned long long)h.cycle);
    return;
  }
  std::printf("UC2 flag hand-off: %d stale data reads after acquire (target 0)\n", stale);
  if (stale) TB_ERROR("%d stale reads after an acquire that followed the release", stale);
}

// USE CASE 3, 64 REQUESTERS ON 8 HOT LINES
BZM_TEST(uc3_hot_merge) {
  standard_setup(h);
  Pool pool;
  add_lines(h, pool, kWbBase, 8, 8, false, 50);
  TrafficMix mix;
  mix.read = 1;
  mix.write = 0;
  mix.acquire = 0;
  mix.release = 0;
  mix.bad = 0;
  mix.max_outstanding = 8;
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();
  h.mem->config.latency_min = 200;
  run_traffic(h, pool, 8000, 0.0);
  if (h.stop()) {
    std::printf("UC3 hot lines: not measured, the run stopped at cycle %llu\n", (unsigned long long)h.cycle);
    return;
  }
  int worst = 0;
  for (uint64_t line : pool.local)
    for (int scope = 0; scope < 3; ++scope) worst = std::max(worst, h.mem->ar_per_line_scope[{line, scope}]);
  std::printf("UC3 hot lines: at most %d downstream reads per line and scope (target <= 1) %s\n", worst,
              worst <= 1 ? "MET" : "MISSED");
  if (worst > 1) TB_ERROR("a hot line was read %d times downstream at one scope and epoch", worst);
}

// Staged base and limit take effect only with the REGION_CTRL write.
BZM_TEST(region_commit) {
  standard_setup(h);
  uint64_t page_a = 0x000000900000ull, page_b = 0x000000A00000ull;
  uint64_t line_a = line_of(page_a), line_b = line_of(page_b);
  h.model.track_line(line_a, false);
  h.model.track_line(line_b, false);
  h.program_region(5, page_a, page_a + 0xFFF, kPolicyUc);
  uint64_t aw = h.mem->aw_count;
  transact(h, kOpWrite, kScopeDie, line_addr(line_a), ~0ull, 1);
  h.drain();
  if (h.mem->aw_count != aw + 1) TB_ERROR("uncached write produced %llu AXI writes, expected 1",
                                          (unsigned long long)(h.mem->aw_count - aw));
  // stage page B without committing
  h.apb_write(region_reg(5, kRegRegionBaseLo), uint32_t(page_b));
  h.apb_write(region_reg(5, kRegRegionLimitLo), uint32_t(page_b + 0xFFF));
  uint32_t staged = h.apb_read(region_reg(5, kRegRegionBaseLo));
  if (staged != uint32_t(page_b)) TB_ERROR("REGION_BASE_LO reads %08x, expected the staged %08x", staged, uint32_t(page_b));
  aw = h.mem->aw_count;
  transact(h, kOpWrite, kScopeDie, line_addr(line_b), ~0ull, 2);
  transact(h, kOpWrite, kScopeDie, line_addr(line_a), ~0ull, 3);
  h.drain();
  if (h.mem->aw_count != aw + 1)
    TB_ERROR("with base staged only, %llu AXI writes, expected 1 (page A still uncached)",
             (unsigned long long)(h.mem->aw_count - aw));
  // Page B leaves write-back, so the clean walk writes back the dirty line of write 2.
  aw = h.mem->aw_count;
  h.apb_write(region_reg(5, kRegRegionCtrl), 1u | uint32_t(kPolicyUc) << 4);
  for (uint64_t start = h.cycle; h.apb_read(kRegCtrl) & kCtrlCleanBusy;) {
    if (h.stop() || h.cycle - start > 40000) {
      TB_ERROR("CLEAN_BUSY still set 40,000 cycles after page B left write-back");
      return;
    }
    h.run(20);
  }
  if (h.mem->aw_count != aw + 1)
    TB_ERROR("the clean walk after the commit produced %llu AXI writes, expected 1 for the dirty line of page B",
             (unsigned long long)(h.mem->aw_count - aw));
  aw = h.mem->aw_count;
  transact(h, kOpWrite, kScopeDie, line_addr(line_b) + 64, ~0ull, 4);
  h.drain();
  if (h.mem->aw_count != aw + 1) TB_ERROR("after the commit a write to page B produced %llu AXI writes, expected 1",
                                          (unsigned long long)(h.mem->aw_count - aw));
  // read-only and write-only registers
  bool slverr = false;
  h.apb_write(kRegId, 0, &slverr);
  if (!slverr) TB_ERROR("no PSLVERR on a write to ID");
  if (h.apb_read(kRegId) != kIdValue) TB_ERROR("ID changed by a write");
  h.apb_write(kRegCntRdBytesLo, 5, &slverr);
  if (!slverr) TB_ERROR("no PSLVERR on a write to CNT_RD_BYTES_LO");
  uint32_t cnt_ctrl = h.apb_read(kRegCntCtrl, &slverr);
  if (cnt_ctrl != 0 || slverr) TB_ERROR("CNT_CTRL reads %08x (PSLVERR %d), expected 0 without error", cnt_ctrl, slverr);
  uint32_t unmapped = h.apb_read(0x044, &slverr);
  if (unmapped != 0 || !slverr) TB_ERROR("unmapped read returned %08x (PSLVERR %d), expected 0 with error", unmapped, slverr);
}

// Seventeen lines fail their writes; the table holds sixteen and FWT_FULL is raised.
BZM_TEST(err_fwt_full) {
  standard_setup(h);
  for (int i = 0; i < 17; ++i) {
    uint64_t line = line_of(kUcBase) + 800 + uint64_t(i);
    h.model.track_line(line, false);
    h.mem->force_write_error(line, i & 1 ? kRespDecErr : kRespSlvErr);
    transact(h, kOpWrite, kScopeDevice, line_addr(line), ~0ull, i);
  }
  Response release = transact(h, kOpRelease, kScopeDevice, 0, 0, 3);
  expect_error(release, true, "release after a failed write");
  h.drain();
  uint32_t lines = h.apb_read(kRegFwtCtrl) & 0x1F;
  if (lines != 16) TB_ERROR("failed-write table holds %u lines, expected 16", lines);
  uint32_t status = h.apb_read(kRegErrStatus);
  if ((status & (kErrWr | kErrFwtFull)) != (kErrWr | kErrFwtFull))
    TB_ERROR("ERR_STATUS %08x, expected WR_ERR and FWT_FULL", status);
  if (h.apb_read(kRegCntWrErr) != 17) TB_ERROR("CNT_WR_ERR is not 17");
  h.apb_write(kRegFwtCtrl, 1);
  h.run(8);
  if (h.apb_read(kRegFwtCtrl) & 0x1F) TB_ERROR("failed-write table not empty after clear");
}

// A poisoned dirty sector is dropped at eviction and counted.
BZM_TEST(err_poison_drop) {
  standard_setup(h);
  h.apb_write(kRegIrqEnable, kErrPoisonDrop);
  uint64_t line = line_of(kWbBase) + 900 % kSets;
  h.model.track_line(line, false);
  h.mem->force_read_error(line, kRespSlvErr);
  Response failed = transact(h, kOpWrite, kScopeDie, line_addr(line), 0xFF, 2);
  expect_error(failed, true, "partial write whose fill failed");
  uint64_t aw = h.mem->aw_count;
  for (int way = 1; way <= 20; ++way) {
    uint64_t other = line + uint64_t(way) * kSets;
    h.model.track_line(other, false);
    transact(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 3);
  }
  h.drain();
  uint32_t drops = h.apb_read(kRegCntPoisonDrop);
  if (drops != 1) TB_ERROR("CNT_POISON_DROP %u, expected 1", drops);
  if (!(h.apb_read(kRegErrStatus) & kErrPoisonDrop)) TB_ERROR("ERR_STATUS lacks POISON_DROP");
  if (h.mem->aw_count != aw) TB_ERROR("the poisoned line was written downstream at eviction");
  Response again = transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 4);
  expect_error(again, false, "read after the poisoned line was evicted");
  h.drain();
}

// Byte counters after each single write-through or uncached write and each read.
BZM_TEST(counters_exact) {
  standard_setup(h);
  Pool pool;
  add_lines(h, pool, kWtBase, 8, 8, false, 30);
  add_lines(h, pool, kUcBase, 8, 8, false, 30);
  RandomTraffic traffic(h, pool, TrafficMix());
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  for (int step = 0; step < 200 && !h.stop(); ++step) {
    uint64_t line = h.rng.pick(pool.local);
    uint64_t addr = line_addr(line) + (h.rng.chance(0.5) ? 64 : 0);
    bool write = h.rng.chance(0.6);
    uint64_t mask = traffic.random_mask(h.rng.chance(0.7));
    transact(h, write ? kOpWrite : kOpRead, h.rng.range(0, 2), addr, mask, step % kRequesters);
    h.drain();
    h.run(4);
    uint64_t wr = h.read_counter64(kRegCntWrBytesLo), rd = h.read_counter64(kRegCntRdBytesLo);
    uint64_t expect_wr = 32 * (h.mem->w_beats - w_base), expect_rd = 32 * (h.mem->r_beats - r_base);
    if (wr != expect_wr || rd != expect_rd)
      TB_ERROR("after %s of %llx mask %016llx: CNT_WR_BYTES %llu (expected %llu), CNT_RD_BYTES %llu (expected %llu)",
               write ? "write" : "read", (unsigned long long)addr, (unsigned long long)mask,
               (unsigned long long)wr, (unsigned long long)expect_wr, (unsigned long long)rd,
               (unsigned long long)expect_rd);
  }
  h.drain();
}

// RELEASES AGAINST QUEUED WRITES
// A write that waits in the replay queue behind a held fill is still counted by a later release
// of its requester.
BZM_TEST(release_queued_write) {
  standard_setup(h);
  for (int gap = 0; gap <= 8 && !h.stop(); ++gap) {
    uint64_t line = line_of(gap & 1 ? kStreamBase : kWtBase) + 901 + uint64_t(gap);
    h.model.track_line(line, false);
    h.mem->hold_line(line);
    int read_tag = h.alloc_tag(5);
    h.send(make_request(kOpRead, kScopeDie, line_addr(line), ~0ull, 5, read_tag));
    h.run(30);
    int first = h.alloc_tag(9);
    h.send(make_request(kOpRelease, kScopeDevice, 0, 0, 9, first));
    h.run(uint64_t(gap));
    int write_tag = h.alloc_tag(9);
    Request write = make_request(kOpWrite, kScopeDevice, line_addr(line), ~0ull, 9, write_tag);
    fill_random(h, write);
    h.send(write);
    int second = h.alloc_tag(9);
    h.send(make_request(kOpRelease, kScopeDevice, 0, 0, 9, second));
    h.run(300);
    if (h.answers.count(Harness::key(9, second)))
      TB_ERROR("release answered while its requester's earlier write waited behind a held fill (gap %d)", gap);
    h.mem->release_line(line);
    h.wait_response(9, second);
    h.drain();
  }
}

// A write accepted while a release waits behind its requester's earlier release belongs to the
// next release, which must carry the write's BRESP error.
BZM_TEST(release_error_attribution) {
  standard_setup(h);
  h.mem->config.latency_min = 300;
  h.mem->config.latency_max = 300;
  uint64_t slow_line = line_of(kUcBase) + 910, bad_line = line_of(kUcBase) + 911;
  h.model.track_line(slow_line, false);
  h.model.track_line(bad_line, false);
  h.mem->force_write_error(bad_line, kRespSlvErr);
  transact(h, kOpWrite, kScopeDevice, line_addr(slow_line), ~0ull, 9);
  int release0 = h.alloc_tag(9);
  h.send(make_request(kOpRelease, kScopeDevice, 0, 0, 9, release0));
  int release1 = h.alloc_tag(9);
  h.send(make_request(kOpRelease, kScopeDevice, 0, 0, 9, release1));
  h.run(20);
  int write_tag = h.alloc_tag(9);
  Request write = make_request(kOpWrite, kScopeDevice, line_addr(bad_line), ~0ull, 9, write_tag);
  fill_random(h, write);
  h.send(write);
  h.run(20);
  int release2 = h.alloc_tag(9);
  h.send(make_request(kOpRelease, kScopeDevice, 0, 0, 9, release2));
  Response first, second, third;
  h.wait_response(9, release0, &first);
  h.wait_response(9, release1, &second);
  h.wait_response(9, release2, &third);
  expect_error(first, false, "release before the failing write");
  expect_error(second, false, "release accepted before the failing write");
  expect_error(third, true, "release accepted after the failing write");
  h.drain();
}

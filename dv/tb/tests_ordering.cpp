#include <algorithm>

#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kSwitchBase = 0x000000500000ull;  // region 5, starts write-back
constexpr uint64_t kLowSector = 0x00000000FFFFFFFFull;
constexpr uint64_t kHighSector = 0xFFFFFFFF00000000ull;

// Writes every byte of `mask` remotely with a value that differs from memory, released at `scope`.
void remote_chunk(Harness& h, uint64_t addr, uint64_t mask, int scope, uint8_t* written) {
  for (int i = 0; i < kChunkBytes; ++i) {
    uint8_t old = h.mem->peek(addr + uint64_t(i));
    written[i] = old;
    if (!(mask >> i & 1)) continue;
    written[i] = uint8_t(old ^ uint8_t(h.rng.range(1, 255)));
    h.mem->remote_write(h.cycle, addr + uint64_t(i), written[i], scope);
  }
}

// A 64 B read after the region left write-back spans a dirty sector and a clean one. The dirty
// sector must come from the cache and the clean one from memory, at every scope.
void dirty_span(Harness& h, int new_policy) {
  standard_setup(h);
  h.program_region(5, kSwitchBase, kSwitchBase + kRegionSpan - 1, kPolicyWb);
  Pool pool;
  add_lines(h, pool, kSwitchBase, 12, 4, false, 40);
  add_lines(h, pool, kWtBase, 8, 4, false, 44);
  TrafficMix mix;
  mix.bad = 0;
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();

  // lines with one dirty sector next to a clean one
  struct Span {
    uint64_t addr;
    uint64_t dirty_mask;
    uint8_t data[kChunkBytes];
  };
  std::vector<Span> spans;
  for (int k = 0; k < 4; ++k) {
    uint64_t line = line_of(kSwitchBase) + 10 + uint64_t(k);
    h.model.track_line(line, false);
    Span span;
    span.addr = line_addr(line) + (k & 1 ? 64 : 0);
    span.dirty_mask = k & 2 ? kHighSector : kLowSector;
    random_chunk(h, span.data);
    transact(h, kOpRead, kScopeDie, span.addr, ~0ull, 1);
    transact(h, kOpWrite, kScopeDie, span.addr, span.dirty_mask, 1, span.data);
    spans.push_back(span);
  }

  h.generate = true;
  h.run(400);
  h.program_region(5, kSwitchBase, kSwitchBase + kRegionSpan - 1, new_policy);
  for (int scope = kScopeDie; scope <= kScopeSystem && !h.stop(); ++scope)
    for (const Span& span : spans) {
      Response rsp = transact(h, kOpRead, scope, span.addr, ~0ull, 2 + 4 * scope);
      uint8_t memory[kChunkBytes];
      memory_chunk(h, span.addr, memory);
      char what[96];
      std::snprintf(what, sizeof what, "%s read at %s, dirty sector", policy_name(new_policy), scope_name(scope));
      expect_error(rsp, false, what);
      expect_bytes(rsp, span.dirty_mask, span.data, what);
      std::snprintf(what, sizeof what, "%s read at %s, clean sector", policy_name(new_policy), scope_name(scope));
      expect_bytes(rsp, ~span.dirty_mask, memory, what);
    }
  h.drain();
}

// Requesters of groups 0 to 3 poll a flag every 32 cycles each against a fixed 128-cycle round
// trip while a requester of group 4 writes it. The write is answered, and every poller sees it,
// within 2,000 cycles of the write being offered. A requester of group 5 acquires at DEVICE every
// 16 cycles so that DEVICE polls keep missing and allocating.
void polled_flag(Harness& h, int policy, bool alternate_scopes) {
  standard_setup(h);
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 128;
  h.mem->config.aw_ready = 1.0;
  h.mem->config.w_ready = 1.0;
  h.response_stall = 0.0;
  const uint64_t bound = 2000;
  const int writer = 16;
  const int churn = 20;
  const uint64_t flag_mask = 0xFF;
  uint64_t line = line_of(policy_base(policy)) + 150;
  h.model.track_line(line, false);
  uint64_t flag = line_addr(line);

  struct Poll {
    int id, tag;
  };
  std::vector<Poll> polls;
  uint64_t worst_write = 0, worst_seen = 0;
  for (int round = 0; round < 4 && !h.stop(); ++round) {
    uint8_t value[kChunkBytes] = {};
    for (int i = 0; i < 8; ++i) value[i] = uint8_t(0x10 * (round + 1) + i);
    uint64_t start = h.cycle, offered = kNever, seen[4] = {kNever, kNever, kNever, kNever};
    int write_tag = -1, count = 0, churn_tag = -1;
    uint64_t write_at = 600 + uint64_t(h.rng.range(0, 31));
    while (!h.stop()) {
      uint64_t now = h.cycle - start;
      // a poller keeps at most eight polls queued or outstanding
      for (int g = 0; g < 4; ++g)
        if (now % 32 == uint64_t(8 * g) && seen[g] == kNever &&
            std::count_if(polls.begin(), polls.end(), [&](const Poll& p) { return p.id == 4 * g; }) < 8) {
          int scope = alternate_scopes && (count++ & 1) ? kScopeDevice : kScopeDie;
          polls.push_back({4 * g, post(h, kOpRead, scope, flag, flag_mask, 4 * g)});
        }
      if (now % 16 == 4 && (churn_tag < 0 || answered(h, churn, churn_tag)))
        churn_tag = post(h, kOpAcquire, kScopeDevice, 0, 0, churn);
      if (now == write_at) {
        write_tag = post(h, kOpWrite, kScopeDevice, flag, flag_mask, writer, value);
        offered = h.cycle;
      }
      h.tick();
      for (auto it = polls.begin(); it != polls.end();) {
        if (!answered(h, it->id, it->tag)) {
          ++it;
          continue;
        }
        const Response& rsp = h.answers[Harness::key(it->id, it->tag)];
        int g = it->id / 4;
        if (offered != kNever && seen[g] == kNever && !rsp.error && std::equal(value, value + 8, rsp.data))
          seen[g] = h.answer_cycle[Harness::key(it->id, it->tag)];
        it = polls.erase(it);
      }
      bool done = offered != kNever && answered(h, writer, write_tag);
      for (uint64_t cycle : seen) done = done && cycle != kNever;
      if (done || (offered != kNever && h.cycle > offered + bound)) break;
    }
    if (h.stop()) break;
    if (!answered(h, writer, write_tag)) {
      TB_ERROR("round %d: write to the polled flag not answered within %llu cycles", round,
               (unsigned long long)bound);
      break;
    }
    uint64_t write_latency = h.answer_cycle[Harness::key(writer, write_tag)] - offered;
    worst_write = std::max(worst_write, write_latency);
    for (int g = 0; g < 4; ++g) {
      if (seen[g] == kNever) {
        TB_ERROR("round %d: poller of group %d did not see the flag within %llu cycles", round, g,
                 (unsigned long long)bound);
        continue;
      }
      worst_seen = std::max(worst_seen, seen[g] - offered);
    }
    TB_INFO("round %d: write accepted %llu and answered %llu cycles after it was offered, pollers saw it after "
            "%llu %llu %llu %llu",
            round, (unsigned long long)(h.accept_cycle[Harness::key(writer, write_tag)] - offered),
            (unsigned long long)write_latency, (unsigned long long)(seen[0] - offered),
            (unsigned long long)(seen[1] - offered), (unsigned long long)(seen[2] - offered),
            (unsigned long long)(seen[3] - offered));
    h.drain();
    polls.clear();
  }
  if (!h.stop())
    TB_INFO("%s flag: write answered within %llu cycles, every poller saw it within %llu (bound %llu)",
            policy_name(policy), (unsigned long long)worst_write, (unsigned long long)worst_seen,
            (unsigned long long)bound);
}

}  // namespace

// DESIGN REVIEW, UNCACHED READ OF A DIRTY AND A CLEAN SECTOR
BZM_TEST(uc_read_dirty_span) { dirty_span(h, kPolicyUc); }

BZM_TEST(stream_read_dirty_span) { dirty_span(h, kPolicyStream); }

// A requester's read merges into a pending entry, then the same requester writes the sector. The
// write waits for the read's walk, so the read returns memory and a later read the write. The
// write is offered while the fill is held, and at steps through the walk of 24 merged targets.
BZM_TEST(read_then_own_write) {
  standard_setup(h);
  h.response_stall = 0.0;
  const int reader = 1;
  for (int delay = -1; delay < 40 && !h.stop(); delay += 3) {
    uint64_t line = line_of(kWbBase) + 120 + uint64_t(delay + 1);
    h.model.track_line(line, false);
    uint64_t addr = line_addr(line) + (delay & 1 ? 64 : 0);
    h.mem->hold_line(line);
    std::vector<std::pair<int, int>> others;
    for (int i = 0; i < 24; ++i) others.push_back({8 + i, post(h, kOpRead, kScopeDie, addr, ~0ull, 8 + i)});
    int read_tag = post(h, kOpRead, kScopeDie, addr, ~0ull, reader);
    h.run(200);
    uint8_t data[kChunkBytes];
    random_chunk(h, data);
    uint64_t mask = delay & 2 ? kHighSector : ~0ull;
    int write_tag = -1;
    if (delay < 0) write_tag = post(h, kOpWrite, kScopeDie, addr, mask, reader, data);
    h.run(50);
    h.mem->release_line(line);
    if (delay >= 0) {
      while (h.mem->reads_in_flight() > 0 && !h.stop()) h.tick();
      h.run(uint64_t(delay));
      write_tag = post(h, kOpWrite, kScopeDie, addr, mask, reader, data);
    }
    uint8_t memory[kChunkBytes];
    memory_chunk(h, addr, memory);
    Response read = result(h, reader, read_tag);
    expect_bytes(read, ~0ull, memory, "read answered after its requester's later write");
    expect_error(result(h, reader, write_tag), false, "write after the merged read");
    for (auto& other : others) result(h, other.first, other.second);
    Response after = transact(h, kOpRead, kScopeDie, addr, ~0ull, reader);
    expect_bytes(after, mask, data, "read after the write");
  }
  h.drain();
}

// PROTOCOL MODEL COUNTEREXAMPLES
// M1: a die read allocates and its fill is held. A remote write is released, the other requester
// acquires and reads the sector at the release scope or wider, and must get the remote value
// however late the held fill returns. The last rounds release at DEVICE and acquire at SYSTEM.
BZM_TEST(late_fill_after_acquire) {
  standard_setup(h);
  h.mem->config.snapshot = 1.0;
  struct Round {
    int release, acquire, read;
    uint64_t mask;
  };
  const Round rounds[] = {{kScopeDevice, kScopeDevice, kScopeDevice, kHighSector},
                          {kScopeDevice, kScopeDevice, kScopeSystem, ~0ull},
                          {kScopeSystem, kScopeSystem, kScopeSystem, kHighSector},
                          {kScopeDevice, kScopeSystem, kScopeSystem, kHighSector},
                          {kScopeDevice, kScopeSystem, kScopeSystem, ~0ull}};
  int index = 0;
  for (const Round& round : rounds) {
    if (h.stop()) break;
    uint64_t line = line_of(kWtBase) + 130 + uint64_t(index++);
    h.model.track_line(line, true);
    uint64_t addr = line_addr(line);
    uint64_t ars = h.mem->ar_count;
    int early = post(h, kOpRead, kScopeDie, addr, kHighSector, 4);
    if (!wait_ar(h, ars + 1)) return;
    int held = h.mem->last_ar_id;
    h.mem->hold_read_id(held);
    uint8_t remote[kChunkBytes];
    remote_chunk(h, addr, kHighSector, round.release, remote);
    h.tick();
    transact(h, kOpAcquire, round.acquire, 0, 0, 0);
    int late = post(h, kOpRead, round.read, addr, round.mask, 0);
    h.run(400);
    h.mem->release_read_id(held);
    Response rsp = result(h, 0, late);
    char what[96];
    std::snprintf(what, sizeof what, "%s read after %s release and %s acquire", scope_name(round.read),
                  scope_name(round.release), scope_name(round.acquire));
    expect_error(rsp, false, what);
    expect_bytes(rsp, round.mask, remote, what);
    result(h, 4, early);

    // the older fill has returned by now and must not have replaced the newer data
    h.run(20);
    std::snprintf(what, sizeof what, "%s read once the older fill returned", scope_name(round.read));
    Response again = transact(h, kOpRead, round.read, addr, round.mask, 0);
    expect_error(again, false, what);
    expect_bytes(again, round.mask, remote, what);
    h.drain();
  }
}

// M2: a SYSTEM acquire leaves an open DEVICE entry open, so a DEVICE read that merges into it may
// return the value from before the release. The scoreboard must allow that value. A DEVICE acquire
// must wait for the entry and bind the next DEVICE read to the remote value.
BZM_TEST(system_acquire_device_read) {
  standard_setup(h);
  h.mem->config.snapshot = 1.0;
  for (int acquire = kScopeSystem; acquire >= kScopeDevice && !h.stop(); --acquire) {
    uint64_t line = line_of(kWtBase) + 140 + uint64_t(acquire);
    h.model.track_line(line, true);
    uint64_t addr = line_addr(line);
    uint8_t before[kChunkBytes];
    memory_chunk(h, addr, before);
    uint64_t ars = h.mem->ar_count;
    int open = post(h, kOpRead, kScopeDevice, addr, kHighSector, 4);
    if (!wait_ar(h, ars + 1)) return;
    int held = h.mem->last_ar_id;
    h.mem->hold_read_id(held);
    uint8_t remote[kChunkBytes];
    remote_chunk(h, addr, kHighSector, kScopeDevice, remote);
    h.tick();
    int acquire_tag = post(h, kOpAcquire, acquire, 0, 0, 0);
    h.run(300);
    bool acquired = answered(h, 0, acquire_tag);
    if (acquire == kScopeSystem) {
      if (!acquired) TB_ERROR("SYSTEM acquire waited for a DEVICE fill");
      // the scoreboard's own rule, independent of what the slice returns
      for (int i = 32; i < 64; ++i) {
        if (!h.model.remote_read_allowed(addr + uint64_t(i), before[i], 0, kScopeDevice, h.cycle))
          TB_ERROR("scoreboard refuses the old value for a DEVICE read after a SYSTEM acquire");
        if (h.model.remote_read_allowed(addr + uint64_t(i), before[i], 0, kScopeSystem, h.cycle))
          TB_ERROR("scoreboard allows the old value for a SYSTEM read after a SYSTEM acquire");
        if (!h.model.remote_read_allowed(addr + uint64_t(i), remote[i], 0, kScopeDevice, h.cycle))
          TB_ERROR("scoreboard refuses the remote value for a DEVICE read");
        if (h.stop()) break;
      }
      int merged = post(h, kOpRead, kScopeDevice, addr, kHighSector, 0);
      h.run(100);
      h.mem->release_read_id(held);
      Response rsp = result(h, 0, merged);
      expect_error(rsp, false, "DEVICE read after a SYSTEM acquire");
      bool old = std::equal(before + 32, before + 64, rsp.data + 32);
      bool fresh = std::equal(remote + 32, remote + 64, rsp.data + 32);
      if (!old && !fresh) TB_ERROR("DEVICE read after a SYSTEM acquire returned neither value whole");
      TB_INFO("DEVICE read after a SYSTEM acquire returned the %s value", old ? "old" : fresh ? "remote" : "mixed");
    } else {
      if (acquired) TB_ERROR("DEVICE acquire answered while a DEVICE fill of its past was held");
      h.mem->release_read_id(held);
      h.wait_response(0, acquire_tag);
      for (int i = 32; i < 64; ++i)
        if (h.model.remote_read_allowed(addr + uint64_t(i), before[i], 0, kScopeDevice, h.cycle)) {
          TB_ERROR("scoreboard allows the old value for a DEVICE read after a DEVICE acquire");
          break;
        }
      Response rsp = transact(h, kOpRead, kScopeDevice, addr, kHighSector, 0);
      expect_error(rsp, false, "DEVICE read after a DEVICE acquire");
      expect_bytes(rsp, kHighSector, remote, "DEVICE read after a DEVICE acquire");
    }
    result(h, 4, open);
    h.drain();
  }
}

// M3: a streaming read's no-allocate entry has issued its AR, which returns memory from before a
// write of the sector by another group. Once that write is answered, later reads of the sector by
// either requester must return it.
BZM_TEST(write_closes_stream_entry) {
  standard_setup(h);
  h.mem->config.snapshot = 1.0;
  int passed_entry = 0;
  for (int round = 0; round < 4 && !h.stop(); ++round) {
    uint64_t line = line_of(kStreamBase) + 140 + uint64_t(round);
    h.model.track_line(line, false);
    uint64_t addr = line_addr(line);
    int scope = round & 1 ? kScopeDevice : kScopeDie;
    uint64_t ars = h.mem->ar_count;
    int first = post(h, kOpRead, scope, addr, kHighSector, 4);
    if (!wait_ar(h, ars + 1)) return;
    int held = h.mem->last_ar_id;
    h.mem->hold_read_id(held);
    uint8_t data[kChunkBytes];
    random_chunk(h, data);
    int write = post(h, kOpWrite, round & 2 ? kScopeDie : kScopeDevice, addr, kHighSector, 0, data);
    for (int i = 0; i < 300 && !answered(h, 0, write) && !h.stop(); ++i) h.tick();
    // the interface lets the write wait for the fill, so the entry is let go if it does
    bool passed = answered(h, 0, write);
    passed_entry += passed;
    if (!passed) h.mem->release_read_id(held);
    h.wait_response(0, write);
    int again = post(h, kOpRead, scope, addr, kHighSector, 4);
    int other = post(h, kOpRead, scope, addr, kHighSector, 0);
    h.run(200);
    h.mem->release_read_id(held);
    result(h, 4, first);
    expect_bytes(result(h, 4, again), kHighSector, data, "first requester's read after the answered write");
    expect_bytes(result(h, 0, other), kHighSector, data, "writer's read after its answered write");
    h.drain();
  }
  TB_INFO("%d of 4 streaming writes were answered while the no-allocate fill was held", passed_entry);
}

// M4 and M5: a write to a polled flag is never starved by the polls.
BZM_TEST(polled_flag_uc) { polled_flag(h, kPolicyUc, false); }

BZM_TEST(polled_flag_wt) { polled_flag(h, kPolicyWt, true); }

// M7: sector 1 of a write-back line is dirty. A DIE read of sectors 0 and 1 allocates, its fill is
// held, and a DEVICE read of sector 0 (then of both) arrives. Both get memory for sector 0 and
// the written data for sector 1.
BZM_TEST(dirty_sector_other_scope) {
  standard_setup(h);
  for (int round = 0; round < 4 && !h.stop(); ++round) {
    uint64_t line = line_of(kWbBase) + 160 + uint64_t(round);
    h.model.track_line(line, false);
    uint64_t addr = line_addr(line) + (round & 2 ? 64 : 0);
    uint8_t data[kChunkBytes];
    random_chunk(h, data);
    transact(h, kOpWrite, kScopeDie, addr, kHighSector, 8, data);
    h.mem->hold_line(line);
    uint64_t ars = h.mem->ar_count;
    int die = post(h, kOpRead, kScopeDie, addr, ~0ull, 0);
    if (!wait_ar(h, ars + 1)) return;
    uint64_t device_mask = round & 1 ? ~0ull : kLowSector;
    int device = post(h, kOpRead, kScopeDevice, addr, device_mask, 4);
    h.run(300);
    h.mem->release_line(line);
    uint8_t expected[kChunkBytes];
    memory_chunk(h, addr, expected);
    std::copy(data + 32, data + 64, expected + 32);
    Response first = result(h, 0, die);
    expect_error(first, false, "DIE read of a dirty and a missing sector");
    expect_bytes(first, ~0ull, expected, "DIE read of a dirty and a missing sector");
    Response second = result(h, 4, device);
    expect_error(second, false, "DEVICE read next to a dirty sector");
    expect_bytes(second, device_mask, expected, "DEVICE read next to a dirty sector");
    h.drain();
  }
}

// P2: a set has one free way and two misses on different lines of it follow each other by 0 to
// 4 cycles. The second must choose a victim other than the way the first allocated, so both read
// memory, and both lines hit afterwards (victim choice skips pinned ways).
BZM_TEST(back_to_back_one_free_way) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  for (int gap = 0; gap <= 4 && !h.stop(); ++gap) {
    int set = 170 + gap;
    std::vector<uint64_t> lines;
    for (int k = 0; k < 17; ++k) {
      lines.push_back(line_of(kWbBase) + uint64_t(set) + uint64_t(k) * kSets);
      h.model.track_line(lines.back(), false);
    }
    for (int k = 0; k < 15; ++k) {
      if (k & 1)
        transact(h, kOpWrite, kScopeDie, line_addr(lines[size_t(k)]), ~0ull, 2);
      else
        transact(h, kOpRead, kScopeDie, line_addr(lines[size_t(k)]), ~0ull, 2);
    }
    h.drain();
    uint64_t first = lines[15], second = lines[16];
    h.mem->hold_line(first);
    h.mem->hold_line(second);
    int first_tag = post(h, kOpRead, kScopeDie, line_addr(first), ~0ull, 0);
    h.run(uint64_t(gap));
    int second_tag = post(h, kOpRead, kScopeDie, line_addr(second) + 64, ~0ull, 4);
    h.run(100);
    h.mem->release_line(first);
    h.mem->release_line(second);
    uint8_t memory[kChunkBytes];
    memory_chunk(h, line_addr(first), memory);
    expect_bytes(result(h, 0, first_tag), ~0ull, memory, "first miss into the free way");
    memory_chunk(h, line_addr(second) + 64, memory);
    expect_bytes(result(h, 4, second_tag), ~0ull, memory, "second miss of the set");
    int reads_first = h.mem->ar_per_line[first], reads_second = h.mem->ar_per_line[second];
    transact(h, kOpRead, kScopeDie, line_addr(first) + 64, ~0ull, 0);
    transact(h, kOpRead, kScopeDie, line_addr(second), ~0ull, 4);
    if (h.mem->ar_per_line[first] != reads_first || h.mem->ar_per_line[second] != reads_second)
      TB_ERROR("gap %d: a line allocated by one of two back-to-back misses was lost to the other", gap);
    for (int k = 0; k < 15; ++k) transact(h, kOpRead, kScopeDie, line_addr(lines[size_t(k)]), ~0ull, 8);
    h.drain();
  }
}

// SECOND REVIEW OF THE PLAN
// Case 3: 48 two-beat streaming fills outstanding at once, their R beats interleaved across IDs.
BZM_TEST(interleaved_fill_beats) {
  standard_setup(h);
  h.mem->config.interleave = true;
  h.mem->config.latency_min = 60;
  h.mem->config.latency_max = 90;
  h.response_stall = 0.0;
  const int reads = 48;
  for (int round = 0; round < 2 && !h.stop(); ++round) {
    std::vector<uint64_t> addrs;
    std::vector<int> tags;
    uint64_t ars = h.mem->ar_count, interleaved = h.mem->interleaved_beats;
    for (int i = 0; i < reads; ++i) {
      uint64_t line = line_of(kStreamBase) + 180 + uint64_t(i) + uint64_t(round) * kSets;
      h.model.track_line(line, false);
      h.mem->hold_line(line);
      addrs.push_back(line_addr(line) + (i & 1 ? 64 : 0));
      tags.push_back(post(h, kOpRead, i & 2 ? kScopeDevice : kScopeDie, addrs.back(), ~0ull, i));
    }
    int two_beats = 0;
    for (uint64_t seen = ars; seen < ars + reads && !h.stop(); ++seen) {
      if (!wait_ar(h, seen + 1)) return;
      two_beats += h.mem->last_ar_beats == 2;
    }
    if (two_beats != reads) TB_ERROR("%d of %d streaming reads fetched two sectors in one burst", two_beats, reads);
    if (h.mem->reads_in_flight() <= 16)
      TB_ERROR("only %d reads outstanding downstream, expected more than 16", h.mem->reads_in_flight());
    for (uint64_t addr : addrs) h.mem->release_line(line_of(addr));
    for (int i = 0; i < reads && !h.stop(); ++i) {
      uint8_t memory[kChunkBytes];
      memory_chunk(h, addrs[size_t(i)], memory);
      Response rsp = result(h, i, tags[size_t(i)]);
      expect_error(rsp, false, "interleaved streaming fill");
      expect_bytes(rsp, ~0ull, memory, "interleaved streaming fill");
    }
    if (h.mem->interleaved_beats == interleaved) TB_ERROR("the memory model interleaved no R beats");
    h.drain();
  }
}

// Case 2: a write-back region with a dirty sector changes to write-through. Once CLEAN_BUSY
// reads 0, a remote agent writes the sector and releases at DEVICE. A DEVICE acquire and read must
// return the remote value, and the dirty data must never reach memory over it.
BZM_TEST(wb_to_wt_remote_write) {
  standard_setup(h);
  h.program_region(5, kSwitchBase, kSwitchBase + kRegionSpan - 1, kPolicyWb);
  uint64_t line = line_of(kSwitchBase) + 190;
  h.model.track_line(line, false);
  uint64_t addr = line_addr(line);
  uint8_t data[kChunkBytes];
  random_chunk(h, data);
  transact(h, kOpRead, kScopeDie, addr, ~0ull, 1);
  transact(h, kOpWrite, kScopeDie, addr, kHighSector, 1, data);
  h.drain();
  h.program_region(5, kSwitchBase, kSwitchBase + kRegionSpan - 1, kPolicyWt);
  h.drain();
  // remote agents may write the region once CLEAN_BUSY reads 0
  uint64_t changed = h.cycle;
  while ((h.apb_read(kRegCtrl) & kCtrlCleanBusy) && !h.stop()) {
    if (h.cycle - changed > 50000) {
      TB_ERROR("CTRL.CLEAN_BUSY still set 50,000 cycles after the region left write-back");
      return;
    }
    h.run(30);
  }
  h.model.hand_over(line);
  uint8_t remote[kChunkBytes];
  remote_chunk(h, addr, kHighSector, kScopeDevice, remote);
  h.tick();
  transact(h, kOpAcquire, kScopeDevice, 0, 0, 0);
  Response rsp = transact(h, kOpRead, kScopeDevice, addr, ~0ull, 0);
  expect_error(rsp, false, "DEVICE read after the remote write");
  expect_bytes(rsp, kHighSector, remote, "DEVICE read of a sector left dirty by write-back");

  // evict the line through its set
  for (int k = 1; k <= 20 && !h.stop(); ++k) {
    uint64_t other = line_of(kWbBase) + (line & (kSets - 1)) + uint64_t(k) * kSets;
    h.model.track_line(other, false);
    transact(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 2);
  }
  h.drain();
  for (int i = 32; i < 64; ++i)
    if (h.mem->peek(addr + uint64_t(i)) != remote[i]) {
      TB_ERROR("memory byte %d of the sector is %02x after eviction, the remote write left %02x", i,
               h.mem->peek(addr + uint64_t(i)), remote[i]);
      break;
    }
  transact(h, kOpAcquire, kScopeDevice, 0, 0, 0);
  Response again = transact(h, kOpRead, kScopeDevice, addr, ~0ull, 0);
  expect_bytes(again, kHighSector, remote, "DEVICE read after the eviction");
  h.drain();
}

// ACQUIRE WAITS PER MERGE MODE
// Four DIE fills and one DEVICE fill are held. In scoped and no-merge modes a SYSTEM acquire is
// answered within 8 cycles and a DEVICE acquire waits for the DEVICE fill only. In conservative
// mode (and mode 3, which acts as it) both wait for every fill. A DIE acquire waits for every fill
// in every mode.
BZM_TEST(acquire_scope_modes) {
  for (int mode : {int(kModeScoped), int(kModeNoMerge), int(kModeConservative), 3}) {
    if (h.stop()) break;
    standard_setup(h, mode);
    h.response_stall = 0.0;
    h.request_idle = 0.0;
    std::vector<uint64_t> die_lines;
    std::vector<std::pair<int, int>> reads;
    for (int i = 0; i < 4; ++i) {
      die_lines.push_back(line_of(kWbBase) + 610 % kSets + uint64_t(i));
      h.model.track_line(die_lines.back(), false);
      h.mem->hold_line(die_lines.back());
      reads.push_back({i, post(h, kOpRead, kScopeDie, line_addr(die_lines.back()), ~0ull, i)});
    }
    uint64_t device_line = line_of(kWtBase) + 620 % kSets;
    h.model.track_line(device_line, false);
    h.mem->hold_line(device_line);
    reads.push_back({5, post(h, kOpRead, kScopeDevice, line_addr(device_line), ~0ull, 5)});
    h.run(100);

    int system_tag = post(h, kOpAcquire, kScopeSystem, 0, 0, 40);
    int device_tag = post(h, kOpAcquire, kScopeDevice, 0, 0, 44);
    int die_tag = post(h, kOpAcquire, kScopeDie, 0, 0, 48);
    h.run(200);
    bool scoped = mode == kModeScoped || mode == kModeNoMerge;
    const char* name = mode == kModeScoped ? "scoped" : mode == kModeNoMerge ? "no-merge" : mode == 3 ? "code 3" : "conservative";
    if (scoped) {
      if (!answered(h, 40, system_tag))
        TB_ERROR("%s mode: SYSTEM acquire waits on DIE and DEVICE fills", name);
      else if (h.answer_cycle[Harness::key(40, system_tag)] - h.accept_cycle[Harness::key(40, system_tag)] > 8)
        TB_ERROR("%s mode: SYSTEM acquire with an empty wait answered after %llu cycles", name,
                 (unsigned long long)(h.answer_cycle[Harness::key(40, system_tag)] -
                                      h.accept_cycle[Harness::key(40, system_tag)]));
    } else if (answered(h, 40, system_tag)) {
      TB_ERROR("%s mode: SYSTEM acquire answered while fills were held", name);
    }
    if (answered(h, 44, device_tag)) TB_ERROR("%s mode: DEVICE acquire answered while a DEVICE fill was held", name);
    if (answered(h, 48, die_tag)) TB_ERROR("%s mode: DIE acquire answered while fills were held", name);

    h.mem->release_line(device_line);
    h.run(300);
    if (scoped && !answered(h, 44, device_tag))
      TB_ERROR("%s mode: DEVICE acquire still waits once its DEVICE fill returned", name);
    if (!scoped && answered(h, 44, device_tag))
      TB_ERROR("%s mode: DEVICE acquire answered while DIE fills were held", name);
    if (answered(h, 48, die_tag)) TB_ERROR("%s mode: DIE acquire answered while DIE fills were held", name);
    for (uint64_t line : die_lines) h.mem->release_line(line);
    for (auto& read : reads) result(h, read.first, read.second);
    result(h, 40, system_tag);
    result(h, 44, device_tag);
    result(h, 48, die_tag);
    h.drain();
  }
}

// WRITES IN FLIGHT DOWNSTREAM
// A write of sector 1 is on its way to memory with a slow B. A read of the line's other sectors
// must not reach AR before that B (the memory model flags it), and returns memory. In the second
// pass the read is accepted first and its AR is held back by ARREADY. A streaming or uncached
// read fetches only its own sectors, so the write may go first and the AR may pass its B. A
// write-through read fetches the whole line, so the write waits for the read's entry.
BZM_TEST(read_after_write_in_flight) {
  standard_setup(h);
  h.mem->config.latency_min = 300;
  h.mem->config.latency_max = 300;
  h.mem->config.aw_ready = 1.0;
  h.mem->config.w_ready = 1.0;
  int round = 0;
  for (bool read_first : {false, true}) {
    for (int policy : {kPolicyWt, kPolicyStream, kPolicyUc}) {
      for (uint64_t offset : {uint64_t(0), uint64_t(64)}) {
        if (h.stop()) return;
        uint64_t line = line_of(policy_base(policy)) + 230 + uint64_t(round++);
        h.model.track_line(line, false);
        uint64_t mask = offset ? ~0ull : kLowSector;
        uint8_t memory[kChunkBytes];
        memory_chunk(h, line_addr(line) + offset, memory);
        uint64_t aws = h.mem->aw_count;
        int read = -1;
        if (read_first) {
          h.mem->config.ar_ready = 0.0;
          read = post(h, kOpRead, kScopeDevice, line_addr(line) + offset, mask, 8);
          h.run(20);
        }
        int write = post(h, kOpWrite, kScopeDevice, line_addr(line), kHighSector, 0);
        // the write may wait for the read's entry instead, so ARREADY returns after a while
        for (int i = 0; i < 200 && h.mem->aw_count == aws && !h.stop(); ++i) h.tick();
        h.mem->config.ar_ready = 1.0;
        if (!read_first) read = post(h, kOpRead, kScopeDevice, line_addr(line) + offset, mask, 8);
        Response rsp = result(h, 8, read);
        expect_error(rsp, false, "read of a line with a write in flight");
        expect_bytes(rsp, mask, memory, "read of a line with a write in flight");
        result(h, 0, write);
        h.drain();
      }
    }
  }
}

// A write-back write joins a held fill as a write target, the line is then evicted through its
// set, and a later read must return the write from memory.
BZM_TEST(write_target_evicted) {
  standard_setup(h);
  for (int round = 0; round < 4 && !h.stop(); ++round) {
    int set = 40 + round;
    uint64_t line = line_of(kWbBase) + uint64_t(set);
    h.model.track_line(line, false);
    uint64_t read_half = round & 1 ? 64 : 0, write_half = 64 - read_half;
    uint64_t write_mask = round & 2 ? 0x00FFFF0000FFFF00ull : ~0ull;
    h.mem->hold_line(line);
    int read = post(h, kOpRead, kScopeDie, line_addr(line) + read_half, ~0ull, 0);
    h.run(80);
    uint8_t data[kChunkBytes];
    random_chunk(h, data);
    int write = post(h, kOpWrite, kScopeDie, line_addr(line) + write_half, write_mask, 8, data);
    h.run(80);
    h.mem->release_line(line);
    result(h, 0, read);
    expect_error(result(h, 8, write), false, "write joined to a fill");
    for (int k = 1; k <= 24 && !h.stop(); ++k) {
      uint64_t other = line + uint64_t(k) * kSets;
      h.model.track_line(other, false);
      transact(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 4);
    }
    h.drain();
    Response rsp = transact(h, kOpRead, kScopeDie, line_addr(line) + write_half, ~0ull, 12);
    expect_bytes(rsp, write_mask, data, "write joined to a fill, after eviction");
    h.drain();
  }
}

// A write-back write of the other half of a line reaches T2 in each cycle around the last beat
// of the line's fill. The line is then evicted through its set, and a later read must return the
// write from memory.
BZM_TEST(write_at_fill_end) {
  standard_setup(h);
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 100;
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  for (int offset = 90; offset <= 112 && !h.stop(); ++offset) {
    uint64_t line = line_of(kWbBase) + uint64_t(offset);
    h.model.track_line(line, false);
    uint64_t ars = h.mem->ar_count;
    int read = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 0);
    if (!wait_ar(h, ars + 1)) return;
    uint64_t ar_cycle = h.cycle;
    while (h.cycle < ar_cycle + uint64_t(offset) && !h.stop()) h.tick();
    uint8_t data[kChunkBytes];
    random_chunk(h, data);
    int write = post(h, kOpWrite, kScopeDie, line_addr(line) + 64, ~0ull, 8, data);
    result(h, 0, read);
    expect_error(result(h, 8, write), false, "write at the end of a fill");
    uint64_t aws = h.mem->aw_count;
    for (int k = 1; k <= 20 && !h.stop(); ++k) {
      uint64_t other = line + uint64_t(k) * kSets;
      h.model.track_line(other, false);
      transact(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 4);
    }
    h.drain();
    if (h.mem->aw_count == aws)
      TB_ERROR("write %d cycles after the fill's AR: the dirty line left its set without a write-back", offset);
    Response rsp = transact(h, kOpRead, kScopeDie, line_addr(line) + 64, ~0ull, 12);
    char what[80];
    std::snprintf(what, sizeof what, "write %d cycles after the fill's AR, after eviction", offset);
    expect_bytes(rsp, ~0ull, data, what);
    h.drain();
  }
}

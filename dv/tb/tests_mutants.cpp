#include <algorithm>
#include <array>

#include "tests.h"
#include "traffic.h"

namespace {

// TREE-PLRU MODEL OF ONE SET
// Nodes form a heap over the ways in order and remember the child touched last (0 lower half,
// 1 upper half). The victim is found by going the other way wherever that side holds a candidate.
// The model cannot know the state left by the tag walk, so it carries all 2^15 start states and
// drops those that disagree with an observed eviction.
struct PlruSet {
  std::array<uint8_t, kWays - 1> node{};
  std::array<uint64_t, kWays> line{};  // kNever where the way is invalid

  void touch(int way) {
    int index = 0, low = 0, size = kWays;
    while (size > 1) {
      int half = size / 2;
      int upper = way >= low + half;
      node[size_t(index)] = uint8_t(upper);
      index = 2 * index + 1 + upper;
      if (upper) low += half;
      size = half;
    }
  }

  int victim(uint32_t candidates) const {
    int index = 0, low = 0, size = kWays;
    while (size > 1) {
      int half = size / 2;
      uint32_t lower_mask = ((1u << half) - 1) << low;
      uint32_t upper_mask = lower_mask << half;
      bool go_upper = node[size_t(index)] == 0 ? (candidates & upper_mask) != 0 : (candidates & lower_mask) == 0;
      index = 2 * index + 1 + int(go_upper);
      if (go_upper) low += half;
      size = half;
    }
    return low;
  }

  int find(uint64_t target) const {
    for (int w = 0; w < kWays; ++w)
      if (line[size_t(w)] == target) return w;
    return -1;
  }

  // Touches a resident line or allocates it, and returns the line evicted or kNever.
  uint64_t access(uint64_t target) {
    int way = find(target);
    uint64_t evicted = kNever;
    if (way < 0) {
      uint32_t invalid = 0;
      for (int w = 0; w < kWays; ++w)
        if (line[size_t(w)] == kNever) invalid |= 1u << w;
      way = victim(invalid ? invalid : 0xFFFFu);
      evicted = line[size_t(way)];
      line[size_t(way)] = target;
    }
    touch(way);
    return evicted;
  }
};

class PlruHypotheses {
 public:
  PlruHypotheses() {
    for (uint32_t start = 0; start < (1u << (kWays - 1)); ++start) {
      PlruSet set;
      for (int n = 0; n < kWays - 1; ++n) set.node[size_t(n)] = uint8_t(start >> n & 1);
      set.line.fill(kNever);
      sets_.push_back(set);
    }
  }

  // Applies one access to every start state and keeps those that evict `seen`.
  void access(uint64_t target, uint64_t seen) {
    std::vector<PlruSet> kept;
    for (PlruSet& set : sets_)
      if (set.access(target) == seen) kept.push_back(set);
    sets_.swap(kept);
  }

  // lines that some start state would evict on a miss of `target`
  std::vector<uint64_t> predictions(uint64_t target) const {
    std::vector<uint64_t> out;
    for (PlruSet set : sets_) {
      uint64_t evicted = set.access(target);
      if (std::find(out.begin(), out.end(), evicted) == out.end()) out.push_back(evicted);
    }
    return out;
  }

  size_t size() const { return sets_.size(); }

 private:
  std::vector<PlruSet> sets_;
};

bool wait_aw(Harness& h, uint64_t count, uint64_t limit) {
  uint64_t start = h.cycle;
  while (h.mem->aw_count < count) {
    if (h.stop() || h.cycle - start > limit) return false;
    h.tick();
  }
  return true;
}

// A write-back region of 8 MiB, so 256 lines share each set.
constexpr uint64_t kWideWbBase = 0x000010000000ull;
constexpr uint64_t kWideWbSpan = 0x800000;

void wide_wb_region(Harness& h) { h.program_region(5, kWideWbBase, kWideWbBase + kWideWbSpan - 1, kPolicyWb); }

void full_chunk(Harness& h, uint8_t* data) {
  for (int i = 0; i < kChunkBytes; ++i) data[i] = uint8_t(h.rng.next());
}

// Every MSHR entry takes a DIE read of its own streaming line, whose fill is held.
void hold_every_entry(Harness& h, std::vector<uint64_t>& held, std::vector<std::pair<int, int>>& reads) {
  for (int i = 0; i < kEntries; ++i) {
    uint64_t line = line_of(kStreamBase) + uint64_t(i);
    h.model.track_line(line, false);
    h.mem->hold_line(line);
    held.push_back(line);
    int id = i % kRequesters;
    reads.push_back({id, post(h, kOpRead, kScopeDie, line_addr(line), 0xFFFFFFFFull, id)});
  }
}

// Waits until every entry has issued its read.
bool wait_entries_issued(Harness& h) {
  uint64_t start = h.cycle;
  while (h.model.ar_in_flight() < uint64_t(kEntries) && !h.stop() && h.cycle - start < 5000) h.tick();
  if (h.model.ar_in_flight() < uint64_t(kEntries)) {
    TB_ERROR("only %llu of %d entries issued", (unsigned long long)h.model.ar_in_flight(), kEntries);
    return false;
  }
  return true;
}

}  // namespace

// REPLACEMENT ORDER
// One write-back set is filled with sixteen dirty lines and touched in a seeded order, then
// further lines are written one at a time. Each write evicts one dirty line, and the line seen
// on AW must be one that the tree-PLRU model allows for some start state consistent with every
// earlier eviction.
BZM_TEST(plru_writeback_victim) {
  standard_setup(h);
  wide_wb_region(h);
  const int set = 37;
  const int extra = 48;
  auto line_at = [&](int k) { return line_of(kWideWbBase) + uint64_t(set) + uint64_t(k) * kSets; };
  for (int k = 0; k < kWays + extra; ++k) h.model.track_line(line_at(k), false);
  PlruHypotheses model;
  std::vector<uint64_t> resident;
  uint8_t data[kChunkBytes];

  // fill: every way is invalid, so nothing is written back
  uint64_t aw_before = h.mem->aw_count;
  for (int k = 0; k < kWays && !h.stop(); ++k) {
    full_chunk(h, data);
    Response ack = transact(h, kOpWrite, kScopeDie, line_addr(line_at(k)), ~0ull, k, data);
    expect_error(ack, false, "write filling the set");
    model.access(line_at(k), kNever);
    resident.push_back(line_at(k));
  }
  h.run(200);
  if (h.mem->aw_count != aw_before)
    TB_ERROR("%llu AXI writes while the set still had invalid ways",
             (unsigned long long)(h.mem->aw_count - aw_before));

  // a known touch order over all sixteen lines
  std::vector<uint64_t> order = resident;
  for (size_t i = order.size(); i > 1; --i) std::swap(order[i - 1], order[h.rng.next() % i]);
  for (uint64_t line : order) {
    transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 20);
    model.access(line, kNever);
  }

  // misses, each writing back one line, with hits in between
  int evictions = 0;
  int next = kWays;
  while (next < kWays + extra && !h.stop()) {
    if (h.rng.chance(0.4)) {
      uint64_t line = h.rng.pick(resident);
      if (h.rng.chance(0.5)) {
        transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 21);
      } else {
        full_chunk(h, data);
        transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 22, data);
      }
      model.access(line, kNever);
      continue;
    }
    uint64_t line = line_at(next++);
    std::vector<uint64_t> allowed = model.predictions(line);
    uint64_t aw_seen = h.mem->aw_count;
    full_chunk(h, data);
    Response ack = transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 23, data);
    expect_error(ack, false, "write evicting a line");
    if (!wait_aw(h, aw_seen + 1, 3000)) {
      TB_ERROR("no write-back within 3000 cycles of a write to line %llx of a full dirty set",
               (unsigned long long)line);
      break;
    }
    h.run(100);
    if (h.mem->aw_count != aw_seen + 1)
      TB_ERROR("%llu AXI writes for one miss in a full set", (unsigned long long)(h.mem->aw_count - aw_seen));
    uint64_t victim = line_of(h.mem->last_aw_addr);
    if (std::find(allowed.begin(), allowed.end(), victim) == allowed.end()) {
      std::string text;
      for (uint64_t candidate : allowed) text += " " + std::to_string(candidate);
      TB_ERROR("miss on line %llx wrote back line %llx, tree-PLRU allows%s", (unsigned long long)line,
               (unsigned long long)victim, text.c_str());
      break;
    }
    model.access(line, victim);
    resident.erase(std::find(resident.begin(), resident.end(), victim));
    resident.push_back(line);
    ++evictions;
  }
  TB_INFO("%d write-backs checked, %zu start states still consistent", evictions, model.size());
  if (!h.stop() && evictions < extra / 2) TB_ERROR("only %d write-backs checked", evictions);
  if (!h.stop() && model.size() == 0) TB_ERROR("no tree-PLRU start state explains the write-backs");
  h.drain();
}

// T2 HOLD AND FENCES
// Every MSHR entry waits on a held DIE fill, so a further miss holds T2 while the same kind of
// miss follows it. A DEVICE acquire offered behind them has an empty wait and must be answered
// within 8 cycles of its acceptance.
BZM_TEST(acquire_past_held_miss) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  h.mem->config.ar_ready = 1.0;
  std::vector<uint64_t> held;
  std::vector<std::pair<int, int>> reads;
  hold_every_entry(h, held, reads);
  uint64_t worst = 0;
  size_t next_release = 0;
  for (int round = 0; round < 8 && !h.stop(); ++round) {
    if (!wait_entries_issued(h)) break;

    // two misses, then the acquire a few cycles behind them
    std::vector<std::pair<int, int>> misses;
    for (int k = 0; k < 2; ++k) {
      uint64_t line = line_of(kStreamBase) + 4096 + uint64_t(2 * round + k);
      h.model.track_line(line, false);
      h.mem->hold_line(line);
      held.push_back(line);
      int id = 40 + 2 * round + k;
      misses.push_back({id, post(h, kOpRead, kScopeDie, line_addr(line), 0xFFFFFFFFull, id)});
    }
    while (!h.accept_cycle.count(Harness::key(misses[0].first, misses[0].second)) && !h.stop()) h.tick();
    h.run(uint64_t(round % 4));
    int acquire_id = 8 + round;
    int acquire_tag = post(h, kOpAcquire, kScopeDevice, 0, 0, acquire_id);
    if (!h.wait_response(acquire_id, acquire_tag, nullptr, 2000)) break;
    uint64_t accepted = h.accept_cycle[Harness::key(acquire_id, acquire_tag)];
    uint64_t latency = h.answer_cycle[Harness::key(acquire_id, acquire_tag)] - accepted;
    worst = std::max(worst, latency);
    if (latency > 8)
      TB_ERROR("round %d: DEVICE acquire with only DIE fills pending answered %llu cycles after "
               "acceptance, above 8, behind misses held for an entry", round, (unsigned long long)latency);

    // two fills return, so both misses get entries and the next round starts full again
    for (int k = 0; k < 2; ++k) h.mem->release_line(held[next_release++]);
    reads.insert(reads.end(), misses.begin(), misses.end());
  }
  TB_INFO("acquires behind held misses answered at most %llu cycles after acceptance", (unsigned long long)worst);
  for (uint64_t line : held) h.mem->release_line(line);
  for (auto& read : reads) h.wait_response(read.first, read.second, nullptr, 20000);
  h.drain();
}

// Every entry waits on a held fill and a miss holds T2 with misses behind it in T1, in S0, in both
// places of the port stage and at the port. One fill is let go so that its entry frees while the miss still holds T2. The entry
// must go to that miss, and until then the pipeline behind it is full, so the request at the port
// is not accepted before the R beat that frees the entry. The held miss is issued first, within
// the entry-lifetime budget of use case 1 after that beat (5 cycles to free the entry, 3 to
// reallocate it, 2 to the AR handshake), and the misses behind follow in acceptance order.
BZM_TEST(held_miss_takes_freed_entry) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 40;
  const int behind = 5;
  std::vector<uint64_t> held;
  std::vector<std::pair<int, int>> reads;
  hold_every_entry(h, held, reads);
  uint64_t worst = 0;
  size_t next_release = 0;
  for (int round = 0; round < 16 && !h.stop(); ++round) {
    if (!wait_entries_issued(h)) break;
    h.run(20);

    // the held miss and the misses behind it, from several groups
    std::vector<uint64_t> lines;
    std::vector<std::pair<int, int>> sent;
    for (int k = 0; k <= behind; ++k) {
      uint64_t line = line_of(kStreamBase) + 4096 + uint64_t((behind + 1) * round + k);
      h.model.track_line(line, false);
      h.mem->hold_line(line);
      held.push_back(line);
      lines.push_back(line);
      int id = (4 * round + 20 * k + (round & 1)) % kRequesters;
      sent.push_back({id, post(h, kOpRead, kScopeDie, line_addr(line), 0xFFFFFFFFull, id)});
    }
    while (!h.accept_cycle.count(Harness::key(sent[0].first, sent[0].second)) && !h.stop()) h.tick();

    // The miss reaches T2 three cycles after acceptance, and its entry frees within the 8 cycles
    // it may hold there.
    h.run(uint64_t(3 + round % 2));
    uint64_t beats = h.mem->r_beats;
    uint64_t ar_seen = h.mem->ar_count;
    h.mem->release_line(held[next_release++]);
    while (h.mem->r_beats == beats && !h.stop()) h.tick();
    uint64_t beat_cycle = h.mem->last_r_beat_cycle;
    auto last = h.accept_cycle.find(Harness::key(sent[size_t(behind)].first, sent[size_t(behind)].second));
    if (last != h.accept_cycle.end() && last->second <= beat_cycle)
      TB_ERROR("round %d: request at the port accepted @%llu while the miss ahead held T2 for an entry "
               "that freed after @%llu", round, (unsigned long long)last->second,
               (unsigned long long)beat_cycle);

    uint64_t ar_cycle = kNever;
    uint64_t first_ar = line_addr(lines[0]) & ~31ull;
    while (h.cycle - beat_cycle < 200 && !h.stop()) {
      if (h.mem->ar_count > ar_seen) {
        ar_seen = h.mem->ar_count;
        if (h.mem->last_ar_addr == first_ar) {
          ar_cycle = h.mem->last_ar_cycle;
          break;
        }
        if (std::find(lines.begin(), lines.end(), line_of(h.mem->last_ar_addr)) != lines.end())
          TB_ERROR("round %d: a miss behind the held one took the freed entry", round);
      }
      h.tick();
    }
    if (ar_cycle == kNever) {
      TB_ERROR("round %d: the held miss was not issued within 200 cycles of a freed entry", round);
    } else {
      uint64_t gap = ar_cycle - beat_cycle;
      worst = std::max(worst, gap);
      if (gap > 10)
        TB_ERROR("round %d: AR of the held miss %llu cycles after the last R beat that freed its entry, "
                 "budget 10", round, (unsigned long long)gap);
    }

    // the misses behind take the next entries, in the order they were accepted
    for (int k = 0; k < behind; ++k) h.mem->release_line(held[next_release++]);
    size_t issued = 1;
    uint64_t start = h.cycle;
    while (issued <= size_t(behind) && h.cycle - start < 400 && !h.stop()) {
      if (h.mem->ar_count > ar_seen) {
        ar_seen = h.mem->ar_count;
        if (line_of(h.mem->last_ar_addr) != lines[issued])
          TB_ERROR("round %d: miss %zu behind the held one not issued in acceptance order", round, issued);
        ++issued;
      }
      h.tick();
    }
    reads.insert(reads.end(), sent.begin(), sent.end());
  }
  TB_INFO("held miss issued at most %llu cycles after the R beat that freed its entry", (unsigned long long)worst);
  for (uint64_t line : held) h.mem->release_line(line);
  for (auto& read : reads) h.wait_response(read.first, read.second, nullptr, 20000);
  h.drain();
}

// READS SERVED FROM AN EVICTION
// A dirty line is evicted while its write-back waits for B. A read of the line is then served
// from the eviction data, without an AXI read, and returns the written bytes without error.
BZM_TEST(read_forwarded_from_eviction) {
  standard_setup(h);
  wide_wb_region(h);
  const int set = 91;
  auto line_at = [&](int k) { return line_of(kWideWbBase) + uint64_t(set) + uint64_t(k) * kSets; };
  int in_set = 0;  // lines written to the set since reset
  for (int round = 0; round < 4 && !h.stop(); ++round) {
    uint64_t target = line_at(100 * round);
    h.model.track_line(target, false);
    uint8_t low[kChunkBytes], high[kChunkBytes];
    full_chunk(h, low);
    full_chunk(h, high);
    expect_error(transact(h, kOpWrite, kScopeDie, line_addr(target), ~0ull, 1, low), false, "write");
    ++in_set;
    expect_error(transact(h, kOpWrite, kScopeDie, line_addr(target) + 64, ~0ull, 1, high), false, "write");
    h.mem->hold_write_line(target);

    // new dirty lines until the target is written back
    int k = 100 * round + 1;
    uint64_t aw_target = 0;
    while (!h.stop() && k < 100 * round + 60) {
      uint64_t line = line_at(k++);
      h.model.track_line(line, false);
      uint8_t data[kChunkBytes];
      full_chunk(h, data);
      uint64_t aw_seen = h.mem->aw_count;
      transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 2, data);
      if (++in_set > kWays) wait_aw(h, aw_seen + 1, 400);
      if (h.mem->aw_count > aw_seen && line_of(h.mem->last_aw_addr) == target) {
        aw_target = h.mem->aw_count;
        break;
      }
    }
    if (!aw_target) {
      TB_ERROR("round %d: line %llx not written back after %d misses in its set", round,
               (unsigned long long)target, k - 100 * round);
      break;
    }

    // B still held: both halves come from the write buffer
    h.run(uint64_t(h.rng.range(0, 20)));
    int reads_before = h.mem->ar_per_line[target];
    int tag_low = post(h, kOpRead, kScopeDie, line_addr(target), ~0ull, 3);
    int tag_high = post(h, kOpRead, round & 1 ? kScopeSystem : kScopeDie, line_addr(target) + 64, ~0ull, 4);
    uint64_t start = h.cycle;
    while (!(answered(h, 3, tag_low) && answered(h, 4, tag_high)) && h.cycle - start < 3000 && !h.stop())
      h.tick();
    if (!(answered(h, 3, tag_low) && answered(h, 4, tag_high)))
      TB_ERROR("round %d: reads of an evicted line not answered from the eviction data while its B waits",
               round);
    h.mem->release_write_line(target);
    Response rsp_low, rsp_high;
    h.wait_response(3, tag_low, &rsp_low);
    h.wait_response(4, tag_high, &rsp_high);
    expect_error(rsp_low, false, "read served from an eviction");
    expect_error(rsp_high, false, "read served from an eviction");
    expect_bytes(rsp_low, ~0ull, low, "lower half served from an eviction");
    expect_bytes(rsp_high, ~0ull, high, "upper half served from an eviction");
    if (h.mem->ar_per_line[target] != reads_before)
      TB_ERROR("round %d: evicted line read downstream while its eviction held every sector", round);
    h.drain();
  }
}

// RESET IN THE FIRST CYCLE
// Resets under traffic with fills, hits and write-backs in flight. Requests wait at the port so
// the first is accepted in the first ready cycle and the rest back to back: misses, writes, a hit
// on a line written just before, fences, and a read served from an eviction.
BZM_TEST(reset_first_cycle) {
  for (int round = 0; round < 4 && !h.stop(); ++round) {
    standard_setup(h);
    Pool pool;
    add_lines(h, pool, kWbBase, 16, 2, false, 10);
    add_lines(h, pool, kWtBase, 8, 4, false, 12);
    add_lines(h, pool, kStreamBase, 8, 4, false, 16);
    add_lines(h, pool, kUcBase, 4, 2, true, 20);
    h.mem->config.latency_min = 20;
    h.mem->config.latency_max = 120;

    // the requests waiting at reset end
    std::vector<Request> first;
    int tag = 0;
    uint64_t wb_line = pool.local[size_t(h.rng.range(0, 15))];
    uint64_t wt_line = pool.local[size_t(16 + h.rng.range(0, 7))];
    uint64_t stream_line = pool.local[size_t(24 + h.rng.range(0, 7))];
    auto add = [&](int op, int scope, uint64_t addr, uint64_t mask, int id) {
      Request req = make_request(op, scope, addr, mask, id, 200 + tag++);
      fill_random(h, req);
      first.push_back(req);
    };
    int lead = h.rng.range(0, 2);
    if (lead == 0) add(kOpRead, kScopeSystem, line_addr(wb_line), ~0ull, 9);
    if (lead == 1) add(kOpWrite, kScopeDie, line_addr(wb_line), ~0ull, 9);
    if (lead == 2) add(kOpAcquire, kScopeDevice, 0, 0, 9);
    add(kOpWrite, kScopeDie, line_addr(wb_line) + 64, 0x00FFFF00FFFF0000ull, 10);
    add(kOpRead, kScopeDie, line_addr(wb_line) + 64, ~0ull, 11);
    add(kOpRead, kScopeDevice, line_addr(stream_line), 0xFFFFFFFFull, 12);
    add(kOpWrite, kScopeDevice, line_addr(wt_line), ~0ull, 13);
    add(kOpRead, kScopeDevice, line_addr(wt_line), ~0ull, 14);
    add(kOpRelease, kScopeDevice, 0, 0, 13);
    add(kOpAcquire, kScopeSystem, 0, 0, 15);
    add(kOpRead, kScopeDie, line_addr(wb_line), ~0ull, 16);

    if (!reset_under_traffic(h, pool, 300, 3000, first)) return;
    for (const Request& req : first) h.wait_response(req.id, req.tag);
    check_first_accept(h, first[0]);
    for (size_t i = 1; i < first.size(); ++i) {
      uint64_t previous = h.accept_cycle[Harness::key(first[i - 1].id, first[i - 1].tag)];
      uint64_t accepted = h.accept_cycle[Harness::key(first[i].id, first[i].tag)];
      if (accepted < previous) TB_ERROR("request %zu after reset accepted before the one ahead of it", i);
    }
    h.drain();

    // the write buffer serves a read from an eviction in the first stretch after reset
    wide_wb_region(h);
    uint64_t target = line_of(kWideWbBase) + 200;
    h.model.track_line(target, false);
    uint8_t data[kChunkBytes];
    full_chunk(h, data);
    transact(h, kOpWrite, kScopeDie, line_addr(target), ~0ull, 30, data);
    transact(h, kOpWrite, kScopeDie, line_addr(target) + 64, ~0ull, 30);
    h.mem->hold_write_line(target);
    uint64_t written_back = 0;
    for (int k = 1; k < 60 && !written_back && !h.stop(); ++k) {
      uint64_t line = target + uint64_t(k) * kSets;
      h.model.track_line(line, false);
      uint64_t aw_seen = h.mem->aw_count;
      transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 31);
      if (k >= kWays) wait_aw(h, aw_seen + 1, 400);
      if (h.mem->aw_count > aw_seen && line_of(h.mem->last_aw_addr) == target) written_back = h.cycle;
    }
    if (!written_back) {
      TB_ERROR("round %d: line %llx not written back", round, (unsigned long long)target);
      h.mem->release_write_line(target);
      break;
    }
    int read_tag = post(h, kOpRead, kScopeDie, line_addr(target), ~0ull, 32);
    uint64_t start = h.cycle;
    while (!answered(h, 32, read_tag) && h.cycle - start < 3000 && !h.stop()) h.tick();
    if (!answered(h, 32, read_tag)) TB_ERROR("round %d: read of an evicted line waits for its B", round);
    h.mem->release_write_line(target);
    Response rsp;
    h.wait_response(32, read_tag, &rsp);
    expect_error(rsp, false, "read served from an eviction after reset");
    expect_bytes(rsp, ~0ull, data, "read served from an eviction after reset");
    h.drain();
  }
}

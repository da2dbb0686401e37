#include <algorithm>
#include <cmath>
#include <limits>
#include <set>

#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kWindow = 4096;
constexpr uint64_t kSwitchA = 0x000000500000ull;  // region 5
constexpr uint64_t kSwitchB = 0x000000600000ull;  // region 6
constexpr uint64_t kLowSector = 0x00000000FFFFFFFFull;
constexpr uint64_t kHighSector = 0xFFFFFFFF00000000ull;

// AXI READS AND UPSTREAM READS, STAMPED
// The AR channel takes at most one burst per cycle, so the count seen after each edge names it.
struct AxiRead {
  uint64_t cycle;
  uint64_t line;
  int id;
  int beats;
  uint64_t addr;
  int scope;
};

struct ReadRecord {
  int group;
  uint64_t line;
  int scope;
  uint64_t accept;
  uint64_t answer = kNever;
};

class PortLog {
 public:
  explicit PortLog(Harness& h) : h_(h), ar_seen_(h.mem->ar_count) {
    h.tick_hook = [this](uint64_t cycle) { on_tick(cycle); };
    h.accept_hook = [this](const Request& req, uint64_t cycle) { on_accept(req, cycle); };
    h.response_hook = [this](const Response& rsp, uint64_t cycle) { on_response(rsp, cycle); };
  }
  ~PortLog() {
    h_.tick_hook = nullptr;
    h_.accept_hook = nullptr;
    h_.response_hook = nullptr;
  }

  std::vector<AxiRead> ars;
  std::vector<ReadRecord> reads;
  std::vector<uint64_t> r_beats;  // R beats seen up to the end of each cycle, from `first_cycle`
  uint64_t first_cycle = 0;
  uint64_t acquires = 0;
  uint64_t acquire_cycles = 0;  // acceptance to answer, summed

  uint64_t beats_by(uint64_t cycle) const {
    if (r_beats.empty() || cycle < first_cycle) return 0;
    return r_beats[std::min<size_t>(size_t(cycle - first_cycle), r_beats.size() - 1)];
  }
  int ars_since(size_t mark, uint64_t line) const {
    int count = 0;
    for (size_t i = mark; i < ars.size(); ++i) count += ars[i].line == line;
    return count;
  }

  // reads waiting for an entry, reported by the load when each becomes ready at its requester
  bool track_waits = false;
  std::vector<uint64_t> idle[kGroups];  // cycles in which the group had no read waiting
  uint64_t wait_cycles = 0;
  uint64_t wait_sum = 0;  // reads waiting, summed over the cycles
  uint64_t flight_sum = 0;  // AXI reads in flight, summed over the cycles

  // `cycle` is the first cycle in which the read can be offered at the request port.
  void ready(const Request& req, uint64_t cycle) {
    track_waits = true;
    size_t index = waits_.size();
    waits_.push_back({req.id, line_of(req.addr), req.scope, cycle});
    wait_of_[Harness::key(req.id, req.tag)] = index;
    live_.insert(index);
    ++unanswered_[req.id];
  }
  int unanswered(int id) const { return unanswered_[id]; }
  int unanswered_total() const {
    int total = 0;
    for (int id = 0; id < kRequesters; ++id) total += unanswered_[id];
    return total;
  }
  uint64_t idle_cycles(int group, uint64_t from, uint64_t to) const {  // in (from, to]
    const std::vector<uint64_t>& cycles = idle[group];
    return uint64_t(std::upper_bound(cycles.begin(), cycles.end(), to) -
                    std::upper_bound(cycles.begin(), cycles.end(), from));
  }

 private:
  void on_tick(uint64_t cycle) {
    if (r_beats.empty()) first_cycle = cycle;
    while (first_cycle + r_beats.size() <= cycle) r_beats.push_back(h_.mem->r_beats);
    bool issued = h_.mem->ar_count != ar_seen_;
    if (issued) {
      if (h_.mem->ar_count != ar_seen_ + 1) TB_ERROR("more than one AR handshake in cycle %llu", (unsigned long long)cycle);
      ar_seen_ = h_.mem->ar_count;
      ars.push_back({cycle, line_of(h_.mem->last_ar_addr), h_.mem->last_ar_id, h_.mem->last_ar_beats,
                     h_.mem->last_ar_addr, h_.mem->last_ar_scope});
      flights_[ars.back().line].push_back({ars.back().id, ars.back().scope});
    }
    if (track_waits) count_waits(cycle);

    // a burst is in flight up to and including the cycle of its last R beat
    if (h_.mem->last_rlast_cycle == cycle) {
      auto line = flights_.find(line_of(h_.mem->last_rlast_addr));
      if (line != flights_.end()) {
        std::vector<Flight>& bursts = line->second;
        for (size_t i = 0; i < bursts.size(); ++i)
          if (bursts[i].id == h_.mem->last_rlast_id) {
            bursts.erase(bursts.begin() + long(i));
            break;
          }
        if (bursts.empty()) flights_.erase(line);
      }
    }
    for (size_t index : answered_) {
      live_.erase(index);
      --unanswered_[waits_[index].id];
    }
    answered_.clear();
  }

  // A read waits in a cycle when it is ready or accepted, is unanswered before the cycle, and no
  // AXI read of its line with ARUSER scope at least its own is in flight. The load runs before
  // the tick hook of the previous cycle, so a read ready later than `cycle` is not counted yet.
  void count_waits(uint64_t cycle) {
    int waiting[kGroups] = {};
    for (size_t index : live_) {
      const Wait& wait = waits_[index];
      if (wait.ready > cycle) continue;
      bool covered = false;
      auto line = flights_.find(wait.line);
      if (line != flights_.end())
        for (const Flight& flight : line->second) covered = covered || flight.scope >= wait.scope;
      if (!covered) ++waiting[wait.id >> 2];
    }
    for (int g = 0; g < kGroups; ++g)
      if (waiting[g] == 0) idle[g].push_back(cycle);

    ++wait_cycles;
    for (int g = 0; g < kGroups; ++g) wait_sum += uint64_t(waiting[g]);
    flight_sum += uint64_t(h_.mem->reads_in_flight());
  }

  void on_accept(const Request& req, uint64_t cycle) {
    if (req.op == kOpAcquire && req.scope != kScopeReserved) acquire_open_[Harness::key(req.id, req.tag)] = cycle;
    if (req.op != kOpRead || req.scope == kScopeReserved || req.mask == 0) return;
    open_[Harness::key(req.id, req.tag)] = reads.size();
    reads.push_back({req.id >> 2, line_of(req.addr), req.scope, cycle});
  }
  void on_response(const Response& rsp, uint64_t cycle) {
    int k = Harness::key(rsp.id, rsp.tag);
    auto waiter = wait_of_.find(k);
    if (waiter != wait_of_.end()) {
      answered_.push_back(waiter->second);
      wait_of_.erase(waiter);
    }
    auto acquire = acquire_open_.find(k);
    if (acquire != acquire_open_.end()) {
      ++acquires;
      acquire_cycles += cycle - acquire->second;
      acquire_open_.erase(acquire);
    }
    auto it = open_.find(k);
    if (it == open_.end()) return;
    reads[it->second].answer = cycle;
    open_.erase(it);
  }

  struct Wait {
    int id;
    uint64_t line;
    int scope;
    uint64_t ready;
  };
  struct Flight {
    int id;
    int scope;
  };

  Harness& h_;
  uint64_t ar_seen_;
  std::map<int, size_t> open_;
  std::map<int, uint64_t> acquire_open_;
  std::vector<Wait> waits_;
  std::map<int, size_t> wait_of_;  // by id and tag, until answered
  std::set<size_t> live_;  // ready or accepted, not answered
  std::vector<size_t> answered_;  // in the cycle just ended
  std::map<uint64_t, std::vector<Flight>> flights_;  // AXI reads from AR to last R beat, in AR order
  int unanswered_[kRequesters] = {};
};

// FAIR SHARE
// Water-filling: every group gets one level, or its demand where that is lower, and the level
// makes the shares add up to `total`.
std::vector<double> water_fill(const std::vector<double>& demand, double total) {
  std::vector<double> sorted = demand;
  std::sort(sorted.begin(), sorted.end());
  double remaining = total;
  double level = sorted.empty() ? 0 : sorted.back();
  for (size_t i = 0; i < sorted.size(); ++i) {
    double groups = double(sorted.size() - i);
    if (sorted[i] * groups >= remaining) {
      level = remaining / groups;
      break;
    }
    remaining -= sorted[i];
  }
  std::vector<double> share;
  for (double d : demand) share.push_back(std::min(d, level));
  return share;
}

uint32_t allowance(double share) { return uint32_t(std::ceil(0.10 * share - 1e-9)); }

struct ShareRow {
  bool backlogged;
  uint32_t allocations;
  double share;
  double deviation;
  uint32_t allowed;
  bool outside;
};

// A backlogged group's demand is unbounded, any other group's is what it allocated.
std::vector<ShareRow> judge_window(const std::vector<bool>& backlogged, const std::vector<uint32_t>& allocations) {
  std::vector<double> demand;
  double total = 0;
  for (size_t g = 0; g < allocations.size(); ++g) {
    demand.push_back(backlogged[g] ? std::numeric_limits<double>::infinity() : double(allocations[g]));
    total += allocations[g];
  }
  std::vector<double> share = water_fill(demand, total);
  std::vector<ShareRow> rows;
  for (size_t g = 0; g < allocations.size(); ++g) {
    ShareRow row{backlogged[g], allocations[g], share[g], double(allocations[g]) - share[g], allowance(share[g])};
    row.outside = std::fabs(row.deviation) > double(row.allowed) + 1e-9;
    rows.push_back(row);
  }
  return rows;
}

// Windows built by hand, with the groups that the judgement must put outside the allowance.
bool judge_self_check() {
  struct Case {
    const char* what;
    std::vector<bool> backlogged;
    std::vector<uint32_t> allocations;
    std::set<int> outside;
  };
  std::vector<bool> all(kGroups, true), even(kGroups, false);
  for (int g = 0; g < kGroups; g += 2) even[size_t(g)] = true;
  std::vector<uint32_t> level(kGroups, 100);
  std::vector<Case> cases = {{"all backlogged, equal", all, level, {}}};
  cases.push_back({"all backlogged, group 0 over by 11, group 1 under by 11", all, level, {0, 1}});
  cases.back().allocations[0] = 111;
  cases.back().allocations[1] = 89;
  cases.push_back({"all backlogged, group 0 over by 10, group 1 under by 10", all, level, {}});
  cases.back().allocations[0] = 110;
  cases.back().allocations[1] = 90;
  cases.push_back({"all backlogged, group 3 takes 130 and group 12 70", all, level, {3, 12}});
  cases.back().allocations[3] = 130;
  cases.back().allocations[12] = 70;
  cases.push_back({"even backlogged at 80, odd idle at 120", even, level, {}});
  for (int g = 0; g < kGroups; ++g) cases.back().allocations[size_t(g)] = g & 1 ? 120 : 80;
  for (int g = 0; g < kGroups; ++g) cases.back().outside.insert(g);
  cases.push_back({"even backlogged at 150, odd idle at 50", even, level, {}});
  for (int g = 0; g < kGroups; ++g) cases.back().allocations[size_t(g)] = g & 1 ? 50 : 150;
  cases.push_back({"groups 0 to 2 backlogged at 50, 40 and 60, the rest idle at 10", std::vector<bool>(kGroups, false),
                   std::vector<uint32_t>(kGroups, 10), {1, 2}});
  for (int g = 0; g < 3; ++g) cases.back().backlogged[size_t(g)] = true;
  cases.back().allocations[0] = 50;
  cases.back().allocations[1] = 40;
  cases.back().allocations[2] = 60;
  cases.push_back({"groups 0 to 2 backlogged at 46, 47 and 51, the rest idle at 10", cases.back().backlogged,
                   cases.back().allocations, {}});
  cases.back().allocations[0] = 46;
  cases.back().allocations[1] = 47;
  cases.back().allocations[2] = 51;
  cases.push_back({"no group backlogged", std::vector<bool>(kGroups, false), level, {}});
  cases.back().allocations[5] = 400;

  bool good = true;
  for (const Case& c : cases) {
    std::vector<ShareRow> rows = judge_window(c.backlogged, c.allocations);
    std::set<int> outside;
    for (int g = 0; g < kGroups; ++g)
      if (rows[size_t(g)].outside) outside.insert(g);
    if (outside != c.outside) {
      TB_ERROR("fair share judgement of a constructed window (%s) puts %zu groups outside, expected %zu", c.what,
               outside.size(), c.outside.size());
      good = false;
    }
  }
  return good;
}

int outstanding_reads(const PortLog& log, uint64_t cycle, int group) {
  int count = 0;
  for (const ReadRecord& read : log.reads)
    if (read.group == group && read.accept <= cycle && (read.answer == kNever || read.answer > cycle)) ++count;
  return count;
}

// HELD ENTRIES
// Group 0 takes every MSHR entry with reads whose fills are held, then other groups queue reads
// on held lines of their own. Releasing one of group 0's fills frees exactly one entry.
class HeldEntries {
 public:
  HeldEntries(Harness& h, PortLog& log, uint64_t first_line) : h_(h), log_(log), next_line_(first_line) {}

  std::vector<uint64_t> base;
  std::map<uint64_t, int> owner;  // waiter line to group
  std::vector<std::pair<int, int>> sent;

  uint64_t new_line() {
    uint64_t line = next_line_++;
    h_.model.track_line(line, false);
    h_.mem->hold_line(line);
    return line;
  }

  bool take_all(int count = kEntries) {
    uint64_t start = h_.mem->ar_count;
    for (int i = 0; i < count; ++i) {
      uint64_t line = new_line();
      base.push_back(line);
      int id = i & 3;
      sent.push_back({id, post(h_, kOpRead, kScopeDie, line_addr(line), kLowSector, id)});
    }
    return wait_ar(h_, start + uint64_t(count), 20000);
  }

  void queue(const std::vector<int>& groups, int per_group, int scope = kScopeDie) {
    for (int i = 0; i < per_group; ++i)
      for (int group : groups) {
        uint64_t line = new_line();
        owner[line] = group;
        int id = 4 * group + (i & 3);
        sent.push_back({id, post(h_, kOpRead, scope, line_addr(line), kLowSector, id)});
      }
  }

  // Frees one of group 0's entries and returns the group that took it, or -1.
  int release_one(uint64_t limit) {
    if (released_ >= base.size()) return -1;
    size_t mark = log_.ars.size();
    h_.mem->release_line(base[released_++]);
    uint64_t start = h_.cycle;
    while (h_.cycle - start < limit && !h_.stop()) {
      h_.tick();
      for (size_t i = mark; i < log_.ars.size(); ++i) {
        auto it = owner.find(log_.ars[i].line);
        if (it != owner.end()) return it->second;
      }
    }
    return -1;
  }

  // Frees `count` of group 0's entries in one cycle.
  void release(int count) {
    for (int i = 0; i < count && released_ < base.size(); ++i) h_.mem->release_line(base[released_++]);
  }

  int allocations(int group, size_t mark = 0) const {
    int count = 0;
    for (size_t i = mark; i < log_.ars.size(); ++i) {
      auto it = owner.find(log_.ars[i].line);
      if (it != owner.end() && it->second == group) ++count;
    }
    return count;
  }

  void finish() {
    for (uint64_t line : base) h_.mem->release_line(line);
    for (auto& entry : owner) h_.mem->release_line(entry.first);
    for (auto& request : sent) h_.wait_response(request.first, request.second, nullptr, 50000);
    h_.drain();
  }

 private:
  Harness& h_;
  PortLog& log_;
  uint64_t next_line_;
  size_t released_ = 0;
};

// With every group backlogged and one entry freed at a time, a period ends between any two
// allocations, so each run of `groups.size()` allocations must take every group once.
void check_rounds(const std::vector<int>& order, const std::vector<int>& groups, const char* what) {
  size_t n = groups.size();
  for (size_t start = 0; start + n <= order.size(); start += n) {
    std::set<int> seen(order.begin() + long(start), order.begin() + long(start + n));
    if (seen.size() != n) {
      std::string text;
      for (size_t i = start; i < start + n; ++i) text += " " + std::to_string(order[i]);
      TB_ERROR("%s: allocations %zu to %zu went to groups%s, expected each backlogged group once", what,
               start, start + n - 1, text.c_str());
    }
  }
}

uint32_t counter_delta(uint32_t now, uint32_t before) { return now - before; }

// Polls CTRL under whatever traffic runs until no clean walk is running.
bool wait_clean(Harness& h, uint64_t limit) {
  uint64_t start = h.cycle;
  while (!h.stop()) {
    if (!(h.apb_read(kRegCtrl) & kCtrlCleanBusy)) return true;
    if (h.cycle - start > limit) {
      TB_ERROR("CTRL.CLEAN_BUSY still set %llu cycles after the region left write-back", (unsigned long long)limit);
      return false;
    }
    h.run(30);
  }
  return false;
}

void random_bytes(Harness& h, uint8_t* data) {
  for (int i = 0; i < kChunkBytes; ++i) data[i] = uint8_t(h.rng.next());
}

// USE CASE 4, HOT SPOT FAIRNESS
// Even groups read hot lines that they share, at every scope, and odd groups spread over 256 lines
// each, all in the streaming region. Every requester holds a queue of ready reads and keeps six
// reads ready or outstanding, and the port takes the head of the next non-empty queue in
// round-robin order over the 64 requesters. Per 4,096-cycle window each group's CNT_ALLOC
// difference is compared with its water-filled share. The counters are read one after another, so
// group g's window starts and ends 2g cycles after group 0's, and its backlog is judged over the
// same cycles.
struct HotSpotLoad {
  const char* label;
  int hot_lines;  // shared by the even groups
  bool every_group;  // a window fails unless every group is backlogged
};

void hot_spot_fairness(Harness& h, const HotSpotLoad& load) {
  standard_setup(h);
  if (!judge_self_check()) return;
  h.request_idle = 0.0;
  h.response_stall = 0.0;
  const int windows = 8;
  const int max_outstanding = 6;

  std::vector<uint64_t> hot;
  std::vector<uint64_t> spread[kGroups];
  std::map<uint64_t, int> spread_owner;
  for (int i = 0; i < load.hot_lines; ++i) {
    hot.push_back(line_of(kStreamBase) + 4096 + uint64_t(i) * 3);
    h.model.track_line(hot.back(), false);
  }
  std::set<uint64_t> hot_set(hot.begin(), hot.end());
  for (int g = 1; g < kGroups; g += 2)
    for (int i = 0; i < 256; ++i) {
      uint64_t line = line_of(kStreamBase) + uint64_t(g / 2) * 256 + uint64_t(i);
      h.model.track_line(line, false);
      spread[g].push_back(line);
      spread_owner[line] = g;
    }

  // READY QUEUES AT THE REQUESTERS
  PortLog log(h);
  std::deque<Request> queues[kRequesters];
  bool loading = true;
  auto new_read = [&](int id, Request& req) {
    int tag = -1;
    for (int attempt = 0; attempt < 256 && tag < 0; ++attempt) {
      int candidate = h.rng.range(0, 255);
      if (!h.tag_free(id, candidate)) continue;
      bool queued = false;
      for (const Request& other : queues[id]) queued = queued || other.tag == candidate;
      if (!queued) tag = candidate;
    }
    if (tag < 0) return false;
    int group = id >> 2;
    bool hot_group = (group & 1) == 0;
    uint64_t line = hot_group ? h.rng.pick(hot) : h.rng.pick(spread[group]);
    int scope = hot_group ? h.rng.range(kScopeDie, kScopeSystem) : kScopeDie;
    uint64_t mask = 0xFFFFFFFFull << (32 * h.rng.range(0, 1));
    req = make_request(kOpRead, scope, line_addr(line) + (h.rng.chance(0.5) ? 64 : 0), mask, id, tag);
    return true;
  };
  // Reads are made after the port drive of the next cycle, so each is ready one cycle on.
  auto refill = [&]() {
    if (!loading) return;
    for (int id = 0; id < kRequesters; ++id)
      while (log.unanswered(id) < max_outstanding) {
        Request req;
        if (!new_read(id, req)) break;
        queues[id].push_back(req);
        log.ready(req, h.cycle + 1);
      }
  };
  std::function<void(uint64_t)> log_tick = h.tick_hook;
  h.tick_hook = [&](uint64_t cycle) {
    log_tick(cycle);
    refill();
  };

  // round robin over the requesters with a ready read
  int next_id = 0;
  h.generator = [&](Request& req) {
    for (int step = 0; step < kRequesters; ++step) {
      int id = (next_id + step) % kRequesters;
      if (queues[id].empty()) continue;
      req = queues[id].front();
      queues[id].pop_front();
      next_id = (id + 1) % kRequesters;
      return true;
    }
    return false;
  };

  auto ar_count = [&](int group, uint64_t from, uint64_t to) {  // ARs in (from, to]
    int count = 0;
    for (const AxiRead& ar : log.ars) {
      if (ar.cycle <= from || ar.cycle > to) continue;
      bool hot_line = hot_set.count(ar.line) != 0;
      if (group < 0 ? hot_line : (!hot_line && spread_owner[ar.line] == group)) ++count;
    }
    return count;
  };

  h.generate = true;
  uint64_t start = h.cycle, start_accepted = h.accepted;
  uint64_t boundary = h.cycle + kWindow;
  uint32_t counts[windows + 1][kGroups];
  uint64_t ends[windows + 1][kGroups];
  int failed = 0, crossed = 0, unjudged = 0, short_of_groups = 0;
  uint64_t least_idle = kNever;
  double worst = 0;
  int worst_group = -1, worst_window = -1;
  uint32_t worst_excess = 0;
  std::vector<int> backlogged_counts;
  for (int k = 0; k <= windows && !h.stop(); ++k, boundary += kWindow) {
    while (h.cycle < boundary && !h.stop()) h.tick();
    for (int g = 0; g < kGroups; ++g) {
      ends[k][g] = h.cycle - 2;  // a counter read returns the events up to two cycles before its setup
      counts[k][g] = h.apb_read(reg_cnt_alloc(g));
    }
    if (h.stop()) break;

    // counters against the ARs of each group's reads
    for (int g = 1; g < kGroups; g += 2) {
      uint64_t end = ends[k][g];
      uint32_t issued = uint32_t(ar_count(g, 0, end));
      uint32_t waiting = uint32_t(outstanding_reads(log, end, g));
      if (counts[k][g] < issued || counts[k][g] > issued + waiting) {
        TB_ERROR("CNT_ALLOC(%d) %u at cycle %llu, but %u ARs were seen for its lines with %u reads outstanding",
                 g, counts[k][g], (unsigned long long)end, issued, waiting);
        ++crossed;
      }
    }
    uint32_t hot_low = 0, hot_high = 0;
    for (int g = 0; g < kGroups; g += 2) hot_low += counts[k][g];
    uint64_t hot_first = ends[k][0], hot_last = ends[k][kGroups - 2];
    uint32_t hot_issued_first = uint32_t(ar_count(-1, 0, hot_first));
    uint32_t hot_issued_last = uint32_t(ar_count(-1, 0, hot_last));
    for (int g = 0; g < kGroups; g += 2) hot_high += uint32_t(outstanding_reads(log, hot_last, g));
    if (hot_low < hot_issued_first || hot_low > hot_issued_last + hot_high) {
      TB_ERROR("CNT_ALLOC of the even groups sum to %u, ARs of the hot lines %u to %u with %u reads outstanding",
               hot_low, hot_issued_first, hot_issued_last, hot_high);
      ++crossed;
    }
    if (k == 0) continue;

    // backlog and allocations of the window
    std::vector<bool> backlogged(kGroups);
    std::vector<uint32_t> alloc(kGroups);
    uint64_t idle[kGroups];
    int saturated = 0;
    uint32_t total = 0;
    for (int g = 0; g < kGroups; ++g) {
      if (ends[k][g] - ends[k - 1][g] != kWindow) TB_ERROR("window of group %d is %llu cycles", g,
                                                            (unsigned long long)(ends[k][g] - ends[k - 1][g]));
      alloc[size_t(g)] = counter_delta(counts[k][g], counts[k - 1][g]);
      idle[g] = log.idle_cycles(g, ends[k - 1][g], ends[k][g]);
      backlogged[size_t(g)] = idle[g] == 0;
      saturated += idle[g] == 0;
      least_idle = std::min(least_idle, idle[g]);
      total += alloc[size_t(g)];
    }

    // the load must hold more reads than the entries can take
    int unanswered = log.unanswered_total();
    if (unanswered <= kEntries)
      TB_ERROR("window %d: only %d reads ready or outstanding at the window end, not more than the %d entries", k,
               unanswered, kEntries);
    backlogged_counts.push_back(saturated);
    // with no group backlogged every share is the group's own allocations, so nothing is judged
    if (saturated == 0) {
      TB_ERROR("window %d: no group backlogged, so the shares cannot differ from the allocations", k);
      ++unjudged;
    }
    if (load.every_group && saturated < kGroups) {
      std::string groups;
      for (int g = 0; g < kGroups; ++g)
        if (!backlogged[size_t(g)]) groups += " " + std::to_string(g);
      TB_ERROR("window %d: groups%s not backlogged, but this load must keep every group waiting", k, groups.c_str());
      ++short_of_groups;
    }

    std::vector<ShareRow> rows = judge_window(backlogged, alloc);
    std::printf("%s window %d (cycles %llu to %llu for group 0), %u allocations, %d groups backlogged\n",
                load.label, k, (unsigned long long)ends[k - 1][0] + 1, (unsigned long long)ends[k][0], total, saturated);
    std::printf("  group  backlogged  idle cycles   share  allocs  deviation  allowed\n");
    for (int g = 0; g < kGroups; ++g) {
      const ShareRow& row = rows[size_t(g)];
      std::printf("  %5d  %10s  %11llu  %6.1f  %6u  %+9.1f  %7u%s\n", g, row.backlogged ? "yes" : "no",
                  (unsigned long long)idle[g], row.share, row.allocations, row.deviation, row.allowed,
                  row.outside ? "  OUTSIDE" : "");
      if (row.outside) {
        ++failed;
        worst_excess = std::max(worst_excess, uint32_t(std::ceil(std::fabs(row.deviation) - row.allowed)));
      }
      if (row.share > 0 && std::fabs(row.deviation) / row.share > worst) {
        worst = std::fabs(row.deviation) / row.share;
        worst_group = g;
        worst_window = k;
      }
    }
  }
  if (h.stop()) {
    std::printf("%s fairness: not measured, the run stopped at cycle %llu\n", load.label, (unsigned long long)h.cycle);
    return;
  }
  double cycles = double(std::max<uint64_t>(log.wait_cycles, 1));
  std::printf("%s load: %.2f reads accepted per cycle, on average %.1f AXI reads in flight and %.1f reads "
              "waiting for an entry\n",
              load.label, double(h.accepted - start_accepted) / double(h.cycle - start), double(log.flight_sum) / cycles,
              double(log.wait_sum) / cycles);
  loading = false;
  h.drain();

  // drained, the counters equal the ARs exactly
  uint32_t hot_total = 0;
  for (int g = 0; g < kGroups; ++g) {
    uint32_t count = h.apb_read(reg_cnt_alloc(g));
    if (g & 1) {
      uint32_t issued = uint32_t(ar_count(g, 0, h.cycle));
      if (count != issued) TB_ERROR("CNT_ALLOC(%d) %u after the drain, %u ARs of its lines", g, count, issued);
    } else {
      hot_total += count;
    }
  }
  uint32_t hot_issued = uint32_t(ar_count(-1, 0, h.cycle));
  if (hot_total != hot_issued)
    TB_ERROR("CNT_ALLOC of the even groups sum to %u after the drain, %u ARs of the hot lines", hot_total, hot_issued);

  std::string per_window;
  for (int count : backlogged_counts) per_window += " " + std::to_string(count);
  std::printf("%s backlogged groups per window:%s\n", load.label, per_window.c_str());
  const char* verdict = failed ? "MISSED" : unjudged || short_of_groups ? "NOT JUDGED" : "MET";
  std::string short_text;
  if (load.every_group)
    short_text = std::to_string(short_of_groups) + " of " + std::to_string(windows) + " windows with a group not backlogged, ";
  std::printf("%s fairness: %d of %d group windows outside 10%% of the fair share (rounded up), worst deviation "
              "%.1f%% of the share (group %d, window %d), worst excess over the allowance %u allocations, "
              "%d of %d windows without a backlogged group, %sfewest idle cycles of a group in a window %llu "
              "(target: none outside) %s\n",
              load.label, failed, windows * kGroups, 100 * worst, worst_group, worst_window, worst_excess, unjudged,
              windows, short_text.c_str(), (unsigned long long)least_idle, verdict);
  if (failed) TB_ERROR("%d group windows outside 10%% of the fair share", failed);
  if (crossed) TB_ERROR("%d counter reads disagree with the ARs", crossed);
}

}  // namespace

// The load of the reference document: eight hot lines, which AXI reads in flight cover for most
// cycles, so only the odd groups are backlogged.
BZM_TEST(uc4_fairness) { hot_spot_fairness(h, {"UC4", 8, false}); }

// 64 hot lines at three scopes are more than the 128 entries can cover, so every even group
// keeps a read waiting and all 16 groups are judged.
BZM_TEST(uc4_fairness_all_groups) { hot_spot_fairness(h, {"UC4 all groups", 64, true}); }

// FAIRNESS PERIODS WITH CREDITS OUTSTANDING
// One entry is freed at a time, far enough apart that a period ends between two allocations and
// several periods end with credits unused. Each run of four allocations must go to the four
// backlogged groups once each.
BZM_TEST(fair_credit_lapse) {
  standard_setup(h);
  h.response_stall = 0.0;
  PortLog log(h);
  uint64_t next = line_of(kStreamBase);
  for (uint32_t period : {1u, 3u, 16u, 64u}) {
    if (h.stop()) break;
    h.apb_write(kRegFairPeriod, period);
    HeldEntries held(h, log, next);
    if (!held.take_all()) break;
    h.run(3 * period + 100);
    std::vector<int> groups = {0, 5, 10, 15};
    held.queue(groups, 6);
    h.run(3 * period + 300);
    std::vector<int> order;
    for (int i = 0; i < 24 && !h.stop(); ++i) {
      int group = held.release_one(3000);
      if (group < 0) {
        TB_ERROR("period %u: no waiter took the entry freed by release %d", period, i);
        break;
      }
      order.push_back(group);
      h.run(period + 200);
    }
    std::string text;
    for (int group : order) text += " " + std::to_string(group);
    TB_INFO("FAIR_PERIOD %u: allocation order%s", period, text.c_str());
    char what[48];
    std::snprintf(what, sizeof what, "FAIR_PERIOD %u", period);
    check_rounds(order, groups, what);
    held.finish();
    next += 256;
  }
}

// CREDITS AFTER AN UNEQUAL PERIOD
// Three entries freed together go to group 4, then group 9 starts to wait with eight reads. At the
// period end group 9 is three below the threshold, so it holds three credits, renewed at every
// later period end while unused, and takes the next three entries freed one at a time; rotation
// alone would alternate. The period phase is not visible at the ports, so a period end may fall
// in the 100 cycles between group 4's allocations and group 9's reads and leave fewer credits.
// Of two repetitions at least one must therefore show all three.
// A credit is spent when the entry is promised but the count rises at the allocation, so a period
// end between the two earns group 9 a fourth credit. With its rotation turn it may then lead by
// five, never by six.
BZM_TEST(fair_credit_catch_up) {
  standard_setup(h);
  h.response_stall = 0.0;
  PortLog log(h);
  const uint32_t period = 1024;
  h.apb_write(kRegFairPeriod, period);
  int caught_up = 0;
  for (int repeat = 0; repeat < 2 && !h.stop(); ++repeat) {
    HeldEntries held(h, log, line_of(kStreamBase) + uint64_t(repeat) * 256);
    if (!held.take_all()) break;
    h.run(2 * period);
    held.queue({4}, 7);
    h.run(100);

    size_t mark = log.ars.size();
    held.release(3);
    uint64_t start = h.cycle;
    while (held.allocations(4, mark) < 3 && h.cycle - start < 2000 && !h.stop()) h.tick();
    if (held.allocations(4, mark) != 3) {
      TB_ERROR("group 4 took %d of three entries freed together", held.allocations(4, mark));
      break;
    }
    held.queue({9}, 8);
    h.run(3 * period);

    std::vector<int> order;
    for (int i = 0; i < 6 && !h.stop(); ++i) {
      int group = held.release_one(3000);
      if (group < 0) {
        TB_ERROR("no waiter took the entry freed by release %d", i);
        break;
      }
      order.push_back(group);
      h.run(200);
    }
    int leading = 0;
    while (leading < int(order.size()) && order[size_t(leading)] == 9) ++leading;
    std::string text;
    for (int group : order) text += " " + std::to_string(group);
    TB_INFO("repetition %d: allocation order%s", repeat, text.c_str());
    if (leading > 5)
      TB_ERROR("group 9 took the first %d freed entries, at most four credits and one turn", leading);
    if (leading >= 3) ++caught_up;
    held.finish();
  }
  if (!h.stop() && caught_up == 0)
    TB_ERROR("in neither repetition did group 9 spend its three credits before group 4 allocated again");
}

// A CREDITED GROUP THAT CANNOT ALLOCATE
// Group 2 pins every way of one set with held fills and group 0 holds the other entries. Group 1
// queues four reads to that set and group 3 eight reads elsewhere. Credits are capped by backlog,
// so however group 1 is credited, at most four freed entries can be kept from group 3.
BZM_TEST(fair_blocked_credit) {
  standard_setup(h);
  h.response_stall = 0.0;
  PortLog log(h);
  const int set = 77;
  uint64_t next = line_of(kStreamBase);
  int round = 0;
  for (uint32_t period : {1u, 32u}) {
    if (h.stop()) break;
    h.apb_write(kRegFairPeriod, period);
    HeldEntries held(h, log, next);

    std::vector<uint64_t> pinned;
    std::vector<std::pair<int, int>> pinned_reads;
    uint64_t start = h.mem->ar_count;
    for (int way = 0; way < kWays; ++way) {
      uint64_t line = line_of(kWbBase) + uint64_t(set) + uint64_t(way + 40 * round) * kSets;
      h.model.track_line(line, false);
      h.mem->hold_line(line);
      pinned.push_back(line);
      int id = 8 + (way & 3);
      pinned_reads.push_back({id, post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, id)});
    }
    if (!wait_ar(h, start + kWays, 5000)) break;
    if (!held.take_all(kEntries - kWays)) break;
    h.run(3 * period + 100);

    const int blocked = 4;
    std::vector<std::pair<int, int>> blocked_reads;
    for (int i = 0; i < blocked; ++i) {
      uint64_t line = line_of(kWbBase) + uint64_t(set) + uint64_t(kWays + i + 40 * round) * kSets;
      h.model.track_line(line, false);
      int id = 4 + i;
      blocked_reads.push_back({id, post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, id)});
    }
    held.queue({3}, 8);
    h.run(3 * period + 300);

    size_t mark = log.ars.size();
    for (int freed = 1; freed <= 8 && !h.stop(); ++freed) {
      held.release_one(period + 400);
      h.run(period + 200);
      int taken = held.allocations(3, mark);
      if (taken < freed - blocked)
        TB_ERROR("FAIR_PERIOD %u: group 3 holds %d of %d freed entries while group 1 waits on a pinned set; "
                 "credits capped by a backlog of %d keep at most %d from it",
                 period, taken, freed, blocked, blocked);
    }
    TB_INFO("FAIR_PERIOD %u: group 3 took %d of 8 freed entries while group 1 waited on a pinned set", period,
            held.allocations(3, mark));

    for (uint64_t line : pinned) h.mem->release_line(line);
    for (auto& read : pinned_reads) h.wait_response(read.first, read.second, nullptr, 20000);
    for (auto& read : blocked_reads) h.wait_response(read.first, read.second, nullptr, 20000);
    held.finish();
    next += 256;
    ++round;
  }
}

// REPLAY QUEUE FULL
// Fifty-six reads of four groups wait for entries, more than the replay queue's 32 port places hold, so
// the rest wait at the request port in group order, followed by a write, a release and two
// acquires. Each run of four allocations still takes each group once, and every request is
// answered.
BZM_TEST(fair_queue_full) {
  standard_setup(h);
  h.response_stall = 0.0;
  PortLog log(h);
  for (uint32_t period : {4u, 0u}) {
    if (h.stop()) break;
    h.apb_write(kRegFairPeriod, period);
    HeldEntries held(h, log, line_of(kStreamBase) + (period ? 0 : 512));
    if (!held.take_all()) break;
    h.run(200);
    std::vector<int> groups = {2, 7, 9, 12};
    uint64_t accepted = h.accepted;
    held.queue(groups, 14);

    // fences and a write-through write wait at the port behind the reads
    uint64_t other = line_of(kWtBase) + 40 + (period ? 0 : 1);
    h.model.track_line(other, false);
    std::vector<std::pair<int, int>> others;
    others.push_back({4, post(h, kOpWrite, kScopeSystem, line_addr(other), ~0ull, 4)});
    others.push_back({4, post(h, kOpRelease, kScopeSystem, 0, 0, 4)});
    others.push_back({13, post(h, kOpAcquire, kScopeDevice, 0, 0, 13)});
    others.push_back({14, post(h, kOpAcquire, kScopeDie, 0, 0, 14)});
    h.run(600);
    TB_INFO("FAIR_PERIOD %u: %llu of 56 waiting reads accepted before the first entry was freed", period,
            (unsigned long long)(h.accepted - accepted));
    std::vector<int> order;
    for (int i = 0; i < 56 && !h.stop(); ++i) {
      int group = held.release_one(3000);
      if (group < 0) {
        TB_ERROR("FAIR_PERIOD %u: no waiter took the entry freed by release %d", period, i);
        break;
      }
      order.push_back(group);
      h.run(std::max(period, 1u) + 150);
    }
    char what[48];
    std::snprintf(what, sizeof what, "FAIR_PERIOD %u, replay queue full", period);
    check_rounds(order, groups, what);
    for (int group : groups)
      if (held.allocations(group) != 14)
        TB_ERROR("%s: group %d allocated %d entries for its 14 reads", what, group, held.allocations(group));
    held.finish();
    for (auto& request : others)
      if (!answered(h, request.first, request.second))
        TB_ERROR("%s: request of id %d tag %d never answered", what, request.first, request.second);
  }
}

// USE CASE 6, MODE CHANGES UNDER TRAFFIC
// Regions 5 and 6 walk every ordered pair of the four policies and CTRL every ordered pair of
// the three merge modes, 1,000 cycles apart, under random traffic with acquires, releases and
// remote writes. Remote agents keep out of a region while it is write-back, since such a region
// is private to the die, and after it leaves write-back until CTRL.CLEAN_BUSY reads 0. The lines
// they write are never written through the slice.
BZM_TEST(uc6_mode_changes) {
  standard_setup(h);
  const int policy_circuit[13] = {0, 1, 2, 3, 0, 2, 1, 3, 2, 0, 3, 1, 0};
  const int mode_circuit[7] = {0, 1, 2, 0, 2, 1, 0};
  const uint64_t bases[2] = {kSwitchA, kSwitchB};
  int position[2] = {0, 6};
  h.program_region(5, kSwitchA, kSwitchA + kRegionSpan - 1, policy_circuit[0]);
  h.program_region(6, kSwitchB, kSwitchB + kRegionSpan - 1, policy_circuit[6]);

  Pool pool;
  add_lines(h, pool, kSwitchA, 12, 4, false, 40);
  add_lines(h, pool, kSwitchA, 4, 2, true, 44);
  add_lines(h, pool, kSwitchB, 12, 4, false, 48);
  add_lines(h, pool, kSwitchB, 4, 2, true, 52);
  add_lines(h, pool, kWtBase, 8, 4, false, 56);
  add_lines(h, pool, kUcBase, 4, 2, true, 60);
  TrafficMix mix;
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();

  std::set<std::pair<int, int>> policy_pairs[2], mode_pairs;
  int mode_position = 0;
  int remote_writes = 0, held_back = 0;
  bool cleaning_region[2] = {false, false};  // left write-back, CLEAN_BUSY not yet seen clear
  h.generate = true;
  for (int step = 0; step < 30 && !h.stop(); ++step) {
    int errors = Log::get().errors();
    for (int i = 0; i < 1000 && !h.stop(); ++i) {
      if (h.rng.chance(0.01)) {
        uint64_t line = h.rng.pick(pool.remote);
        uint64_t region_base = line_addr(line) & ~(kRegionSpan - 1);
        bool cleaning = (region_base == kSwitchA && cleaning_region[0]) || (region_base == kSwitchB && cleaning_region[1]);
        if (h.model.policy_of(line_addr(line)) == kPolicyWb || cleaning) {
          ++held_back;
        } else {
          ++remote_writes;
          int scope = h.rng.chance(0.5) ? kScopeDevice : kScopeSystem;
          int first = h.rng.range(0, kLineBytes - 1);
          int length = h.rng.range(1, 32);
          for (int b = first; b < first + length && b < kLineBytes; ++b)
            h.mem->remote_write(h.cycle, line_addr(line) + uint64_t(b), uint8_t(h.rng.next()), scope);
        }
      }
      h.tick();
      if ((cleaning_region[0] || cleaning_region[1]) && i % 64 == 0 && !(h.apb_read(kRegCtrl) & kCtrlCleanBusy))
        cleaning_region[0] = cleaning_region[1] = false;
    }
    if (step > 0) TB_INFO("step %d: %d scoreboard errors in the 1,000 cycles after the change", step - 1,
                          Log::get().errors() - errors);
    if (step % 5 == 4) {
      int from = mode_circuit[mode_position], to = mode_circuit[mode_position + 1];
      ++mode_position;
      h.apb_write(kRegCtrl, uint32_t(to));
      mode_pairs.insert({from, to});
      TB_INFO("step %d: merge mode %d to %d", step, from, to);
    } else {
      int region = step % 5 < 2 ? 0 : 1;
      int from = policy_circuit[position[region] % 12], to = policy_circuit[position[region] % 12 + 1];
      ++position[region];
      h.program_region(5 + region, bases[region], bases[region] + kRegionSpan - 1, to);
      if (from == kPolicyWb) cleaning_region[region] = true;
      policy_pairs[region].insert({from, to});
      TB_INFO("step %d: region %d from %s to %s", step, 5 + region, policy_name(from), policy_name(to));
    }
  }
  int errors = Log::get().errors();
  for (int i = 0; i < 1000 && !h.stop(); ++i) h.tick();
  wait_clean(h, 20000);
  TB_INFO("step 29: %d scoreboard errors in the 1,000 cycles after the change", Log::get().errors() - errors);
  h.drain();
  for (int region = 0; region < 2; ++region)
    if (policy_pairs[region].size() != 12)
      TB_ERROR("region %d walked %zu of the 12 ordered policy pairs", 5 + region, policy_pairs[region].size());
  if (mode_pairs.size() != 6) TB_ERROR("CTRL walked %zu of the 6 ordered merge-mode pairs", mode_pairs.size());
  std::printf("UC6 mode changes: %zu and %zu policy pairs, %zu merge-mode pairs, %d remote writes (%d held back "
              "from write-back regions), %d scoreboard errors %s\n",
              policy_pairs[0].size(), policy_pairs[1].size(), mode_pairs.size(), remote_writes, held_back,
              Log::get().errors(), Log::get().errors() ? "MISSED" : "MET");
}

// A region holding dirty lines leaves write-back for each other policy under traffic. CLEAN_BUSY
// must read 1 right after the REGION_CTRL write and 0 once the clean walk is complete. The lines
// then read at DIE as memory holds them, since nothing dirty is left, and are handed to a remote
// agent, which writes and releases at DEVICE. A DEVICE acquire and read must see the remote data,
// and no later eviction may overwrite it.
BZM_TEST(uc6_wb_exit_remote) {
  standard_setup(h);
  int round = 0;
  for (int policy : {int(kPolicyWt), int(kPolicyStream), int(kPolicyUc)}) {
    if (h.stop()) break;
    uint64_t base = 0x000000700000ull + uint64_t(round) * kRegionSpan;
    h.program_region(7, base, base + kRegionSpan - 1, kPolicyWb);
    Pool pool;
    add_lines(h, pool, base, 8, 4, false, 90);
    TrafficMix mix;
    mix.bad = 0;
    RandomTraffic traffic(h, pool, mix);
    traffic.attach();
    h.generate = true;
    h.run(3000);
    h.program_region(7, base, base + kRegionSpan - 1, policy);
    if (!(h.apb_read(kRegCtrl) & kCtrlCleanBusy))
      TB_ERROR("write-back to %s: CTRL.CLEAN_BUSY reads 0 right after the region left write-back", policy_name(policy));
    if (!wait_clean(h, 50000)) break;
    h.drain();

    // nothing dirty is left, so the slice and memory agree
    int differ = 0;
    for (uint64_t line : pool.local)
      for (int half = 0; half < 2; ++half) {
        uint64_t addr = line_addr(line) + uint64_t(half) * 64;
        Response rsp = transact(h, kOpRead, kScopeDie, addr, ~0ull, 0);
        uint8_t memory[kChunkBytes];
        memory_chunk(h, addr, memory);
        for (int i = 0; i < kChunkBytes; ++i) differ += !rsp.error && rsp.data[i] != memory[i];
      }
    if (differ)
      TB_ERROR("write-back to %s: %d bytes read from the slice differ from memory after the clean walk",
               policy_name(policy), differ);

    for (uint64_t line : pool.local) h.model.hand_over(line);
    std::vector<std::pair<uint64_t, std::vector<uint8_t>>> written;
    for (uint64_t line : pool.local) {
      std::vector<uint8_t> values(kLineBytes);
      for (int b = 0; b < kLineBytes; ++b) {
        values[size_t(b)] = uint8_t(h.mem->peek(line_addr(line) + uint64_t(b)) ^ uint8_t(h.rng.range(1, 255)));
        h.mem->remote_write(h.cycle, line_addr(line) + uint64_t(b), values[size_t(b)], kScopeDevice);
      }
      written.push_back({line, values});
    }
    h.tick();
    transact(h, kOpAcquire, kScopeDevice, 0, 0, 0);
    for (auto& entry : written)
      for (int half = 0; half < 2; ++half) {
        Response rsp = transact(h, kOpRead, kScopeDevice, line_addr(entry.first) + uint64_t(half) * 64, ~0ull, 0);
        expect_bytes(rsp, ~0ull, entry.second.data() + half * 64, policy_name(policy));
      }

    // evict through the sets, then memory must still hold the remote data
    for (int k = 1; k <= 20 && !h.stop(); ++k)
      for (int s = 90; s < 94; ++s) {
        uint64_t other = line_of(kWbBase) + uint64_t(s) + uint64_t(k + 20 * round) * kSets;
        h.model.track_line(other, false);
        post(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 8 + (k & 3));
      }
    h.drain();
    int overwritten = 0;
    for (auto& entry : written)
      for (int b = 0; b < kLineBytes; ++b)
        overwritten += h.mem->peek(line_addr(entry.first) + uint64_t(b)) != entry.second[size_t(b)];
    if (overwritten)
      TB_ERROR("write-back to %s: %d remote bytes overwritten in memory after the change completed",
               policy_name(policy), overwritten);
    ++round;
  }
}

// COUNTERS
// Streaming reads at every scope on two lines per group, with acquires. A streaming read never
// allocates a way, so each read either merges or allocates an entry that issues one AR: per group
// CNT_ALLOC equals the ARs of its lines and CNT_MERGE the reads less the ARs. A no-merge phase then
// adds no merge. CNT_ACQ_STALL is bounded by the acquires' waits seen at the port, and a held
// fill gives it a lower bound.
BZM_TEST(counters_stream_exact) {
  standard_setup(h);
  h.response_stall = 0.0;
  PortLog log(h);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  std::vector<uint64_t> lines[kGroups];
  std::map<uint64_t, int> owner;
  for (int g = 0; g < kGroups; ++g)
    for (int i = 0; i < 2; ++i) {
      uint64_t line = line_of(kStreamBase) + 700 + uint64_t(g * 2 + i);
      h.model.track_line(line, false);
      lines[g].push_back(line);
      owner[line] = g;
    }
  h.generator = [&](Request& req) {
    int id = h.rng.range(0, kRequesters - 1);
    if (h.outstanding(id) >= 4 || h.acquire_open(id)) return false;
    int tag = h.alloc_tag(id);
    if (tag < 0) return false;
    int roll = h.rng.range(0, 99);
    uint64_t line = h.rng.pick(lines[id >> 2]);
    uint64_t addr = line_addr(line) + (h.rng.chance(0.5) ? 64 : 0);
    uint64_t mask = h.rng.chance(0.7) ? 0xFFFFFFFFull << (32 * h.rng.range(0, 1)) : (h.rng.next() | 1);
    int op = roll < 88 ? kOpRead : roll < 96 ? kOpAcquire : kOpRead;
    req = make_request(op, h.rng.range(kScopeDie, kScopeSystem), addr, mask, id, tag);

    // malformed requests, which must count nothing
    if (roll == 96 || roll == 97) req.op = h.rng.range(kOpDrop + 1, 7);
    if (roll == 98) req.scope = kScopeReserved;
    if (roll == 99) req.mask = 0;
    return true;
  };

  auto check = [&](const char* phase, uint32_t merges_expected_min) {
    int reads[kGroups] = {}, issued[kGroups] = {};
    for (const ReadRecord& read : log.reads) ++reads[read.group];
    for (const AxiRead& ar : log.ars) {
      auto it = owner.find(ar.line);
      if (it != owner.end()) ++issued[it->second];
    }
    uint32_t merges = h.apb_read(kRegCntMerge);
    int total_reads = 0, total_issued = 0;
    for (int g = 0; g < kGroups; ++g) {
      uint32_t count = h.apb_read(reg_cnt_alloc(g));
      if (count != uint32_t(issued[g]))
        TB_ERROR("%s: CNT_ALLOC(%d) %u, %d ARs of the group's lines", phase, g, count, issued[g]);
      total_reads += reads[g];
      total_issued += issued[g];
    }
    if (merges != uint32_t(total_reads - total_issued))
      TB_ERROR("%s: CNT_MERGE %u, expected %d reads less %d ARs", phase, merges, total_reads, total_issued);
    if (merges < merges_expected_min) TB_ERROR("%s: CNT_MERGE %u, the traffic merged too little to test it", phase, merges);
    TB_INFO("%s: %d reads, %d allocations, CNT_MERGE %u", phase, total_reads, total_issued, merges);
    return merges;
  };

  h.generate = true;
  h.run(15000);
  h.drain();
  uint32_t merges = check("scoped mode", 100);

  h.apb_write(kRegCtrl, kModeNoMerge);
  h.generate = true;
  h.run(5000);
  h.drain();
  uint32_t after = check("no-merge mode", 0);
  if (after != merges) TB_ERROR("CNT_MERGE rose from %u to %u in no-merge mode", merges, after);
  h.apb_write(kRegCtrl, kModeScoped);

  uint32_t stall = h.apb_read(kRegCntAcqStall);
  if (stall > log.acquire_cycles)
    TB_ERROR("CNT_ACQ_STALL %u above the %llu cycles the %llu acquires were outstanding", stall,
             (unsigned long long)log.acquire_cycles, (unsigned long long)log.acquires);

  // a clear under traffic drops the events before its access phase and keeps those from it on
  h.generate = true;
  h.run(1000);
  uint64_t setup = h.cycle;
  h.apb_write(kRegCntCtrl, 1);
  h.run(uint64_t(h.rng.range(50, 500)));
  uint64_t upto = h.cycle - 2;
  uint64_t read_bytes = h.read_counter64(kRegCntRdBytesLo);
  uint64_t expected = 32 * (log.beats_by(upto) - log.beats_by(setup));
  if (read_bytes != expected)
    TB_ERROR("CNT_RD_BYTES %llu after a clear under traffic, the R beats of cycles %llu to %llu give %llu",
             (unsigned long long)read_bytes, (unsigned long long)setup + 1, (unsigned long long)upto,
             (unsigned long long)expected);
  h.drain();
  r_base = h.mem->r_beats;
  w_base = h.mem->w_beats;
  h.apb_write(kRegCntCtrl, 1);

  stall = h.apb_read(kRegCntAcqStall);

  // one acquire waits for a held DIE fill
  uint64_t line = lines[3][0];
  h.mem->hold_line(line);
  int read = post(h, kOpRead, kScopeDie, line_addr(line), kLowSector, 12);
  uint64_t issued_before = h.mem->ar_count;
  wait_ar(h, issued_before + 1);
  int acquire = post(h, kOpAcquire, kScopeDie, 0, 0, 40);
  h.run(400);
  uint64_t released = h.cycle;
  h.mem->release_line(line);
  h.wait_response(12, read);
  h.wait_response(40, acquire);
  h.run(4);
  uint64_t accepted = h.accept_cycle[Harness::key(40, acquire)];
  uint64_t answered = h.answer_cycle[Harness::key(40, acquire)];
  uint32_t waited = h.apb_read(kRegCntAcqStall) - stall;
  // an acquire with nothing to wait for is answered within 8 cycles, so this one was ordered by then
  uint64_t floor = released > accepted + 8 ? released - accepted - 8 : 0;
  if (waited < floor || waited > answered - accepted)
    TB_ERROR("CNT_ACQ_STALL rose by %u for an acquire accepted @%llu, answered @%llu, whose fill was held "
             "until @%llu",
             waited, (unsigned long long)accepted, (unsigned long long)answered, (unsigned long long)released);
  h.drain();
  check_counters(h, r_base, w_base);
}

// Reads, writes, acquires and releases at every scope on write-back and write-through lines
// owned by one group each, fewer than 16 lines a set so nothing is evicted. Every entry then
// fetches once, so after the drain each group's CNT_ALLOC equals the ARs of its lines.
BZM_TEST(counters_alloc_exact) {
  standard_setup(h);
  PortLog log(h);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Pool pools[kGroups];
  std::map<uint64_t, int> owner;
  for (int g = 0; g < kGroups; ++g) {
    add_lines(h, pools[g], kWbBase, 2, 2, false, 2 * g);
    add_lines(h, pools[g], kWtBase, 1, 1, false, 32 + g);
    for (uint64_t line : pools[g].local) owner[line] = g;
  }
  Pool all;
  RandomTraffic masks(h, all, TrafficMix());
  h.generator = [&](Request& req) {
    int id = h.rng.range(0, kRequesters - 1);
    if (h.outstanding(id) >= 4 || h.acquire_open(id)) return false;
    int tag = h.alloc_tag(id);
    if (tag < 0) return false;
    int roll = h.rng.range(0, 99);
    int op = roll < 50 ? kOpRead : roll < 80 ? kOpWrite : roll < 90 ? kOpAcquire : kOpRelease;
    uint64_t line = h.rng.pick(pools[id >> 2].local);
    uint64_t addr = line_addr(line) + (h.rng.chance(0.5) ? 64 : 0);
    req = make_request(op, h.rng.range(kScopeDie, kScopeSystem), addr, masks.random_mask(h.rng.chance(0.5)), id, tag);
    fill_random(h, req);
    return true;
  };
  h.generate = true;
  h.run(20000);
  h.drain();
  int issued[kGroups] = {};
  for (const AxiRead& ar : log.ars) {
    auto it = owner.find(ar.line);
    if (it != owner.end()) ++issued[it->second];
  }
  int total = 0;
  for (int g = 0; g < kGroups; ++g) {
    uint32_t count = h.apb_read(reg_cnt_alloc(g));
    if (count != uint32_t(issued[g])) TB_ERROR("CNT_ALLOC(%d) %u, %d ARs of the group's lines", g, count, issued[g]);
    total += issued[g];
  }
  if (total < 100) TB_ERROR("only %d allocations, too few to test the counters", total);
  TB_INFO("%d allocations over %zu reads", total, log.reads.size());
  check_counters(h, r_base, w_base);
}

// DESIGN REVIEW, POISON WITH DIRTY SECTORS
// Sector 0 of a write-back line is written whole, so it is dirty without a fetch. A read of the
// high half misses, and its fill returns SLVERR, which poisons the sectors the burst brought. The
// dirty sector still reads without error and is written back at eviction. A partial write into a
// poisoned sector is answered with an error and leaves the sector clean, so the eviction neither
// writes it back nor counts a drop.
BZM_TEST(poison_dirty_sectors) {
  standard_setup(h);
  h.response_stall = 0.0;
  PortLog log(h);
  uint64_t line = line_of(kWbBase) + 133;
  h.model.track_line(line, false);
  uint64_t addr = line_addr(line);
  uint8_t dirty[kChunkBytes];
  random_bytes(h, dirty);
  Response write = transact(h, kOpWrite, kScopeDie, addr, kLowSector, 1, dirty);
  expect_error(write, false, "full-sector write to sector 0");
  h.drain();

  h.mem->force_read_error(line, kRespSlvErr);
  size_t mark = log.ars.size();
  Response failed = transact(h, kOpRead, kScopeDie, addr + 64, kLowSector, 2);
  if (log.ars_since(mark, line) != 1) {
    TB_ERROR("the read of sector 2 made %d AXI reads of the line, so the failed fill was not reached",
             log.ars_since(mark, line));
    h.drain();
    return;
  }
  expect_error(failed, true, "read of sector 2 whose fill failed");
  const AxiRead& fill = log.ars[log.ars.size() - 1];
  bool brought[kSectors] = {};
  for (int b = 0; b < fill.beats; ++b) brought[(fill.addr >> 5 & 3) + uint64_t(b)] = true;
  if (brought[0]) TB_ERROR("the fill fetched sector 0, which was valid and dirty");

  for (int sector = 0; sector < kSectors; ++sector) {
    Response rsp = transact(h, kOpRead, kScopeDie, addr + uint64_t(sector / 2) * 64,
                            0xFFFFFFFFull << (32 * (sector & 1)), 3);
    char what[64];
    std::snprintf(what, sizeof what, "read of sector %d after the failed fill", sector);
    expect_error(rsp, brought[sector], what);
    if (sector == 0) expect_bytes(rsp, kLowSector, dirty, "dirty sector next to poisoned ones");
  }

  // a partial write into the last poisoned sector is refused and leaves it clean
  int poisoned = 3;
  while (poisoned > 0 && !brought[poisoned]) --poisoned;
  uint8_t partial[kChunkBytes];
  random_bytes(h, partial);
  uint64_t poisoned_addr = addr + uint64_t(poisoned / 2) * 64;
  Response refused = transact(h, kOpWrite, kScopeDie, poisoned_addr, 0xFFull << (32 * (poisoned & 1)), 4, partial);
  expect_error(refused, true, "partial write into a poisoned sector");
  uint8_t before[kSectorBytes];
  for (int i = 0; i < kSectorBytes; ++i) before[i] = h.mem->peek(addr + uint64_t(poisoned) * 32 + uint64_t(i));

  uint64_t aw = h.mem->aw_count;
  for (int way = 1; way <= 20 && !h.stop(); ++way) {
    uint64_t other = line + uint64_t(way) * kSets;
    h.model.track_line(other, false);
    transact(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 5);
  }
  h.drain();
  if (h.mem->aw_count == aw) TB_ERROR("no write-back at eviction of the line with a dirty sector");
  for (int i = 0; i < kSectorBytes; ++i)
    if (h.mem->peek(addr + uint64_t(i)) != dirty[i]) {
      TB_ERROR("memory byte %d of the dirty sector is %02x after eviction, expected %02x", i,
               h.mem->peek(addr + uint64_t(i)), dirty[i]);
      break;
    }
  for (int i = 0; i < kSectorBytes; ++i)
    if (h.mem->peek(addr + uint64_t(poisoned) * 32 + uint64_t(i)) != before[i]) {
      TB_ERROR("byte %d of poisoned sector %d reached memory at eviction", i, poisoned);
      break;
    }
  uint32_t drops = h.apb_read(kRegCntPoisonDrop);
  if (drops != 0) TB_ERROR("CNT_POISON_DROP %u, expected 0 with no poisoned sector dirty", drops);
  uint32_t fills_failed = h.apb_read(kRegCntRdErr);
  if (fills_failed != 1) TB_ERROR("CNT_RD_ERR %u, expected 1", fills_failed);
  Response again = transact(h, kOpRead, kScopeDie, addr, ~0ull, 6);
  expect_error(again, false, "read after eviction");
  expect_bytes(again, kLowSector, dirty, "written-back dirty sector read again");
  h.drain();
}

// DESIGN REVIEW, WRITE ERROR AT EVICTION
// A dirty write-back line is evicted and its write gets SLVERR. The line enters the failed-write
// table, so a read that misses on it gets an error without an AXI read until the table is cleared.
BZM_TEST(err_bresp_eviction) {
  standard_setup(h);
  PortLog log(h);
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  h.apb_write(kRegIrqEnable, kErrWr);
  uint64_t line = line_of(kWbBase) + 141;
  h.model.track_line(line, false);
  uint8_t data[kChunkBytes];
  random_bytes(h, data);
  transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 1, data);
  Response release = transact(h, kOpRelease, kScopeSystem, 0, 0, 1);
  expect_error(release, false, "release after a write-back write");
  h.mem->force_write_error(line, kRespSlvErr);
  for (int way = 1; way <= 20 && !h.stop(); ++way) {
    uint64_t other = line + uint64_t(way) * kSets;
    h.model.track_line(other, false);
    transact(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 2);
  }
  h.drain();
  uint32_t status = h.apb_read(kRegErrStatus);
  if (!(status & kErrWr)) TB_ERROR("ERR_STATUS %08x lacks WR_ERR after the eviction's BRESP error", status);
  if (h.apb_read(kRegCntWrErr) != 1) TB_ERROR("CNT_WR_ERR is not 1");
  uint32_t in_table = h.apb_read(kRegFwtCtrl) & 0x1F;
  if (in_table != 1) TB_ERROR("failed-write table holds %u lines, expected 1", in_table);

  size_t mark = log.ars.size();
  Response missed = transact(h, kOpRead, kScopeSystem, line_addr(line), ~0ull, 3);
  expect_error(missed, true, "read of an evicted line whose write failed");
  if (log.ars_since(mark, line)) TB_ERROR("read of a line in the failed-write table went downstream");
  h.apb_write(kRegFwtCtrl, 1);
  h.run(8);
  Response after = transact(h, kOpRead, kScopeSystem, line_addr(line), ~0ull, 3);
  expect_error(after, false, "read after the failed-write table was cleared");
  h.drain();
  check_counters(h, r_base, w_base);
}

// MODE WRITES AND REQUESTS IN FLIGHT
// A write that captured write-through, streaming or uncached waits behind a held fill of its
// sector while the region turns write-back. It keeps its policy, so it reaches memory and its
// writer's release waits for the B. Then an entry born closed in no-merge mode stays closed once
// the mode is back to scoped, so a second read of its sector cannot merge into it.
BZM_TEST(mode_change_in_flight) {
  standard_setup(h);
  h.response_stall = 0.0;
  PortLog log(h);
  int round = 0;
  for (int policy : {int(kPolicyWt), int(kPolicyStream), int(kPolicyUc)}) {
    if (h.stop()) break;
    h.program_region(5, kSwitchA, kSwitchA + kRegionSpan - 1, policy);
    uint64_t line = line_of(kSwitchA) + 300 + uint64_t(round);
    h.model.track_line(line, false);
    h.mem->hold_line(line);
    uint64_t issued = h.mem->ar_count;
    int read = post(h, kOpRead, kScopeDie, line_addr(line), kLowSector, 1);
    if (!wait_ar(h, issued + 1)) break;
    uint8_t data[kChunkBytes];
    random_bytes(h, data);
    int write = post(h, kOpWrite, kScopeDevice, line_addr(line), 0xFF, 20, data);
    h.run(60);
    if (!h.accept_cycle.count(Harness::key(20, write)) || answered(h, 20, write)) {
      TB_ERROR("%s: the write to a sector with a held fill was not accepted and waiting", policy_name(policy));
      break;
    }
    h.program_region(5, kSwitchA, kSwitchA + kRegionSpan - 1, kPolicyWb);
    uint64_t aw = h.mem->aw_count;
    int release = post(h, kOpRelease, kScopeDevice, 0, 0, 20);
    h.run(100);
    if (answered(h, 20, release))
      TB_ERROR("%s: release answered while its requester's write waited for a held fill", policy_name(policy));
    h.mem->release_line(line);
    h.wait_response(1, read);
    h.wait_response(20, write);
    Response released;
    h.wait_response(20, release, &released);
    expect_error(released, false, "release after the region turned write-back");
    h.drain();
    if (h.mem->aw_count == aw)
      TB_ERROR("%s write accepted before the region turned write-back never went downstream", policy_name(policy));
    for (int i = 0; i < 8; ++i)
      if (h.mem->peek(line_addr(line) + uint64_t(i)) != data[i]) {
        TB_ERROR("%s write accepted before the region turned write-back: memory byte %d is %02x, expected %02x",
                 policy_name(policy), i, h.mem->peek(line_addr(line) + uint64_t(i)), data[i]);
        break;
      }
    ++round;
  }

  h.apb_write(kRegCtrl, kModeNoMerge);
  uint64_t line = line_of(kStreamBase) + 900;
  h.model.track_line(line, false);
  h.mem->hold_line(line);
  size_t mark = log.ars.size();
  int first = post(h, kOpRead, kScopeDevice, line_addr(line), kLowSector, 2);
  uint64_t start = h.cycle;
  while (log.ars_since(mark, line) == 0 && h.cycle - start < 2000 && !h.stop()) h.tick();
  h.apb_write(kRegCtrl, kModeScoped);
  h.run(2);
  uint32_t merges = h.apb_read(kRegCntMerge);
  int second = post(h, kOpRead, kScopeDevice, line_addr(line), kLowSector, 6);
  h.run(200);
  h.mem->release_line(line);
  h.wait_response(2, first);
  h.wait_response(6, second);
  h.drain();
  uint32_t after = h.apb_read(kRegCntMerge);
  if (after != merges) TB_ERROR("a read merged into an entry born closed in no-merge mode (CNT_MERGE %u to %u)", merges, after);
  if (log.ars_since(mark, line) != 2)
    TB_ERROR("%d AXI reads of the line, expected one for each of two reads that cannot merge", log.ars_since(mark, line));
}

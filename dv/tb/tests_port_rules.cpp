#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kDefaultBase = 0x000000800000ull;  // in no region
constexpr uint64_t kLeaveBase = 0x000000600000ull;  // region 6, leaves write-back
constexpr uint64_t kAcquireBound = 8;  // cycles from acceptance to the answer, empty wait

bool clean_busy(Harness& h) { return (h.apb_read(kRegCtrl) & kCtrlCleanBusy) != 0; }

void prompt_setup(Harness& h) {
  standard_setup(h);
  h.response_stall = 0.0;
  fast_slave(h);
}

// Waits at most `limit` cycles for the port to take every request waiting for it.
void wait_port_empty(Harness& h, uint64_t limit) {
  for (uint64_t start = h.cycle; h.queued() && !h.stop() && h.cycle - start < limit;) h.tick();
}

// Posts `count` full-mask writes to new lines from `next_line`, whose Bs memory holds, the k-th
// by requester first_id + k % ids. Adds the lines to `lines` and returns the tags.
std::vector<int> post_held_burst(Harness& h, int count, uint64_t& next_line, std::vector<uint64_t>& lines,
                                 int scope = kScopeDie, int first_id = 0, int ids = kRequesters) {
  std::vector<int> tags;
  for (int k = 0; k < count; ++k) {
    lines.push_back(next_line);
    tags.push_back(post_held_write(h, next_line++, scope, first_id + k % ids));
  }
  return tags;
}

// Returns the held Bs of `lines` one every `gap` cycles.
void release_spaced(Harness& h, const std::vector<uint64_t>& lines, uint64_t gap) {
  for (uint64_t line : lines) {
    h.mem->release_write_line(line);
    h.run(gap);
  }
}

// Posts a DEVICE read of `line` whose fill memory holds, and waits for its AR. Returns the
// read's tag, or -1 after an error.
int held_device_read(Harness& h, uint64_t line) {
  h.model.track_line(line, false);
  h.mem->hold_line(line);
  int tag = post(h, kOpRead, kScopeDevice, line_addr(line), ~0ull, 0);
  if (wait_line_ar(h, line, 500) < 0) {
    TB_ERROR("no AR for the DEVICE read");
    return -1;
  }
  return tag;
}

// AXI writes and Bs of each line, with their cycles
class WriteWatch {
 public:
  explicit WriteWatch(Harness& h) : h_(h), aws_(h.mem->aw_count), bs_(h.mem->b_count) {
    h.tick_hook = [this](uint64_t cycle) { sample(cycle); };
  }
  ~WriteWatch() { h_.tick_hook = nullptr; }

  std::map<uint64_t, uint64_t> first_aw;  // line to the cycle of its first AW
  std::map<uint64_t, uint64_t> first_b;

 private:
  void sample(uint64_t cycle) {
    if (h_.mem->aw_count != aws_) {
      aws_ = h_.mem->aw_count;
      uint64_t line = line_of(h_.mem->last_aw_addr);
      if (!first_aw.count(line)) first_aw[line] = cycle;
    }
    if (h_.mem->b_count != bs_) {
      bs_ = h_.mem->b_count;
      if (!first_b.count(h_.mem->last_b_line)) first_b[h_.mem->last_b_line] = h_.mem->last_b_cycle;
    }
  }
  Harness& h_;
  uint64_t aws_, bs_;
};

}  // namespace

// ACQUIRE BEHIND A FULL REPLAY QUEUE
// The default policy becomes write-through before any write, so no clean walk runs. Memory
// holds every B. One full-mask write per cycle to a new line follows, 44 to 50 of them, so 16
// take the write buffer and the rest wait in the replay queue for an entry, or in the port
// stage once the queue has no place for them. A DEVICE acquire is offered right behind them.
// No read is ever sent and no AXI read is issued, so its wait is empty, and it must be
// answered within 8 cycles of its acceptance. Up to 49 writes (16 in the buffer, 32 in the
// queue and one in the port stage) leave the acquire a stage place, so it must be accepted
// before any B returns; behind 50 the port is full. About 1,500 cycles after that, or 300
// cycles after it was offered when the port has not taken it, the Bs return one every 50
// cycles, and every write must then be answered.
BZM_TEST(acquire_replay_full) {
  h.reset_slice();
  h.apb_write(kRegCtrl, uint32_t(kPolicyWt) << 4);
  h.apb_write(kRegCntCtrl, 1);
  if (clean_busy(h)) TB_ERROR("CLEAN_BUSY set by a policy write before any write");
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  fast_slave(h);
  watch_fence_answers(h);
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 20;

  constexpr int kAcquirer = 60;
  constexpr int kHeldWrites = 16 + 32 + 1;  // write buffer, queue places of the port, one stage place
  uint64_t next_line = line_of(kDefaultBase);
  for (int writes = 44; writes <= kHeldWrites + 1 && !h.stop(); ++writes) {
    uint64_t reads = h.mem->ar_count;
    std::vector<uint64_t> lines;
    std::vector<int> tags = post_held_burst(h, writes, next_line, lines);
    int tag = post(h, kOpAcquire, kScopeDevice, 0, 0, kAcquirer);
    int key = Harness::key(kAcquirer, tag);
    int waiting = -1;
    if (wait_accepted(h, kAcquirer, tag, 300)) {
      waiting = 0;
      for (int k = 0; k < writes; ++k) waiting += !answered(h, k, tags[size_t(k)]);
      wait_answered(h, kAcquirer, tag, 1500);
    } else if (writes <= kHeldWrites) {
      TB_ERROR("%d writes: the acquire was not accepted within 300 cycles, while the port stage had a place for it",
               writes);
    }
    release_spaced(h, lines, 50);
    if (!wait_accepted(h, kAcquirer, tag, 5000)) {
      TB_ERROR("%d writes: the acquire was not accepted within 5000 cycles of the Bs' return", writes);
      break;
    }
    if (h.mem->ar_count != reads)
      TB_ERROR("%d writes: an AXI read was issued, so the acquire's wait is not empty by construction", writes);
    if (!h.wait_response(kAcquirer, tag, nullptr, 5000)) break;
    uint64_t accepted = h.accept_cycle[key], delay = counted_delay(h, key);
    uint64_t offered = h.accept_cycle[Harness::key(writes - 1, tags.back())] + 1;
    TB_INFO("%d writes: acquire offered @%llu, accepted @%llu %s, answered %llu counted cycles after its acceptance",
            writes, (unsigned long long)offered, (unsigned long long)accepted,
            waiting < 0 ? "after the Bs' return" : ("with " + std::to_string(waiting) + " writes unanswered").c_str(),
            (unsigned long long)delay);
    if (delay > kAcquireBound)
      TB_ERROR("%d writes: DEVICE acquire with no fill pending answered %llu counted cycles after its acceptance @%llu, "
               "bound %llu",
               writes, (unsigned long long)delay, (unsigned long long)accepted, (unsigned long long)kAcquireBound);
    for (int k = 0; k < writes && !h.stop(); ++k) h.wait_response(k, tags[size_t(k)], nullptr, 5000);
    h.drain();
    if (h.mem->ar_count != reads) TB_ERROR("%d writes: AXI reads issued for writes only", writes);
  }
}

// ACQUIRES IN A CLEAN WALK WITH THE WRITE BUFFER BUSY
// Region 6 holds 1024 dirty lines, four in every set, and leaves write-back. While
// the walk runs, rounds of 48 full-mask write-through writes to new lines, one per cycle, take
// every write buffer entry and fill the replay queue, as in acquire_replay_full, and a DEVICE or
// SYSTEM acquire follows each round. Memory holds the Bs for 300 cycles and then returns one
// every 10 cycles. The walk's write-backs then find every entry busy. Every write is full-sector, so no AXI read is issued and every acquire's
// wait is empty. Each must be answered within 8 cycles of its acceptance.
BZM_TEST(acquire_walk_buffer_busy) {
  acquire_bound_setup(h);
  constexpr int kBurst = 48;
  constexpr int kQueuePlaces = 32;  // replay queue places open to port reads, writes and drops

  h.program_region(6, kLeaveBase, kLeaveBase + kRegionSpan - 1, kPolicyWb);
  write_dirty_lines(h, kLeaveBase, 1024, 12);
  uint64_t reads = h.mem->ar_count;
  h.program_region(6, kLeaveBase, kLeaveBase + kRegionSpan - 1, kPolicyWt);
  if (!clean_busy(h)) TB_ERROR("CLEAN_BUSY clear right after the region left write-back");

  // writes waiting when the acquire is accepted
  int waiting = 0;
  h.accept_hook = [&](const Request& req, uint64_t) {
    if (req.op != kOpAcquire) return;
    waiting = 0;
    for (int k = 0; k < kBurst; ++k) waiting += h.outstanding(k);
  };

  int acquires = 0, late = 0, full = 0;
  uint64_t worst = 0, next_line = line_of(kWtBase);
  for (int n = 0; n < 24 && !h.stop(); ++n) {
    if (!clean_busy(h)) break;
    std::vector<uint64_t> lines;
    post_held_burst(h, kBurst, next_line, lines);
    int id = 56 + n % 8;
    int scope = n & 1 ? kScopeSystem : kScopeDevice;
    int tag = post(h, kOpAcquire, scope, 0, 0, id);
    int key = Harness::key(id, tag);
    wait_accepted(h, id, tag, 300);
    wait_answered(h, id, tag, 300);
    release_spaced(h, lines, 10);
    if (!wait_accepted(h, id, tag, 5000)) {
      TB_ERROR("acquire %d not accepted within 5000 cycles of the Bs' return", n);
      break;
    }
    if (h.mem->ar_count != reads) TB_ERROR("an AXI read was issued, so the acquires' wait is not empty by construction");
    if (!wait_answered(h, id, tag, 5000)) {
      TB_ERROR("%s acquire %d unanswered 5000 cycles after the Bs' return", scope_name(scope), n);
      break;
    }
    uint64_t delay = counted_delay(h, key);
    worst = std::max(worst, delay);
    full += waiting >= kQueuePlaces;
    TB_INFO("%s acquire %d accepted @%llu with %d writes waiting, answered after %llu counted cycles", scope_name(scope), n,
            (unsigned long long)h.accept_cycle[key], waiting, (unsigned long long)delay);
    if (delay > kAcquireBound && late++ < 4)
      TB_ERROR("%s acquire %d with no fill pending answered %llu counted cycles after its acceptance @%llu, bound %llu",
               scope_name(scope), n, (unsigned long long)delay, (unsigned long long)h.accept_cycle[key],
               (unsigned long long)kAcquireBound);
    ++acquires;
    for (int k = 0; k < kBurst && !h.stop(); ++k)
      while (h.outstanding(k) && !h.stop()) h.tick();
  }
  TB_INFO("%d acquires during the walk, %d with at least %d writes waiting, %d late, worst %llu cycles", acquires,
          full, kQueuePlaces, late, (unsigned long long)worst);
  if (acquires < 8) TB_ERROR("only %d acquires were answered during the walk", acquires);
  h.accept_hook = nullptr;
  if (full < 4) TB_ERROR("only %d of %d acquires met a full replay queue, so the case is not reached", full, acquires);
  if (late) TB_ERROR("%d of %d acquires answered later than %llu cycles", late, acquires, (unsigned long long)kAcquireBound);

  if (!wait_walk_end(h, 60000, 50)) TB_ERROR("CLEAN_BUSY still set 60000 cycles after the last round");
  h.drain();
  if (h.mem->ar_count != reads) TB_ERROR("AXI reads issued for full-sector writes only");
}

namespace {

// Sends an acquire whose wait the caller has made empty, and checks that it is answered within
// kAcquireBound cycles of its acceptance. When the port has not taken it after 500 cycles, or
// it is unanswered 300 cycles after its acceptance, `release` returns what the test holds, so
// that the run goes on and the delay is measured. Returns whether the acquire was judged.
bool empty_wait_acquire(Harness& h, int id, int scope, const char* what, const std::function<void()>& release) {
  int tag = post(h, kOpAcquire, scope, 0, 0, id);
  int key = Harness::key(id, tag);
  bool held = wait_accepted(h, id, tag, 500);
  bool released = false;
  if (!held || !wait_answered(h, id, tag, 300)) {
    release();
    released = true;
  }
  if (!wait_accepted(h, id, tag, 5000) || !wait_answered(h, id, tag, 5000)) {
    TB_ERROR("%s: the %s acquire is unanswered 5000 cycles after the test's holds were returned", what,
             scope_name(scope));
    return false;
  }
  uint64_t accepted = h.accept_cycle[key], delay = counted_delay(h, key);
  int others = 0;
  for (const auto& answer : h.answer_cycle)
    others += answer.first != key && answer.second >= accepted && answer.second <= accepted + kAcquireBound;
  TB_INFO("%s: %s acquire accepted @%llu%s, answered %llu counted cycles after its acceptance, %d other answers in its "
          "first %llu cycles", what, scope_name(scope), (unsigned long long)accepted,
          held ? "" : " after the holds were returned", (unsigned long long)delay, others,
          (unsigned long long)kAcquireBound);

  // Taken only after the holds were returned, it meets their answers at the response port.
  if (!held) {
    TB_INFO("%s: acquire not judged, the port took it only after the holds were returned", what);
  } else if (delay > kAcquireBound)
    TB_ERROR("%s: %s acquire with an empty wait answered %llu counted cycles after its acceptance @%llu, bound %llu", what,
             scope_name(scope), (unsigned long long)delay, (unsigned long long)h.accept_cycle[key],
             (unsigned long long)kAcquireBound);
  if (!released) release();
  return held;
}

}  // namespace

// ACQUIRE WITH EVERY FENCE BUSY
// A DEVICE read's fill is held, and 15, 16 or 20 DEVICE acquires wait for it. A SYSTEM acquire
// then has an empty wait, because the only pending fill is narrower, and must be answered
// within 8 cycles of its acceptance.
BZM_TEST(acquire_fences_waiting) {
  prompt_setup(h);
  watch_fence_answers(h);
  int round = 0;
  for (int waiting : {15, 16, 20}) {
    if (h.stop()) break;
    uint64_t line = line_of(kWbBase) + 500 + uint64_t(round++);
    int read = held_device_read(h, line);
    if (read < 0) return;
    std::vector<int> tags;
    for (int k = 0; k < waiting; ++k) tags.push_back(post(h, kOpAcquire, kScopeDevice, 0, 0, 8 + 2 * k));
    h.run(60);
    for (int k = 0; k < waiting; ++k)
      if (answered(h, 8 + 2 * k, tags[size_t(k)])) TB_ERROR("a DEVICE acquire was answered while the DEVICE fill was held");
    char what[64];
    std::snprintf(what, sizeof what, "%d DEVICE acquires waiting", waiting);
    empty_wait_acquire(h, 60, kScopeSystem, what, [&] { h.mem->release_line(line); });
    result(h, 0, read);
    for (int k = 0; k < waiting; ++k) result(h, 8 + 2 * k, tags[size_t(k)]);
    h.drain();
  }
}

// ACQUIRE BEHIND WAITING FENCES AND A FULL REPLAY QUEUE
// A DEVICE read's fill is held, and 48 write-through writes with their Bs held take the write
// buffer and fill the replay queue. Then 16 to 20 DEVICE acquires wait for the fill, as many as
// or more than the fences the slice keeps in flight. A SYSTEM acquire then has an empty wait, and
// when the port takes it while all this is held, it must be answered within 8 cycles of its
// acceptance.
BZM_TEST(acquire_fences_queue_full) {
  acquire_bound_setup(h);
  int round = 0;
  uint64_t next_line = line_of(kWtBase) + 2000;
  for (int waiting : {16, 17, 18, 19, 20}) {
    if (h.stop()) break;
    uint64_t line = line_of(kWbBase) + 520 + uint64_t(round++);
    int read = held_device_read(h, line);
    if (read < 0) return;
    std::vector<uint64_t> held;
    std::vector<int> writes = post_held_burst(h, kQueueFillWrites, next_line, held, kScopeDie, 4, 44);
    std::vector<int> tags;
    for (int k = 0; k < waiting; ++k) tags.push_back(post(h, kOpAcquire, kScopeDevice, 0, 0, 48 + k % 12));
    wait_port_empty(h, 500);
    h.run(20);
    char what[96];
    std::snprintf(what, sizeof what, "%d DEVICE acquires waiting behind %d writes", waiting, kQueueFillWrites);
    empty_wait_acquire(h, 63, kScopeSystem, what, [&] {
      for (uint64_t w : held) h.mem->release_write_line(w);
      h.mem->release_line(line);
    });
    result(h, 0, read);
    for (int k = 0; k < kQueueFillWrites; ++k) result(h, 4 + k % 44, writes[size_t(k)]);
    for (int k = 0; k < waiting; ++k) result(h, 48 + k % 12, tags[size_t(k)]);
    h.drain();
  }
}

// ACQUIRE BEHIND QUEUED RELEASES
// Write-through writes with their Bs held take the write buffer and, with the releases that
// follow, fill the replay queue places of the port. Two to five of their requesters send two
// releases each, and each second release waits for the first. A DEVICE acquire of another
// requester then has an empty wait, and the port stage has a place for it, so it must be taken
// while all this is held and answered within 8 cycles of its acceptance.
BZM_TEST(acquire_behind_queued_releases) {
  acquire_bound_setup(h);
  uint64_t next_line = line_of(kWtBase) + 3000;
  int judged = 0, rounds = 0;
  for (int releasers = 2; releasers <= 5 && !h.stop(); ++releasers) {
    std::vector<uint64_t> held;
    int write_count = kQueueFillWrites - 2 * releasers;
    std::vector<int> writes = post_held_burst(h, write_count, next_line, held, kScopeDevice);
    std::vector<std::pair<int, int>> releases;
    for (int k = 0; k < releasers; ++k)
      for (int n = 0; n < 2; ++n) releases.push_back({k, post(h, kOpRelease, kScopeDevice, 0, 0, k)});
    wait_port_empty(h, 500);
    h.run(20);
    char what[96];
    std::snprintf(what, sizeof what, "%d requesters with two releases behind %d writes", releasers, write_count);
    ++rounds;
    judged += empty_wait_acquire(h, 60, kScopeDevice, what, [&] {
      for (uint64_t w : held) h.mem->release_write_line(w);
    });
    for (int k = 0; k < write_count; ++k) result(h, k, writes[size_t(k)]);
    for (auto& release : releases) result(h, release.first, release.second);
    h.drain();
  }
  if (judged < rounds) TB_ERROR("%d of %d acquires were taken by the port only after the holds were returned", rounds - judged, rounds);
}

// ACQUIRE WITH EVERY MSHR ENTRY BUSY
// 128 DIE reads of new lines take every MSHR entry with their fills held, and 8 more wait for an
// entry. A DEVICE acquire then has an empty wait and must be answered within 8 cycles.
BZM_TEST(acquire_entries_full) {
  prompt_setup(h);
  watch_fence_answers(h);
  std::vector<uint64_t> lines;
  std::vector<std::pair<int, int>> reads;
  uint64_t issued = h.mem->ar_count;
  for (int k = 0; k < kEntries + 8; ++k) {
    uint64_t line = line_of(kWbBase) + 1000 + uint64_t(k);
    h.model.track_line(line, false);
    h.mem->hold_line(line);
    lines.push_back(line);
    int id = k % 48;
    reads.push_back({id, post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, id)});
    if (h.outstanding(id) >= 3) h.run(1);
  }
  wait_port_empty(h, 3000);
  wait_ar(h, issued + kEntries, 3000);
  h.run(50);
  if (h.mem->reads_in_flight() != kEntries)
    TB_ERROR("%d AXI reads in flight, expected every one of the %d entries", h.mem->reads_in_flight(), kEntries);
  auto release = [&] {
    for (uint64_t line : lines) h.mem->release_line(line);
  };
  empty_wait_acquire(h, 60, kScopeDevice, "every MSHR entry held by a DIE fill", [] {});
  empty_wait_acquire(h, 61, kScopeSystem, "every MSHR entry held by a DIE fill", release);
  for (auto& read : reads) result(h, read.first, read.second);
  h.drain();
}

// ACQUIRE PAST A FOURTH RELEASE
// Requester 8 has a write-through write held at B and four releases, so the fourth waits in the
// port stage. An acquire of another requester with no fill pending passes it and must be
// answered within 8 cycles of its acceptance.
BZM_TEST(acquire_past_release_limit) {
  prompt_setup(h);
  watch_fence_answers(h);
  uint64_t line = line_of(kWtBase) + 700;
  h.model.track_line(line, false);
  h.mem->hold_write_line(line);
  transact(h, kOpWrite, kScopeDevice, line_addr(line), ~0ull, 8);
  std::vector<int> releases;
  for (int k = 0; k < 4; ++k) releases.push_back(post(h, kOpRelease, kScopeDevice, 0, 0, 8));
  h.run(30);
  for (int tag : releases)
    if (answered(h, 8, tag)) TB_ERROR("a release was answered while the write it counts was held at B");
  empty_wait_acquire(h, 60, kScopeDevice, "a fourth release waiting in the port stage", [] {});
  empty_wait_acquire(h, 61, kScopeDie, "a fourth release waiting in the port stage",
                     [&] { h.mem->release_write_line(line); });
  for (int tag : releases) result(h, 8, tag);
  h.drain();
}

namespace {

constexpr uint64_t kFirstHalf = ~0ull;

struct ForwardRound {
  int set;
  bool whole;  // both halves written, so all four sectors are dirty
  bool b_error;
};

void evict_setup(Harness& h) {
  prompt_setup(h);
  h.mem->config.latency_min = 40;
  h.mem->config.latency_max = 40;
  h.mem->config.b_latency = 1000;
}

// Sixteen lines of a set, tags 10 to 25, each written in its first half (or whole). A read of
// a seventeenth line evicts one, and a read of the first half of each of the sixteen follows
// in the next 16 cycles. R takes 40 cycles and B 1,000. Every read must return the written
// bytes without error, and a read of a line that was evicted must be answered before the B of
// that write-back, with an error or not. The reads that evict each other can wait for ways
// pinned by the fills before them, so no bound from acceptance is checked.
void forward_round(Harness& h, const ForwardRound& round) {
  uint64_t base = line_of(kWbBase) + uint64_t(round.set);
  std::vector<uint64_t> lines;
  std::vector<std::vector<uint8_t>> data;
  for (int k = 10; k <= 25 && !h.stop(); ++k) {
    uint64_t line = base + uint64_t(k) * kSets;
    h.model.track_line(line, false);
    lines.push_back(line);
    data.emplace_back(kLineBytes);
    random_chunk(h, data.back().data());
    random_chunk(h, data.back().data() + kChunkBytes);
    expect_error(transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 1, data.back().data()), false,
                 "write of the first half");
    if (round.whole)
      expect_error(transact(h, kOpWrite, kScopeDie, line_addr(line) + 64, ~0ull, 1, data.back().data() + 64),
                   false, "write of the second half");
  }
  uint64_t extra = base + 26 * kSets;
  h.model.track_line(extra, false);
  h.drain();
  if (round.b_error)
    for (uint64_t line : lines) h.mem->force_write_error(line, kRespSlvErr);

  WriteWatch watch(h);
  post(h, kOpRead, kScopeDie, line_addr(extra), 0xFFFFFFFFull, 2);
  std::vector<int> tags;
  for (size_t k = 0; k < lines.size(); ++k)
    tags.push_back(post(h, kOpRead, kScopeDie, line_addr(lines[k]), kFirstHalf, 4 + int(k)));
  for (size_t k = 0; k < lines.size() && !h.stop(); ++k) h.wait_response(4 + int(k), tags[k], nullptr, 5000);

  char what[160];
  int evicted = 0;
  uint64_t slowest = 0;
  for (size_t k = 0; k < lines.size() && !h.stop(); ++k) {
    int key = Harness::key(4 + int(k), tags[k]);
    uint64_t accepted = h.accept_cycle[key], answer = h.answer_cycle[key];
    std::snprintf(what, sizeof what, "set %d (%s dirty, B %s): read of tag %zu", round.set,
                  round.whole ? "all sectors" : "sectors 0 and 1", round.b_error ? "SLVERR" : "OKAY", k + 10);
    Response rsp = h.answers[key];
    expect_error(rsp, false, what);
    if (!rsp.error) expect_bytes(rsp, kFirstHalf, data[k].data(), what);
    slowest = std::max(slowest, answer - accepted);
    auto aw = watch.first_aw.find(lines[k]);
    if (aw == watch.first_aw.end()) continue;
    ++evicted;
    auto b = watch.first_b.find(lines[k]);
    if (b != watch.first_b.end() && b->second <= answer)
      TB_ERROR("%s answered @%llu, after the B of its line's write-back @%llu (AW @%llu)", what,
               (unsigned long long)answer, (unsigned long long)b->second, (unsigned long long)aw->second);
  }
  TB_INFO("set %d: %d of 16 lines evicted by the reads, slowest read answered %llu cycles after acceptance",
          round.set, evicted, (unsigned long long)slowest);
  if (!evicted) TB_ERROR("set %d: the read of a seventeenth line evicted none of the sixteen", round.set);
  h.drain();
  if (round.b_error) h.apb_write(kRegFwtCtrl, 1);
}

}  // namespace

// READ AFTER EVICT OF A PARTLY DIRTY LINE
// Sectors 0 and 1 of each line are dirty and sectors 2 and 3 invalid, so an eviction carries
// two sectors, which hold every byte the read asks for. Once with OKAY and once with SLVERR on
// the write-backs.
BZM_TEST(read_after_evict_partial) {
  evict_setup(h);
  forward_round(h, {70, false, false});
  forward_round(h, {71, false, true});
}

// The same with all four sectors dirty.
BZM_TEST(read_after_evict_whole) {
  evict_setup(h);
  forward_round(h, {80, true, false});
  forward_round(h, {81, true, true});
}

// READ OF A SECTOR THE EVICTION DOES NOT HOLD
// Sixteen lines of a set have sectors 0 and 1 dirty. Once a read of a seventeenth line has
// evicted one of them, a read of the second half of that line asks only for sectors the
// eviction does not carry. Its entry fetches the whole line, so it is served from the evicted
// data and reads the other sectors downstream at once. It must return memory's bytes without
// error before the B of the eviction, and the AXI model checks that its AR touches no sector
// of the eviction. A read of the first half then returns the written bytes.
BZM_TEST(read_after_evict_missing_sector) {
  evict_setup(h);
  uint64_t base = line_of(kWbBase) + 90;
  std::map<uint64_t, std::vector<uint8_t>> data;
  for (int k = 10; k <= 25 && !h.stop(); ++k) {
    uint64_t line = base + uint64_t(k) * kSets;
    h.model.track_line(line, false);
    data[line].resize(kChunkBytes);
    random_chunk(h, data[line].data());
    transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 1, data[line].data());
  }
  uint64_t extra = base + 26 * kSets;
  h.model.track_line(extra, false);
  h.drain();

  WriteWatch watch(h);
  post(h, kOpRead, kScopeDie, line_addr(extra), 0xFFFFFFFFull, 2);
  uint64_t start = h.cycle;
  while (watch.first_aw.empty() && !h.stop() && h.cycle - start < 500) h.tick();
  if (watch.first_aw.empty()) {
    TB_ERROR("the read of a seventeenth line evicted none of the sixteen within 500 cycles");
    return;
  }
  uint64_t victim = watch.first_aw.begin()->first;
  if (!data.count(victim)) {
    TB_ERROR("AXI write of line %llx, not one of the sixteen", (unsigned long long)victim);
    return;
  }
  uint8_t memory[kChunkBytes];
  memory_chunk(h, line_addr(victim) + 64, memory);
  int reads = h.mem->ar_per_line[victim];
  int tag = post(h, kOpRead, kScopeDie, line_addr(victim) + 64, ~0ull, 8);
  Response rsp = result(h, 8, tag);
  uint64_t answer = h.answer_cycle[Harness::key(8, tag)];
  if (watch.first_b.count(victim) && watch.first_b[victim] <= answer)
    TB_ERROR("read of sectors 2 and 3 answered @%llu, after the B of the eviction @%llu", (unsigned long long)answer,
             (unsigned long long)watch.first_b[victim]);
  expect_error(rsp, false, "read of the sectors the eviction does not hold");
  expect_bytes(rsp, ~0ull, memory, "read of the sectors the eviction does not hold");
  if (h.mem->ar_per_line[victim] == reads)
    TB_ERROR("sectors 2 and 3 of the evicted line were answered without a downstream read");
  Response first = transact(h, kOpRead, kScopeDie, line_addr(victim), ~0ull, 12);
  expect_error(first, false, "read of the evicted sectors");
  expect_bytes(first, ~0ull, data[victim].data(), "read of the evicted sectors");
  h.drain();
}

namespace {

// Cycles of the counter events seen at the ports, and the values the Registers section gives
// for a read whose setup phase is in cycle s: the events from the clear's access phase up to
// cycle s - 2.
class CounterEvents {
 public:
  explicit CounterEvents(Harness& h) : h_(h), r_(h.mem->r_beats), w_(h.mem->w_beats), b_(h.mem->b_errors) {
    h.tick_hook = [this](uint64_t cycle) { sample(cycle); };
    h.accept_hook = [this](const Request& req, uint64_t cycle) {
      if (req.op == kOpAcquire) acquires_.push_back({req.id, req.tag, cycle, kNever});
    };
    h.response_hook = [this](const Response& rsp, uint64_t cycle) {
      if (rsp.op != kRspAcquireAck) return;
      for (auto& acquire : acquires_)
        if (acquire.id == rsp.id && acquire.tag == rsp.tag && acquire.answer == kNever) acquire.answer = cycle;
    };
  }
  ~CounterEvents() {
    h_.tick_hook = nullptr;
    h_.accept_hook = nullptr;
    h_.response_hook = nullptr;
  }

  void clear() {
    h_.apb_write(kRegCntCtrl, 1);
    cleared_ = h_.cycle - 1;
  }
  void set_cleared(uint64_t access) { cleared_ = access; }

  std::vector<uint64_t> r_beats, w_beats, b_errors;

  uint64_t count(const std::vector<uint64_t>& events, uint64_t setup) const {
    uint64_t n = 0;
    for (uint64_t cycle : events) n += cycle >= cleared_ && cycle + 2 <= setup;
    return n;
  }
  uint64_t acquire_stall(uint64_t setup) const {
    uint64_t n = 0;
    for (const auto& acquire : acquires_) {
      uint64_t first = std::max(acquire.accept + 1, cleared_);
      uint64_t last = std::min(acquire.answer, setup - 2);
      if (last >= first) n += last - first + 1;
    }
    return n;
  }

  // Reads the counter now and compares it with `expected`.
  void check(uint32_t addr, const char* name, uint64_t expected, const char* when) {
    uint64_t setup = h_.cycle;
    uint32_t value = h_.apb_read(addr);
    ++checks;
    if (value != uint32_t(expected))
      TB_ERROR("%s read with setup @%llu (%s): %u, expected %llu (events from @%llu to @%llu)", name,
               (unsigned long long)setup, when, value, (unsigned long long)expected, (unsigned long long)cleared_,
               (unsigned long long)(setup - 2));
  }
  int checks = 0;

 private:
  struct Acquire {
    int id, tag;
    uint64_t accept, answer;
  };
  void sample(uint64_t cycle) {
    if (h_.mem->r_beats != r_) r_beats.push_back(cycle);
    if (h_.mem->w_beats != w_) w_beats.push_back(cycle);
    if (h_.mem->b_errors != b_) b_errors.push_back(cycle);
    r_ = h_.mem->r_beats;
    w_ = h_.mem->w_beats;
    b_ = h_.mem->b_errors;
  }
  Harness& h_;
  uint64_t r_, w_, b_;
  uint64_t cleared_ = 0;
  std::vector<Acquire> acquires_;
};

// Ticks until `counter` moves and returns the cycle of that event, or kNever.
uint64_t wait_event(Harness& h, const uint64_t& counter, uint64_t limit) {
  uint64_t seen = counter;
  for (uint64_t start = h.cycle; counter == seen; h.tick())
    if (h.stop() || h.cycle - start > limit) return kNever;
  return h.cycle - 1;
}

void tick_to(Harness& h, uint64_t cycle) {
  while (h.cycle < cycle && !h.stop()) h.tick();
}

}  // namespace

// CNT_WR_ERR AT THE EXACT CYCLE
// A write-through write is held at B, and its B is released with SLVERR or DECERR. Once the B
// is seen transferred in cycle t, CNT_WR_ERR is read with its setup phase in t+1, t+2 or t+3:
// the first read must not include the error and the others must. Two clears follow, with
// their access phase in the cycle of a B error and in the cycle after it, and the first must
// keep the error while the second drops it.
BZM_TEST(counter_write_error_timing) {
  fixed_memory_setup(h, 20);
  CounterEvents events(h);
  events.clear();

  uint64_t line = line_of(kWtBase) + 300;
  auto held_write = [&](int resp) {
    ++line;
    h.model.track_line(line, false);
    h.mem->force_write_error(line, resp);
    h.mem->hold_write_line(line);
    expect_error(transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 4), false, "write-through write");
    h.run(60);
    if (h.mem->writes_in_flight() != 1) TB_ERROR("%d AXI writes awaiting B, expected 1", h.mem->writes_in_flight());
  };

  for (int resp : {kRespSlvErr, kRespDecErr}) {
    for (uint64_t offset = 1; offset <= 3 && !h.stop(); ++offset) {
      held_write(resp);
      h.mem->release_write_line(line);
      uint64_t t = wait_event(h, h.mem->b_errors, 200);
      if (t == kNever) {
        TB_ERROR("no B error within 200 cycles of its release");
        return;
      }
      if (h.mem->last_b_resp != resp) TB_ERROR("B with resp %d, expected %d", h.mem->last_b_resp, resp);
      tick_to(h, t + offset);
      char when[96];
      std::snprintf(when, sizeof when, "%s B transferred @%llu, setup at t+%llu", resp == kRespSlvErr ? "SLVERR" : "DECERR",
                    (unsigned long long)t, (unsigned long long)offset);
      events.check(kRegCntWrErr, "CNT_WR_ERR", events.count(events.b_errors, h.cycle), when);
    }
  }

  // clear in the cycle of the event and the cycle after
  for (int after = 0; after <= 1 && !h.stop(); ++after) {
    held_write(kRespSlvErr);
    h.mem->release_write_line(line);
    if (after) h.tick();
    uint64_t access = h.cycle + 1;
    h.apb_write(kRegCntCtrl, 1);
    events.set_cleared(access);
    h.run(4);
    uint64_t t = events.b_errors.empty() ? 0 : events.b_errors.back();
    if (t + 2 < access || t > access + 2) {
      TB_ERROR("the B error @%llu did not come within two cycles of the clear's access phase @%llu",
               (unsigned long long)t, (unsigned long long)access);
      return;
    }
    char when[96];
    std::snprintf(when, sizeof when, "after a clear with access @%llu, B error @%llu", (unsigned long long)access,
                  (unsigned long long)t);
    events.check(kRegCntWrErr, "CNT_WR_ERR", events.count(events.b_errors, h.cycle), when);
  }
  h.drain();
  TB_INFO("%d counter reads checked", events.checks);
}

// OTHER COUNTERS AT THE EXACT CYCLE
// CNT_RD_BYTES_LO, CNT_WR_BYTES_LO and CNT_ACQ_STALL are read with their setup phase one and two
// cycles after an R beat, a W beat and an acquire's answer, and while an acquire waits on a
// held fill. Every value must be the events of the ports up to the second cycle before the
// setup phase. CNT_RD_ERR, CNT_MERGE and CNT_ALLOC have events that the ports do not time
// exactly, so they are checked against the cycles where the event cannot yet have happened and
// where it must have: a fill error after its last R beat and by its error answer, a merge and
// an allocation at T2, no earlier than the third cycle after acceptance, and an allocation
// before the AR of its entry.
BZM_TEST(counter_event_timing) {
  fixed_memory_setup(h, 30);
  CounterEvents events(h);
  events.clear();
  char when[96];
  uint64_t next_index = 400;

  // Bytes of a read (requester 5) or write (requester 6) of a fresh line of `base`, with the
  // counter of its direction read `offset` cycles after its first beat. False when no beat came.
  auto beat_bytes = [&](bool write, uint64_t base, uint64_t mask, uint64_t offset) {
    const char* beat = write ? "W" : "R";
    int id = write ? 6 : 5;
    uint64_t line = line_of(base) + next_index++;
    h.model.track_line(line, false);
    int tag = post(h, write ? kOpWrite : kOpRead, kScopeDie, line_addr(line), mask, id);
    uint64_t t = wait_event(h, write ? h.mem->w_beats : h.mem->r_beats, 500);
    if (t == kNever) {
      TB_ERROR("no %s beat within 500 cycles", beat);
      return false;
    }
    tick_to(h, t + offset);
    std::snprintf(when, sizeof when, "%s beat @%llu, setup at t+%llu", beat, (unsigned long long)t,
                  (unsigned long long)offset);
    if (write)
      events.check(kRegCntWrBytesLo, "CNT_WR_BYTES_LO", 32 * events.count(events.w_beats, h.cycle), when);
    else
      events.check(kRegCntRdBytesLo, "CNT_RD_BYTES_LO", 32 * events.count(events.r_beats, h.cycle), when);
    h.apb_read(write ? kRegCntWrBytesHi : kRegCntRdBytesHi);
    result(h, id, tag);
    return true;
  };
  for (uint64_t offset = 1; offset <= 2 && !h.stop(); ++offset) {
    for (int stream = 0; stream < 2; ++stream)
      if (!beat_bytes(false, stream ? kStreamBase : kWbBase, stream ? 0xFFull : ~0ull, offset)) return;
    if (!beat_bytes(true, kWtBase, ~0ull, offset)) return;
    h.drain();
  }

  // acquire stall
  for (uint64_t offset = 1; offset <= 2 && !h.stop(); ++offset) {
    uint64_t line = line_of(kWbBase) + next_index++;
    int read = 0, acquire = 0;
    if (!acquire_behind_held_fill(h, line, read, acquire)) return;
    for (int k = 0; k < 6; ++k) {
      std::snprintf(when, sizeof when, "acquire waiting since @%llu", (unsigned long long)h.accept_cycle[Harness::key(13, acquire)]);
      events.check(kRegCntAcqStall, "CNT_ACQ_STALL", events.acquire_stall(h.cycle), when);
      h.run(uint64_t(k & 1));
    }
    h.mem->release_line(line);
    if (!wait_answered(h, 13, acquire, 1000)) {
      TB_ERROR("acquire unanswered 1000 cycles after its fill was released");
      return;
    }
    uint64_t r = h.answer_cycle[Harness::key(13, acquire)];
    tick_to(h, r + offset);
    std::snprintf(when, sizeof when, "acquire answered @%llu, setup at r+%llu", (unsigned long long)r, (unsigned long long)offset);
    events.check(kRegCntAcqStall, "CNT_ACQ_STALL", events.acquire_stall(h.cycle), when);
    result(h, 9, read);
    h.drain();
  }

  // fill errors
  uint64_t rd_errors = 0;
  for (uint64_t offset = 1; offset <= 2 && !h.stop(); ++offset) {
    uint64_t line = line_of(kStreamBase) + next_index++;
    h.model.track_line(line, false);
    h.mem->force_read_error(line, kRespSlvErr);
    int tag = post(h, kOpRead, kScopeDie, line_addr(line), 0xFFull, 5);
    if (wait_line_ar(h, line, 500) < 0) {
      TB_ERROR("no AR for the read");
      return;
    }
    uint64_t t = wait_event(h, h.mem->r_beats, 500);
    if (t == kNever) return;
    tick_to(h, t + offset);
    std::snprintf(when, sizeof when, "last R beat with SLVERR @%llu, setup at t+%llu", (unsigned long long)t,
                  (unsigned long long)offset);
    events.check(kRegCntRdErr, "CNT_RD_ERR", rd_errors, when);
    Response rsp = result(h, 5, tag);
    expect_error(rsp, true, "read whose fill had SLVERR");
    ++rd_errors;
    uint64_t answer = h.answer_cycle[Harness::key(5, tag)];
    tick_to(h, answer + 2);
    std::snprintf(when, sizeof when, "error answer @%llu", (unsigned long long)answer);
    events.check(kRegCntRdErr, "CNT_RD_ERR", rd_errors, when);
    h.drain();
  }

  // merge and allocation
  uint64_t merges = 0, allocs[kGroups] = {};
  for (int round = 0; round < 2 && !h.stop(); ++round) {
    uint64_t line = line_of(kWbBase) + next_index++;
    h.model.track_line(line, false);
    h.mem->hold_line(line);
    int issued = h.mem->ar_per_line[line];
    int first = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 20);
    if (!wait_accepted(h, 20, first, 500)) return;
    uint64_t accepted = h.accept_cycle[Harness::key(20, first)];
    tick_to(h, accepted + 3);
    std::snprintf(when, sizeof when, "allocating read accepted @%llu", (unsigned long long)accepted);
    events.check(reg_cnt_alloc(5), "CNT_ALLOC(5)", allocs[5], when);
    for (uint64_t start = h.cycle; h.mem->ar_per_line[line] == issued && !h.stop(); h.tick())
      if (h.cycle - start > 500) {
        TB_ERROR("no AR for the allocating read");
        return;
      }
    ++allocs[5];
    tick_to(h, h.mem->last_ar_cycle + 2);
    std::snprintf(when, sizeof when, "AR of its entry @%llu", (unsigned long long)h.mem->last_ar_cycle);
    events.check(reg_cnt_alloc(5), "CNT_ALLOC(5)", allocs[5], when);

    int second = post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 33);
    if (!wait_accepted(h, 33, second, 500)) return;
    accepted = h.accept_cycle[Harness::key(33, second)];
    tick_to(h, accepted + 3);
    std::snprintf(when, sizeof when, "merging read accepted @%llu", (unsigned long long)accepted);
    events.check(kRegCntMerge, "CNT_MERGE", merges, when);
    h.run(40);
    h.mem->release_line(line);
    result(h, 20, first);
    result(h, 33, second);
    ++merges;
    uint64_t answer = std::max(h.answer_cycle[Harness::key(20, first)], h.answer_cycle[Harness::key(33, second)]);
    tick_to(h, answer + 2);
    std::snprintf(when, sizeof when, "merged read answered @%llu", (unsigned long long)answer);
    events.check(kRegCntMerge, "CNT_MERGE", merges, when);
    events.check(reg_cnt_alloc(8), "CNT_ALLOC(8)", allocs[8], "after a merge of group 8");
    h.drain();
  }
  TB_INFO("%d counter reads checked", events.checks);
}

// WRITE BEHIND A DROP INTO A POISONED LINE
// A DIE read of write-back line X fails with SLVERR, so its four sectors are poisoned. Sixteen
// write-through writes held at B take every write buffer entry, so a DROP of the first half of
// X waits in the replay queue. A write-back SYSTEM write of a third group to the second half of
// X, with a partial mask, follows 20 cycles later and waits behind the drop. Twenty cycles
// after it the Bs are released. The drop must be answered with WRITE_ACK and no error and send
// no AW. The write must be answered with an error and leave no byte anywhere. A later read of
// the second half must fail, while a read of the first half returns memory's bytes.
BZM_TEST(poisoned_write_waits_for_drop) {
  prompt_setup(h);
  constexpr uint64_t kPartialMask = 0x021150a1410fc021ull;
  uint64_t x = line_of(kWbBase) + 333;
  h.model.track_line(x, false);
  uint8_t before[kLineBytes];
  memory_line(h, x, before);
  WriteWatch watch(h);

  h.mem->force_read_error(x, kRespSlvErr);
  int reads = h.mem->ar_per_line[x];
  expect_error(transact(h, kOpRead, kScopeDie, line_addr(x), ~0ull, 0), true, "read of X whose fill has SLVERR");
  if (h.mem->ar_per_line[x] != reads + 1 || h.mem->last_ar_beats != kSectors)
    TB_ERROR("the failed fill of X did not fetch its four sectors in one read (%d beats)", h.mem->last_ar_beats);

  std::vector<uint64_t> held = fill_write_buffer(h, line_of(kWtBase) + 600);

  int drop = post(h, kOpDrop, kScopeDie, line_addr(x), ~0ull, 40);
  h.run(20);
  uint8_t data[kChunkBytes];
  random_chunk(h, data);
  int write = post(h, kOpWrite, kScopeSystem, line_addr(x) + 64, kPartialMask, 48, data);
  h.run(20);
  if (answered(h, 40, drop)) TB_ERROR("the drop was answered while every write buffer entry was busy");
  if (answered(h, 48, write)) TB_ERROR("the write was answered while the drop ahead of it waited");
  for (uint64_t line : held) h.mem->release_write_line(line);

  Response dropped = result(h, 40, drop);
  if (dropped.op != kRspWriteAck) TB_ERROR("the drop was answered with op %d, expected WRITE_ACK", dropped.op);
  expect_error(dropped, false, "drop of the poisoned first half");
  expect_error(result(h, 48, write), true, "partial write-back write into poisoned sectors");

  expect_error(transact(h, kOpRead, kScopeDie, line_addr(x) + 64, ~0ull, 52), true,
               "read of the second half after the refused write");
  Response first = transact(h, kOpRead, kScopeDie, line_addr(x), ~0ull, 56);
  expect_error(first, false, "read of the dropped first half");
  expect_bytes(first, ~0ull, before, "read of the dropped first half");
  h.drain();
  if (watch.first_aw.count(x)) TB_ERROR("AXI write of X @%llu, which holds no written byte", (unsigned long long)watch.first_aw[x]);
  uint8_t after[kLineBytes];
  memory_line(h, x, after);
  if (std::memcmp(before, after, kLineBytes)) TB_ERROR("memory of X changed");
}

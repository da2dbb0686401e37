#include <algorithm>
#include <cstdio>
#include <map>
#include <utility>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kAcquireBound = 8;  // counted cycles from acceptance to the answer, empty wait
constexpr int kFenceSlots = 16;
// A fill still counts as pending for this many cycles after its last R beat, a margin for the
// completion that follows the beat.
constexpr uint64_t kFillSettle = 8;

bool waits_for_all(int mode) { return mode == kModeConservative || mode == 3; }

const char* mode_name(int mode) {
  static const char* const names[] = {"scoped", "conservative", "no-merge", "code 3"};
  return names[mode & 3];
}

// CTRL WRITES SEEN AT THE APB PORT
class CtrlWatch {
 public:
  struct Write {
    uint64_t access;
    uint32_t data;
  };

  explicit CtrlWatch(Harness& h) : h_(h) {
    h.apb_hook = [this](const Harness::ApbAccess& access, uint64_t cycle) {
      if (access.write && access.addr == kRegCtrl) writes.push_back({cycle, access.data});
    };
  }
  ~CtrlWatch() { h_.apb_hook = nullptr; }

  std::vector<Write> writes;

 private:
  Harness& h_;
};

// Writes the merge mode with its setup phase in the current cycle. Returns the access phase
// the APB port showed for it, or kNever.
uint64_t write_mode(Harness& h, CtrlWatch& watch, int mode) {
  size_t seen = watch.writes.size();
  uint64_t setup = h.cycle;
  h.apb_write(kRegCtrl, uint32_t(mode));
  if (watch.writes.size() != seen + 1 || watch.writes.back().data != uint32_t(mode)) {
    TB_ERROR("CTRL write of mode %d set up @%llu: %zu access phases seen at the APB port, expected one",
             mode, (unsigned long long)setup, watch.writes.size() - seen);
    return kNever;
  }
  return watch.writes.back().access;
}

// Posts a read of `line` whose R beats memory holds, and waits for its AR. Returns the tag, or
// -1 after an error.
int held_read(Harness& h, uint64_t line, int scope, int id) {
  h.model.track_line(line, false);
  h.mem->hold_line(line);
  int tag = post(h, kOpRead, scope, line_addr(line), ~0ull, id);
  if (wait_line_ar(h, line, 500) < 0) {
    TB_ERROR("no AR for the held %s read of line %llx", scope_name(scope), (unsigned long long)line);
    return -1;
  }
  return tag;
}

// Returns the R beats of `line` and waits for its last one. Returns that cycle, or kNever.
uint64_t release_fill(Harness& h, uint64_t line) {
  uint64_t from = h.cycle;
  h.mem->release_line(line);
  bool seen = wait_for(
      h,
      [&] {
        return h.mem->last_rlast_cycle != kNever && h.mem->last_rlast_cycle >= from &&
               line_of(h.mem->last_rlast_addr) == line;
      },
      2000, "last R beat of a released fill");
  return seen ? h.mem->last_rlast_cycle : kNever;
}

// Offers `acquire` in cycle `offer` and writes CTRL to `mode` with its access phase planned in
// `access`. Returns the access phase seen at the APB port.
uint64_t acquire_around_write(Harness& h, CtrlWatch& watch, const Request& acquire, uint64_t offer, uint64_t access,
                              int mode) {
  // The hook runs after the edge into cycle c, so a request sent then is offered in c+1.
  h.tick_hook = [&h, acquire, offer](uint64_t) {
    if (h.cycle + 1 == offer) h.send(acquire);
  };
  while (h.cycle + 1 < access && !h.stop()) h.tick();
  uint64_t seen = write_mode(h, watch, mode);
  while (h.cycle <= offer && !h.stop()) h.tick();
  h.tick_hook = nullptr;
  return seen;
}

struct RoundResult {
  int from, to, offset;
  int mode;  // of the acceptance cycle
  uint64_t access, accepted, answer, last_beat, counted;
};

// One round of the boundary sweep: a DEVICE fill held, CTRL written from `from` to `to`, and a
// SYSTEM acquire offered `offset` cycles after the write's access phase.
RoundResult boundary_round(Harness& h, CtrlWatch& watch, int from, int to, int offset, uint64_t line) {
  RoundResult outcome{from, to, offset, from, kNever, kNever, kNever, kNever, kNever};
  char what[96];
  std::snprintf(what, sizeof what, "%s to %s, SYSTEM acquire offered in w%+d", mode_name(from), mode_name(to), offset);
  write_mode(h, watch, from);
  int read = held_read(h, line, kScopeDevice, 1);
  if (read < 0) return outcome;
  h.run(10);

  const int id = 40;
  Request acquire = make_request(kOpAcquire, kScopeSystem, 0, 0, id, h.alloc_tag(id));
  uint64_t access = h.cycle + 6, offer = access + uint64_t(int64_t(offset));
  outcome.access = acquire_around_write(h, watch, acquire, offer, access, to);
  int key = Harness::key(id, acquire.tag);
  if (outcome.access != access)
    TB_ERROR("%s: CTRL access phase seen @%llu at the APB port, planned @%llu", what,
             (unsigned long long)outcome.access, (unsigned long long)access);
  if (!h.accept_cycle.count(key)) {
    TB_ERROR("%s: acquire not accepted in the cycle it was offered (@%llu)", what, (unsigned long long)offer);
    wait_accepted(h, id, acquire.tag, 500);
  }
  outcome.accepted = h.accept_cycle.count(key) ? h.accept_cycle[key] : kNever;
  if (outcome.accepted != kNever && outcome.accepted != offer)
    TB_ERROR("%s: acquire offered @%llu accepted @%llu", what, (unsigned long long)offer,
             (unsigned long long)outcome.accepted);
  outcome.mode = outcome.accepted <= outcome.access ? from : to;

  h.run(60);
  bool answered_held = answered(h, id, acquire.tag);
  outcome.last_beat = release_fill(h, line);
  expect_error(result(h, id, acquire.tag), false, "acquire");
  result(h, 1, read);
  if (h.stop()) return outcome;
  outcome.answer = h.answer_cycle[key];
  outcome.counted = counted_delay(h, key);

  if (waits_for_all(outcome.mode)) {
    if (answered_held || outcome.answer <= outcome.last_beat)
      TB_ERROR("%s: accepted @%llu with the access phase @%llu, so in %s mode, it must wait for the DEVICE fill; "
               "answered @%llu, %llu counted cycles after acceptance, the fill's last R beat @%llu",
               what, (unsigned long long)outcome.accepted, (unsigned long long)outcome.access, mode_name(outcome.mode),
               (unsigned long long)outcome.answer, (unsigned long long)outcome.counted,
               (unsigned long long)outcome.last_beat);
  } else if (!answered_held || outcome.counted > kAcquireBound) {
    TB_ERROR("%s: accepted @%llu with the access phase @%llu, so in %s mode, its wait is empty; answered @%llu, "
             "%llu counted cycles after acceptance, bound %llu, the fill's last R beat @%llu",
             what, (unsigned long long)outcome.accepted, (unsigned long long)outcome.access, mode_name(outcome.mode),
             (unsigned long long)outcome.answer, (unsigned long long)outcome.counted,
             (unsigned long long)kAcquireBound, (unsigned long long)outcome.last_beat);
  }
  h.drain();
  return outcome;
}

}  // namespace

// ACQUIRES AROUND A MERGE-MODE WRITE
// A DEVICE fill is held while CTRL goes from scoped to conservative, and a SYSTEM acquire is
// accepted in each cycle from w-2 to w+3 of the write's access phase w, one per round on a new
// line. Accepted up to w it is scoped, has an empty wait and must be answered within 8 counted
// cycles. Accepted from w+1 it is conservative and must not be answered before the fill's last
// R beat. The change back from conservative to scoped is swept the same way.
BZM_TEST(acquire_mode_boundary) {
  acquire_bound_setup(h);
  CtrlWatch watch(h);
  std::vector<RoundResult> rounds;
  uint64_t line = line_of(kWtBase) + 3000;
  for (auto change : {std::make_pair(int(kModeScoped), int(kModeConservative)),
                      std::make_pair(int(kModeConservative), int(kModeScoped))})
    for (int offset = -2; offset <= 3 && !h.stop(); ++offset)
      rounds.push_back(boundary_round(h, watch, change.first, change.second, offset, line++));

  for (const RoundResult& r : rounds)
    TB_INFO("%s to %s, offset %+d: access phase @%llu, accepted @%llu (%s), answered @%llu after %llu counted "
            "cycles, fill's last R beat @%llu",
            mode_name(r.from), mode_name(r.to), r.offset, (unsigned long long)r.access,
            (unsigned long long)r.accepted, mode_name(r.mode), (unsigned long long)r.answer,
            (unsigned long long)r.counted, (unsigned long long)r.last_beat);
}

namespace {

// One round of acquire_mode_accepted_before, on the five lines from `first_line`.
void accepted_before_round(Harness& h, CtrlWatch& watch, int from, int to, uint64_t first_line) {
  char what[64];
  std::snprintf(what, sizeof what, "%s to %s", mode_name(from), mode_name(to));
  const uint64_t slot_fill = first_line, die_fill = first_line + 1, early_fill = first_line + 2,
                 late_fill = first_line + 3, late_die_fill = first_line + 4;
  const int id = 60;
  write_mode(h, watch, from);

  // every fence slot waits on one DEVICE fill
  std::vector<std::pair<int, int>> sent;
  sent.push_back({1, held_read(h, slot_fill, kScopeDevice, 1)});
  std::vector<std::pair<int, int>> slot_acquires;
  for (int k = 0; k < kFenceSlots; ++k)
    slot_acquires.push_back({40 + k, post(h, kOpAcquire, kScopeDevice, 0, 0, 40 + k)});
  h.run(40);
  for (auto& acquire : slot_acquires)
    if (answered(h, acquire.first, acquire.second))
      TB_ERROR("%s: DEVICE acquire of requester %d answered while its DEVICE fill was held", what, acquire.first);

  // fills counted at acceptance, then the acquire under test
  sent.push_back({2, held_read(h, die_fill, kScopeDie, 2)});
  sent.push_back({3, held_read(h, early_fill, kScopeDevice, 3)});
  int tag = post(h, kOpAcquire, kScopeDevice, 0, 0, id);
  int key = Harness::key(id, tag);
  if (!wait_accepted(h, id, tag, 100)) {
    TB_ERROR("%s: the DEVICE acquire was not accepted", what);
    return;
  }
  uint64_t accepted = h.accept_cycle[key];
  h.run(30);
  if (answered(h, id, tag)) TB_ERROR("%s: acquire answered while every fence slot was taken and its fills held", what);

  // mode write while it waits, and fills pending from then on
  uint64_t access = write_mode(h, watch, to);
  if (access == kNever || access <= accepted)
    TB_ERROR("%s: CTRL access phase @%llu is not after the acceptance @%llu", what, (unsigned long long)access,
             (unsigned long long)accepted);
  sent.push_back({4, held_read(h, late_fill, kScopeDevice, 4)});
  sent.push_back({5, held_read(h, late_die_fill, kScopeDie, 5)});

  // A slot frees once the first fill returns, and only then can the acquire be ordered.
  uint64_t slot_beat = release_fill(h, slot_fill);
  for (auto& acquire : slot_acquires)
    if (!wait_answered(h, acquire.first, acquire.second, 500))
      TB_ERROR("%s: DEVICE acquire of requester %d unanswered 500 cycles after its fill returned", what, acquire.first);
  h.run(50);
  if (answered(h, id, tag)) TB_ERROR("%s: acquire answered while a DEVICE fill it counted was held", what);
  uint64_t early_beat = release_fill(h, early_fill);
  h.run(50);
  if (answered(h, id, tag))
    TB_ERROR("%s: acquire answered before the last R beat of the DEVICE fill pending when it was ordered", what);
  uint64_t late_beat = release_fill(h, late_fill);
  h.run(200);

  // Scoped at acceptance, the DIE fills are not in its wait. Conservative, both are.
  uint64_t die_beat = kNever, late_die_beat = kNever;
  if (!waits_for_all(from)) {
    if (!answered(h, id, tag))
      TB_ERROR("%s: DEVICE acquire accepted @%llu in %s mode, before the CTRL access phase @%llu, still waits for "
               "the held DIE fills @%llu, 200 cycles after the last R beat of its last DEVICE fill @%llu",
               what, (unsigned long long)accepted, mode_name(from), (unsigned long long)access,
               (unsigned long long)h.cycle, (unsigned long long)late_beat);
    die_beat = release_fill(h, die_fill);
    late_die_beat = release_fill(h, late_die_fill);
  } else {
    if (answered(h, id, tag))
      TB_ERROR("%s: DEVICE acquire accepted @%llu in %s mode, before the CTRL access phase @%llu, answered @%llu "
               "while the DIE fills were held (last DEVICE fill's R beat @%llu)",
               what, (unsigned long long)accepted, mode_name(from), (unsigned long long)access,
               (unsigned long long)h.answer_cycle[key], (unsigned long long)late_beat);
    bool early = answered(h, id, tag);
    die_beat = release_fill(h, die_fill);
    h.run(50);
    if (!early && answered(h, id, tag))
      TB_ERROR("%s: acquire answered before the last R beat of the DIE fill allocated after the mode write", what);
    late_die_beat = release_fill(h, late_die_fill);
  }
  expect_error(result(h, id, tag), false, "acquire");
  for (auto& read : sent)
    if (read.second >= 0) result(h, read.first, read.second);
  if (h.stop()) return;
  uint64_t answer = h.answer_cycle[key];
  uint64_t last_counted = waits_for_all(from) ? late_die_beat : late_beat;
  if (answer <= last_counted)
    TB_ERROR("%s: acquire answered @%llu, not after the last R beat @%llu of the fills pending when it was ordered",
             what, (unsigned long long)answer, (unsigned long long)last_counted);
  TB_INFO("%s: acquire accepted @%llu (%s), access phase @%llu; last R beats: slot fill @%llu, DEVICE fills @%llu and "
          "@%llu, DIE fills @%llu and @%llu; answered @%llu",
          what, (unsigned long long)accepted, mode_name(from), (unsigned long long)access,
          (unsigned long long)slot_beat, (unsigned long long)early_beat, (unsigned long long)late_beat,
          (unsigned long long)die_beat, (unsigned long long)late_die_beat, (unsigned long long)answer);
  h.drain();
}

}  // namespace

// ACQUIRE ACCEPTED BEFORE A MODE WRITE AND ORDERED AFTER IT
// Sixteen DEVICE acquires take every fence slot, waiting on a held DEVICE fill. A DIE and a
// DEVICE fill are then held, and a DEVICE acquire is accepted. Its wait is not empty and no
// slot is free, so it waits to be ordered. CTRL is written while it waits, and a second DEVICE
// and a second DIE fill are held. Once the first fill returns, the acquire is ordered and must
// wait for the fills pending then, counted by the mode of its acceptance: the DEVICE fills
// only when that mode is scoped or no-merge, and the DIE fills too when it is conservative or
// code 3. Each direction of change is run, scoped and conservative, then no-merge and code 3.
BZM_TEST(acquire_mode_accepted_before) {
  acquire_bound_setup(h);
  CtrlWatch watch(h);
  uint64_t line = line_of(kWtBase) + 3200;
  const std::pair<int, int> changes[] = {{kModeScoped, kModeConservative},
                                         {kModeConservative, kModeScoped},
                                         {kModeNoMerge, 3},
                                         {3, kModeNoMerge}};
  for (const auto& change : changes) {
    if (h.stop()) break;
    accepted_before_round(h, watch, change.first, change.second, line);
    line += 8;
  }
}

namespace {

// FILLS AND ACQUIRES SEEN AT THE PORTS
// Each fill downstream is pending from the earliest cycle its entry can have been allocated,
// the acceptance of the oldest request of its line outstanding at its AR, to kFillSettle
// cycles after its last R beat. An acquire has an empty wait when no fill of its wait, by the
// mode of its acceptance cycle, can be pending in any cycle from its acceptance to the 8th
// after it. Fills served from evicted data have no AR, so the test must make no dirty lines.
class AcquireWaits {
 public:
  explicit AcquireWaits(Harness& h) : h_(h), ars_(h.mem->ar_count) {
    fence_answers.clear();
    h.accept_hook = [this](const Request& req, uint64_t cycle) { accept(req, cycle); };
    h.response_hook = [this](const Response& rsp, uint64_t cycle) { answer(rsp, cycle); };
    h.tick_hook = [this](uint64_t) { sample(); };
  }
  ~AcquireWaits() {
    h_.accept_hook = nullptr;
    h_.response_hook = nullptr;
    h_.tick_hook = nullptr;
  }

  // After the drain
  void judge(const std::vector<CtrlWatch::Write>& mode_writes);

 private:
  struct Fill {
    int scope;
    uint64_t earliest, ar, last_beat;
  };
  struct Acquire {
    int id, tag, scope, mode;
    uint64_t accepted, answer, counted;
  };

  void accept(const Request& req, uint64_t cycle) {
    int key = Harness::key(req.id, req.tag);
    if (req.op == kOpRead || req.op == kOpWrite || req.op == kOpDrop) {
      lines_[key] = {line_of(req.addr), cycle};
    } else if (req.op == kOpAcquire && req.scope != kScopeReserved) {
      open_[key] = acquires_.size();
      acquires_.push_back({req.id, req.tag, req.scope, h_.model.merge_mode, cycle, kNever, kNever});
    }
  }

  void answer(const Response& rsp, uint64_t cycle) {
    if (rsp.op == kRspAcquireAck || rsp.op == kRspReleaseAck) fence_answers.push_back(cycle);
    int key = Harness::key(rsp.id, rsp.tag);
    lines_.erase(key);
    auto open = open_.find(key);
    if (open == open_.end()) return;
    Acquire& acquire = acquires_[open->second];
    open_.erase(open);
    acquire.answer = cycle;
    auto first = std::upper_bound(fence_answers.begin(), fence_answers.end(), acquire.accepted);
    auto last = std::lower_bound(fence_answers.begin(), fence_answers.end(), cycle);
    acquire.counted = cycle - acquire.accepted - uint64_t(std::max<ptrdiff_t>(0, last - first));
  }

  void sample() {
    if (h_.mem->ar_count != ars_) {
      ars_ = h_.mem->ar_count;
      uint64_t line = line_of(h_.mem->last_ar_addr);
      uint64_t earliest = kNever;
      for (const auto& request : lines_)
        if (request.second.first == line) earliest = std::min(earliest, request.second.second);
      if (earliest == kNever) {
        ++orphans_;
        earliest = 0;
      }
      by_id_[h_.mem->last_ar_id] = fills_.size();
      fills_.push_back({h_.mem->last_ar_scope, earliest, h_.mem->last_ar_cycle, kNever});
    }
    if (h_.mem->last_rlast_cycle != kNever && h_.mem->last_rlast_cycle != rlast_) {
      rlast_ = h_.mem->last_rlast_cycle;
      auto fill = by_id_.find(h_.mem->last_rlast_id);
      if (fill != by_id_.end()) fills_[fill->second].last_beat = rlast_;
    }
  }

  bool empty_wait(const Acquire& acquire) const {
    bool all = acquire.scope == kScopeDie || waits_for_all(acquire.mode);
    uint64_t window_end = acquire.accepted + kAcquireBound;
    for (const Fill& fill : fills_) {
      if (!all && fill.scope < acquire.scope) continue;
      uint64_t pending_end = fill.last_beat == kNever ? kNever : fill.last_beat + kFillSettle;
      if (fill.earliest <= window_end && pending_end >= acquire.accepted) return false;
    }
    return true;
  }

  Harness& h_;
  uint64_t ars_;
  uint64_t rlast_ = kNever;
  int orphans_ = 0;  // ARs with no request of their line outstanding
  std::map<int, std::pair<uint64_t, uint64_t>> lines_;  // outstanding request to its line and acceptance
  std::map<int, size_t> open_;  // outstanding acquire to its record
  std::map<int, size_t> by_id_;  // ARID to the fill in flight
  std::vector<Fill> fills_;
  std::vector<Acquire> acquires_;
};

void AcquireWaits::judge(const std::vector<CtrlWatch::Write>& mode_writes) {
  if (orphans_) TB_ERROR("%d AXI reads had no request of their line outstanding", orphans_);
  int judged[4] = {}, total[4] = {}, late = 0, near_write = 0, near_judged = 0;
  uint64_t worst = 0;
  for (const Acquire& acquire : acquires_) {
    ++total[acquire.mode & 3];
    if (acquire.answer == kNever) continue;
    // acceptance from w-3 to w+3 of a mode write's access phase w
    bool near = false;
    for (const auto& write : mode_writes)
      near = near || (acquire.accepted + 3 >= write.access && acquire.accepted <= write.access + 3);
    near_write += near;
    if (!empty_wait(acquire)) continue;
    ++judged[acquire.mode & 3];
    near_judged += near;
    worst = std::max(worst, acquire.counted);
    if (acquire.counted > kAcquireBound && ++late <= 20)
      TB_ERROR("%s acquire of requester %d accepted @%llu in %s mode has an empty wait and was answered @%llu, "
               "%llu counted cycles later, bound %llu",
               scope_name(acquire.scope), acquire.id, (unsigned long long)acquire.accepted, mode_name(acquire.mode),
               (unsigned long long)acquire.answer, (unsigned long long)acquire.counted,
               (unsigned long long)kAcquireBound);
  }
  TB_INFO("acquires by mode at acceptance (scoped, conservative, no-merge, code 3): %d, %d, %d, %d; with an empty "
          "wait: %d, %d, %d, %d; worst %llu counted cycles, %d over the bound",
          total[0], total[1], total[2], total[3], judged[0], judged[1], judged[2], judged[3],
          (unsigned long long)worst, late);
  TB_INFO("%zu fills, %zu mode writes; %d acquires accepted within 3 cycles of an access phase, %d of them with an "
          "empty wait",
          fills_.size(), mode_writes.size(), near_write, near_judged);
  for (int mode = 0; mode < 4; ++mode)
    if (judged[mode] == 0)
      TB_ERROR("no acquire accepted in %s mode had an empty wait, so the bound was not checked there", mode_name(mode));
}

}  // namespace

// ACQUIRES UNDER RANDOM MERGE-MODE WRITES
// Reads, write-through writes, remote writes and acquires of every scope run on memory
// latencies drawn anew between mode writes, from 40 to 120, 100 to 400 or 300 to 800 cycles,
// at light and heavy load. Between two writes the reads take every scope, or DIE and DEVICE
// only, or stop, so that acquires meet wide fills, only narrow ones, or none. CTRL is written at
// random times with one of the four mode codes. Before most writes an acquire of a requester
// outside the traffic is offered 0 to 4 cycles ahead of the setup phase. The scoreboard checks
// every response, and every acquire with an empty wait by the mode of its acceptance cycle must
// be answered within 8 counted cycles. No line is ever dirty, so every fill has an AR.
BZM_TEST(rand_acquire_mode) {
  standard_setup(h);
  // i_rsp_ready stays high, so the bound leaves out only the cycles of other fence answers
  h.response_stall = 0.0;
  h.mem->config.b_latency = 30;
  uint64_t r_base = h.mem->r_beats, w_base = h.mem->w_beats;
  Pool pool;
  add_lines(h, pool, kWtBase, 16, 8, false, 0);
  add_lines(h, pool, kStreamBase, 8, 4, false, 8);
  add_lines(h, pool, kUcBase, 4, 4, false, 12);
  add_lines(h, pool, kWtBase, 8, 4, true, 16);
  add_lines(h, pool, kStreamBase, 4, 4, true, 20);
  TrafficMix mix;
  mix.read = 55;
  mix.write = 15;
  mix.acquire = 22;
  mix.release = 8;
  mix.requesters = 16;
  RandomTraffic traffic(h, pool, mix);
  enum Phase { kWide, kNarrow, kNoReads };
  Phase phase = kWide;
  h.generator = [&](Request& req) {
    if (!traffic.next(req)) return false;
    if (req.op != kOpRead || req.scope == kScopeReserved || phase == kWide) return true;
    if (phase == kNoReads) return false;
    req.scope = h.rng.range(kScopeDie, kScopeDevice);
    return true;
  };
  CtrlWatch watch(h);
  AcquireWaits waits(h);

  struct Latency {
    int min, max;
  };
  const Latency latencies[] = {{40, 120}, {100, 400}, {300, 800}};
  const double idles[] = {0.1, 0.5, 0.9};
  const char* const phases[] = {"reads of every scope", "DIE and DEVICE reads", "no reads"};
  int mode = kModeScoped;
  int boundary_id = 56;
  h.generate = true;
  for (int step = 0; step < 80 && !h.stop(); ++step) {
    const Latency& latency = latencies[h.rng.range(0, 2)];
    h.mem->config.latency_min = latency.min;
    h.mem->config.latency_max = latency.max;
    h.request_idle = idles[h.rng.range(0, 2)];
    phase = Phase(h.rng.range(0, 2));
    int gap = h.rng.range(50, 1200);
    for (int i = 0; i < gap && !h.stop(); ++i) {
      if (h.rng.chance(0.01)) remote_write(h, pool);
      h.tick();
    }

    int boundary_tag = -1, id = 56 + (boundary_id % 8);
    if (h.rng.chance(0.6) && !h.acquire_open(id) && (boundary_tag = h.alloc_tag(id)) >= 0) {
      ++boundary_id;
      h.send(make_request(kOpAcquire, h.rng.range(0, 2), 0, 0, id, boundary_tag));
      h.run(uint64_t(h.rng.range(0, 4)));
    }
    int next = (mode + h.rng.range(1, 3)) % 4;
    uint64_t access = write_mode(h, watch, next);
    char boundary[80] = "";
    if (boundary_tag >= 0 && wait_accepted(h, id, boundary_tag, 100)) {
      uint64_t accepted = h.accept_cycle[Harness::key(id, boundary_tag)];
      std::snprintf(boundary, sizeof boundary, ", acquire of requester %d accepted @%llu (w%+lld)", id,
                    (unsigned long long)accepted, (long long)(accepted - access));
    }
    TB_INFO("step %d: %s, latency %d to %d, idle %.1f; CTRL %s to %s, access phase w @%llu%s", step, phases[phase],
            latency.min, latency.max, h.request_idle, mode_name(mode), mode_name(next), (unsigned long long)access,
            boundary);
    mode = next;
  }
  phase = kWide;
  h.run(2000);
  h.drain();
  waits.judge(watch.writes);
  if (!h.stop()) check_counters(h, r_base, w_base);
}

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kLeaveBase = 0x000000600000ull;  // region 6, starts write-back
constexpr uint64_t kAcquireBound = 8;  // cycles from acceptance to the answer, empty wait

bool clean_busy(Harness& h) { return (h.apb_read(kRegCtrl) & kCtrlCleanBusy) != 0; }

// Answers taken at once and requests back to back
void busy_setup(Harness& h, int default_policy = kPolicyWb) {
  standard_setup(h, kModeScoped, default_policy);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
}

struct Sent {
  int id;
  int tag;
};

// Posts a DIE write of `line` whose B memory holds, and records the line and the request.
void held_write(Harness& h, uint64_t line, int id, std::vector<uint64_t>& held, std::vector<Sent>& sent) {
  held.push_back(line);
  sent.push_back({id, post_held_write(h, line, kScopeDie, id)});
}

// Free requester for an acquire among ids 56 to 63.
int acquire_id(Harness& h, int& next) {
  for (int tries = 0; tries < 8; ++tries) {
    int id = 56 + (next++ % 8);
    if (!h.acquire_open(id)) return id;
  }
  return -1;
}

// Checks each acquire that was accepted against the bound.
void check_acquires(Harness& h, const std::vector<Sent>& acquires, const char* what, uint64_t& worst) {
  for (auto& acquire : acquires) {
    int key = Harness::key(acquire.id, acquire.tag);
    auto accepted = h.accept_cycle.find(key);
    if (accepted == h.accept_cycle.end()) continue;
    if (!answered(h, acquire.id, acquire.tag)) {
      TB_ERROR("%s: acquire of requester %d accepted @%llu still unanswered @%llu", what, acquire.id,
               (unsigned long long)accepted->second, (unsigned long long)h.cycle);
      continue;
    }
    uint64_t delay = h.answer_cycle[key] - accepted->second;
    worst = std::max(worst, delay);
    if (delay > kAcquireBound)
      TB_ERROR("%s: acquire of requester %d answered %llu cycles after acceptance @%llu, bound %llu", what,
               acquire.id, (unsigned long long)delay, (unsigned long long)accepted->second,
               (unsigned long long)kAcquireBound);
  }
}

// Checks the acquires while the Bs are held and returns how many the port took.
int judge_while_held(Harness& h, const std::vector<Sent>& acquires, const char* what, uint64_t& worst) {
  check_acquires(h, acquires, what, worst);
  int accepted = 0;
  for (auto& acquire : acquires) accepted += int(h.accept_cycle.count(Harness::key(acquire.id, acquire.tag)));
  TB_INFO("%s: %d of %zu acquires accepted before the Bs were released", what, accepted, acquires.size());
  return accepted;
}

// Returns the held Bs, waits for every write and acquire, and checks the acquires again.
void judge_after_release(Harness& h, const std::vector<uint64_t>& held, const std::vector<Sent>& writes,
                         const std::vector<Sent>& acquires, const char* what, uint64_t& worst) {
  for (uint64_t line : held) h.mem->release_write_line(line);
  for (auto& write : writes) h.wait_response(write.id, write.tag);
  for (auto& acquire : acquires) h.wait_response(acquire.id, acquire.tag);
  check_acquires(h, acquires, what, worst);
}

// The rounds must have had at least one acquire taken while the Bs were held.
void sum_up_rounds(int held_accepts, uint64_t worst, const char* what) {
  if (held_accepts == 0) TB_ERROR("no acquire was accepted while the Bs were held");
  TB_INFO("%s answered at most %llu cycles after acceptance", what, (unsigned long long)worst);
}

// Dirty lines in sets 40 to 43 of region 6 at tag `tag`, and then the region leaves write-back,
// so a clean walk starts.
void start_walk(Harness& h, int tag) {
  h.program_region(6, kLeaveBase, kLeaveBase + kRegionSpan - 1, kPolicyWb);
  uint8_t data[kChunkBytes];
  for (int set = 40; set <= 43; ++set) {
    uint64_t line = line_of(kLeaveBase) + uint64_t(set) + uint64_t(tag) * kSets;
    h.model.track_line(line, false);
    random_chunk(h, data);
    transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 4 * (set % 16), data);
  }
  h.drain();

  h.program_region(6, kLeaveBase, kLeaveBase + kRegionSpan - 1, kPolicyWt);
}

}  // namespace

// ACQUIRE BEHIND A REPLAY QUEUE FULL OF WRITES
// DEFAULT_POLICY is write-through from reset, so no clean walk runs. Memory holds back every
// B, so 16 whole-chunk writes to different lines take the 16 write buffer entries and the
// writes behind them wait in the replay queue for an entry, up to the places the queue gives
// them. Rounds of 44 to 50 such writes fill the queue to below, at and past those places,
// and each is followed by a DEVICE, a SYSTEM and a DIE acquire, 20 cycles apart. The port
// takes an acquire only once the writes ahead of it have left the port stage, and no fill is
// pending, so every acquire must be answered within 8 cycles of its acceptance, whether it is
// accepted while the Bs are held or after they are released.
BZM_TEST(fence_room_write_queue) {
  busy_setup(h, kPolicyWt);
  uint64_t worst = 0;
  int next_acquire = 0;
  int held_accepts = 0;
  int round = 0;
  for (int writes = 44; writes <= 50 && !h.stop(); ++writes, ++round) {
    std::vector<uint64_t> held;
    std::vector<Sent> sent;
    for (int k = 0; k < writes; ++k)
      held_write(h, line_of(kWtBase) + 512 + uint64_t(round) * 64 + uint64_t(k), k, held, sent);
    std::vector<Sent> acquires;
    for (int scope : {kScopeDevice, kScopeSystem, kScopeDie}) {
      int id = acquire_id(h, next_acquire);
      if (id < 0) {
        TB_ERROR("%d writes: no requester free for an acquire", writes);
        break;
      }
      acquires.push_back({id, post(h, kOpAcquire, scope, 0, 0, id)});
      h.run(20);
    }
    h.run(200);
    char what[64];
    std::snprintf(what, sizeof what, "%d writes held for their Bs", writes);
    held_accepts += judge_while_held(h, acquires, what, worst);

    std::snprintf(what, sizeof what, "%d writes, after the Bs", writes);
    judge_after_release(h, held, sent, acquires, what, worst);
    h.drain();
  }
  sum_up_rounds(held_accepts, worst, "acquires behind a replay queue full of writes");
}

// ACQUIRE DURING A CLEAN WALK SHORT OF WRITE BUFFER ENTRIES
// Region 6 holds dirty lines in sets 40 to 43 and then leaves write-back, so a clean walk
// starts. Write-through writes with their Bs held follow at once and take every write buffer
// entry before the walk reaches set 40, so its write-backs wait for one, and the rest of the
// writes fill the replay queue. Acquires follow the writes, 80 to 150 cycles apart, before
// and while the walk waits. Rounds of 44 to 51 writes fill the queue to below, at and past
// the places it gives writes, and every acquire accepted must be answered within 8 cycles of
// its acceptance, whether the Bs are still held or not.
BZM_TEST(fence_room_clean_walk) {
  busy_setup(h);
  uint64_t worst = 0;
  int next_acquire = 0;
  int held_accepts = 0;
  for (int round = 0; round < 8 && !h.stop(); ++round) {
    start_walk(h, round % 4);
    int writes = 44 + round;
    std::vector<uint64_t> held;
    std::vector<Sent> sent;
    std::vector<Sent> acquires;
    for (int k = 0; k < writes; ++k)
      held_write(h, line_of(kWtBase) + 2048 + uint64_t(round) * 64 + uint64_t(k), k, held, sent);
    h.run(80);
    for (int k = 0; k < 6; ++k) {
      int id = acquire_id(h, next_acquire);
      if (id >= 0) acquires.push_back({id, post(h, kOpAcquire, h.rng.range(0, 2), 0, 0, id)});
      h.run(uint64_t(h.rng.range(80, 150)));
    }
    bool walking = clean_busy(h);
    char what[64];
    std::snprintf(what, sizeof what, "round %d, %d writes held for their Bs", round, writes);
    held_accepts += judge_while_held(h, acquires, what, worst);

    std::snprintf(what, sizeof what, "round %d, after the Bs", round);
    judge_after_release(h, held, sent, acquires, what, worst);
    if (!wait_walk_end(h, 40000))
      TB_ERROR("round %d: CLEAN_BUSY still set 40000 cycles after the Bs were released", round);
    if (!walking) TB_ERROR("round %d: the walk had ended while the Bs were held", round);
    h.drain();
  }
  sum_up_rounds(held_accepts, worst, "acquires during a clean walk short of write buffer entries");
}

namespace {

// Cycles from the acceptance of (id, tag) to its answer, or kNever.
uint64_t answer_delay(Harness& h, const Sent& request) {
  int key = Harness::key(request.id, request.tag);
  if (!answered(h, request.id, request.tag) || !h.accept_cycle.count(key)) return kNever;
  return h.answer_cycle[key] - h.accept_cycle[key];
}

void wait_answered(Harness& h, const Sent& request, uint64_t limit) {
  uint64_t start = h.cycle;
  while (!answered(h, request.id, request.tag) && h.cycle - start < limit && !h.stop()) h.tick();
}

// No read went to memory at DEVICE or SYSTEM scope, so a DEVICE acquire has an empty wait.
bool wide_fill_seen(Harness& h) {
  for (auto& read : h.mem->ar_per_line_scope)
    if (read.first.second != kScopeDie && read.second != 0) return true;
  return false;
}

// Returns the held Bs 200 cycles after the acquire was sent, and checks the acquire, whose wait
// is empty, against the bound. With `die_fill` a DIE fill is pending, and only a wider one would
// make the wait not empty. Every message begins with `where`. Returns whether the port took the
// acquire while the Bs were held, and sets `delay` once it is answered.
bool release_and_judge(Harness& h, const Sent& acquire, const std::vector<uint64_t>& held, const std::string& where,
                       uint64_t& delay, bool die_fill = false) {
  const char* at = where.c_str();
  h.run(200);
  bool accepted_held = h.accept_cycle.count(Harness::key(acquire.id, acquire.tag)) != 0;
  for (uint64_t line : held) h.mem->release_write_line(line);
  wait_answered(h, acquire, 20000);
  if (die_fill) {
    if (wide_fill_seen(h)) TB_ERROR("%sa fill at DEVICE scope or wider was issued", at);
  } else if (h.mem->ar_count != 0) {
    TB_ERROR("%sa read went to memory, so the wait may not be empty", at);
  }
  delay = answer_delay(h, acquire);
  if (delay == kNever) {
    TB_ERROR("%sacquire with an empty wait unanswered", at);
    return accepted_held;
  }
  TB_INFO("%sacquire accepted %s the Bs were released, answered %llu cycles later", at,
          accepted_held ? "before" : "after", (unsigned long long)delay);
  if (delay > kAcquireBound)
    TB_ERROR("%sacquire with an empty wait answered %llu cycles after acceptance, bound %llu", at,
             (unsigned long long)delay, (unsigned long long)kAcquireBound);
  return accepted_held;
}

}  // namespace

// ACQUIRE BEHIND FENCES SENT BACK TO THE REPLAY QUEUE
// Every region is write-through and memory holds back every B, so no request allocates an
// MSHR entry and every acquire has an empty wait. Writes take the 16 write buffer entries
// and fill the replay queue up to the places it gives writes. Releases follow that T2 sends
// back, on WAKE_RELEASE in the first round (requesters 0 and 1 each have a release in a
// slot) and on WAKE_FENCE in the second (releases of 16 requesters hold every slot). The
// third round is the first with a single release after the writes, so that the port stage
// has a place for the acquire while the Bs are held. A DEVICE acquire follows the releases.
// It must be answered within 8 cycles of its acceptance, whether the port takes it while the
// Bs are held or only after they are released.
BZM_TEST(fence_room_sent_back) {
  busy_setup(h, kPolicyWt);
  int next_acquire = 0;
  uint64_t worst = 0;
  int held_accepts = 0;
  for (int round = 0; round < 3 && !h.stop(); ++round) {
    std::vector<uint64_t> held;
    std::vector<Sent> sent;
    auto write = [&](int id, int k) {
      held_write(h, line_of(kWtBase) + 1024 + uint64_t(round) * 64 + uint64_t(k), id, held, sent);
    };
    auto release = [&](int id) { sent.push_back({id, post(h, kOpRelease, kScopeDevice, 0, 0, id)}); };
    if (round != 1) {
      write(0, 0);
      write(1, 1);
      release(0);
      release(1);
      for (int k = 2; k < kQueueFillWrites; ++k) write(k % 40, k);
      h.run(200);
      if (round == 0) {
        for (int id : {0, 0, 1, 1}) release(id);
      } else {
        release(0);
      }
    } else {
      for (int id = 0; id < 16; ++id) {
        write(id, id);
        release(id);
      }
      for (int k = 16; k < kQueueFillWrites; ++k) write(k % 20, k);
      h.run(200);
      for (int id = 16; id < 20; ++id) release(id);
    }
    int id = acquire_id(h, next_acquire);
    if (id < 0) {
      TB_ERROR("round %d: no requester free for an acquire", round);
      break;
    }
    Sent acquire{id, post(h, kOpAcquire, kScopeDevice, 0, 0, id)};
    uint64_t delay = kNever;
    held_accepts += int(release_and_judge(h, acquire, held, "round " + std::to_string(round) + ": ", delay));
    if (delay != kNever) worst = std::max(worst, delay);
    for (auto& request : sent) h.wait_response(request.id, request.tag);
    h.drain();
  }
  sum_up_rounds(held_accepts, worst, "acquires behind sent-back fences");
}

// RELEASES SENT BACK DURING A CLEAN WALK
// Region 6 holds dirty lines in sets 40 to 43 and then leaves write-back, so a clean walk
// starts. Write-through writes of requesters 0 to 15 with their Bs held take every write
// buffer entry, so the walk waits for one at set 40 and S0 takes only acquires and releases.
// Every set before it holds clean lines and takes 16 visits of at most four cycles, so the
// walk is there before the releases, 3,500 cycles on. Three releases of each of those
// requesters follow. The first of each takes a fence slot
// and T2 sends the other two back on WAKE_RELEASE, more than the replay queue holds. A DEVICE
// acquire follows, with an empty wait, and must be answered within 8 cycles of its
// acceptance, whether the port takes it while the Bs are held or after.
BZM_TEST(fence_room_walk_releases) {
  busy_setup(h);
  start_walk(h, 0);
  std::vector<uint64_t> held;
  std::vector<Sent> sent;
  for (int id = 0; id < 16; ++id) held_write(h, line_of(kWtBase) + 5120 + uint64_t(id), id, held, sent);
  h.run(3500);
  for (int repeat = 0; repeat < 3; ++repeat)
    for (int id = 0; id < 16; ++id) sent.push_back({id, post(h, kOpRelease, kScopeDevice, 0, 0, id)});
  h.run(300);
  if (!clean_busy(h)) TB_ERROR("the walk had ended before the acquire was sent");
  Sent acquire{60, post(h, kOpAcquire, kScopeDevice, 0, 0, 60)};
  uint64_t delay = kNever;
  release_and_judge(h, acquire, held, "", delay);
  for (auto& request : sent) h.wait_response(request.id, request.tag);
  if (!wait_walk_end(h, 40000)) TB_ERROR("CLEAN_BUSY still set 40000 cycles after the Bs were released");
  h.drain();
}

// ACQUIRE WHILE A MISS WAITS IN T2 FOR AN MSHR ENTRY
// DIE reads with a fixed 400-cycle latency take all 128 MSHR entries. The next read finds
// none while the read behind it is a miss of the same kind and no request waits in the
// queue for an entry, so it may hold T2 for up to 8 cycles. A DEVICE acquire follows 1 to
// 12 reads after the 128th, so that it is accepted while the hold is on in some rounds. No
// fill is at DEVICE scope or wider, so its wait is empty, and it must be answered within 8
// cycles of its acceptance.
BZM_TEST(fence_room_entry_hold) {
  busy_setup(h);
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 400;
  h.mem->config.ar_ready = 1.0;
  int next_acquire = 0;
  uint64_t worst = 0;
  for (int extra = 1; extra <= 12 && !h.stop(); ++extra) {
    std::vector<Sent> sent;
    for (int k = 0; k < 128 + extra; ++k) {
      uint64_t line = line_of(kWbBase) + uint64_t(extra) * 160 + uint64_t(k);
      h.model.track_line(line, false);
      sent.push_back({k % 56, post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, k % 56)});
    }
    int id = acquire_id(h, next_acquire);
    Sent acquire{id, post(h, kOpAcquire, kScopeDevice, 0, 0, id)};
    wait_answered(h, acquire, 200);
    if (wide_fill_seen(h)) TB_ERROR("%d extra reads: a fill at DEVICE scope or wider was issued", extra);
    uint64_t delay = answer_delay(h, acquire);
    if (delay == kNever) {
      TB_ERROR("%d extra reads: acquire with an empty wait unanswered 200 cycles after it was sent", extra);
    } else {
      TB_INFO("%d extra reads: acquire answered %llu cycles after acceptance", extra, (unsigned long long)delay);
      if (delay > kAcquireBound)
        TB_ERROR("%d extra reads: acquire with an empty wait answered %llu cycles after acceptance, bound %llu",
                 extra, (unsigned long long)delay, (unsigned long long)kAcquireBound);
      worst = std::max(worst, delay);
    }
    for (auto& request : sent) h.wait_response(request.id, request.tag);
    h.drain();
  }
  TB_INFO("acquires behind a miss short of an MSHR entry answered at most %llu cycles after acceptance",
          (unsigned long long)worst);
}

// ACQUIRES BESIDE OTHER FENCE ACKNOWLEDGMENTS
// The bound leaves out the cycles in which i_rsp_ready is low and those in which another
// ACQUIRE_ACK or RELEASE_ACK is taken. In the first part a DIE read of a held line allocates
// an entry, 16 DIE acquires each take a fence slot and wait on its fill, and four DEVICE
// acquires, whose waits are empty, follow 0 to 15 cycles before the line is released, so
// that they are ordered while the 16 slots are answered. In the second part the releases of
// 16 requesters hold every slot with their Bs held, the response port stalls, five releases
// with nothing to wait for fill the port's output register and the acknowledgment queue, and
// a DEVICE acquire is accepted during the stall. Every acquire must be answered within 8 counted cycles of acceptance.
BZM_TEST(fence_room_ack_order) {
  busy_setup(h);
  h.mem->config.ar_ready = 1.0;
  std::vector<uint64_t> fence_answers;
  std::vector<uint64_t> stalled;
  h.response_hook = [&](const Response& rsp, uint64_t cycle) {
    if (rsp.op == kRspAcquireAck || rsp.op == kRspReleaseAck) fence_answers.push_back(cycle);
  };
  auto counted = [&](const Sent& request) {
    uint64_t delay = answer_delay(h, request);
    if (delay == kNever) return kNever;
    uint64_t accept = h.accept_cycle[Harness::key(request.id, request.tag)];
    uint64_t answer = accept + delay;
    for (uint64_t cycle : fence_answers)
      if (cycle > accept && cycle < answer) --delay;
    for (uint64_t cycle : stalled)
      if (cycle > accept && cycle <= answer) --delay;
    return delay;
  };
  auto check = [&](const Sent& request, const char* what, int step, uint64_t& worst) {
    uint64_t delay = counted(request);
    if (delay == kNever) {
      TB_ERROR("%s %d: acquire of requester %d with an empty wait unanswered", what, step, request.id);
      return;
    }
    TB_INFO("%s %d: acquire of requester %d answered %llu cycles after acceptance, %llu counted", what, step,
            request.id, (unsigned long long)answer_delay(h, request), (unsigned long long)delay);
    if (delay > kAcquireBound)
      TB_ERROR("%s %d: acquire of requester %d answered %llu counted cycles after acceptance, bound %llu", what,
               step, request.id, (unsigned long long)delay, (unsigned long long)kAcquireBound);
    worst = std::max(worst, delay);
  };
  uint64_t worst = 0;
  uint64_t raw_worst = 0;

  for (int lead = 0; lead < 16 && !h.stop(); ++lead) {
    uint64_t line = line_of(kWbBase) + 4096 + uint64_t(lead);
    h.model.track_line(line, false);
    h.mem->hold_line(line);
    uint64_t reads = h.mem->ar_count;
    Sent read{0, post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 0)};
    wait_ar(h, reads + 1);
    std::vector<Sent> waiting;
    for (int id = 40; id < 56; ++id) waiting.push_back({id, post(h, kOpAcquire, kScopeDie, 0, 0, id)});
    h.run(60);
    for (auto& acquire : waiting)
      if (answered(h, acquire.id, acquire.tag))
        TB_ERROR("lead %d: DIE acquire of requester %d answered before the fill", lead, acquire.id);
    std::vector<Sent> acquires;
    for (int id = 56; id < 60; ++id) acquires.push_back({id, post(h, kOpAcquire, kScopeDevice, 0, 0, id)});
    h.run(uint64_t(lead));
    h.mem->release_line(line);
    for (auto& acquire : acquires) wait_answered(h, acquire, 200);
    if (wide_fill_seen(h)) TB_ERROR("lead %d: a fill at DEVICE scope or wider was issued", lead);
    for (auto& acquire : acquires) {
      check(acquire, "lead", lead, worst);
      if (answer_delay(h, acquire) != kNever) raw_worst = std::max(raw_worst, answer_delay(h, acquire));
    }
    h.wait_response(read.id, read.tag);
    for (auto& acquire : waiting) h.wait_response(acquire.id, acquire.tag);
    h.drain();
  }

  for (int round = 0; round < 4 && !h.stop(); ++round) {
    std::vector<uint64_t> held;
    std::vector<Sent> sent;
    for (int id = 0; id < 16; ++id)
      held_write(h, line_of(kWtBase) + 3072 + uint64_t(round) * 16 + uint64_t(id), id, held, sent);
    for (int id = 0; id < 16; ++id) sent.push_back({id, post(h, kOpRelease, kScopeDevice, 0, 0, id)});
    h.run(100);
    uint64_t stall_end = h.cycle + 60;
    h.response_stall = 1.0;
    for (int id = 16; id < 21; ++id) sent.push_back({id, post(h, kOpRelease, kScopeDevice, 0, 0, id)});
    h.run(uint64_t(10 + 4 * round));
    Sent acquire{60, post(h, kOpAcquire, kScopeDevice, 0, 0, 60)};
    while (h.cycle < stall_end && !h.stop()) h.tick();
    for (uint64_t cycle = stall_end - 59; cycle <= stall_end; ++cycle) stalled.push_back(cycle);
    h.response_stall = 0.0;
    wait_answered(h, acquire, 200);
    if (h.mem->ar_count != 0 && wide_fill_seen(h)) TB_ERROR("round %d: a fill at DEVICE scope or wider was issued", round);
    check(acquire, "stall round", round, worst);
    for (uint64_t line : held) h.mem->release_write_line(line);
    wait_answered(h, acquire, 20000);
    for (auto& request : sent) h.wait_response(request.id, request.tag);
    h.drain();
  }
  TB_INFO("acquires beside other fence acknowledgments answered at most %llu counted cycles after acceptance "
          "(%llu in all in the first part)",
          (unsigned long long)worst, (unsigned long long)raw_worst);
}

// ACQUIRE BEHIND ACQUIRES SENT BACK FOR A SLOT
// A DIE read of a held line keeps an entry unfilled. The releases of requesters 0 to 15
// hold every fence slot with their Bs held, writes fill the replay queue up to the places
// it gives them, and three DIE acquires, whose waits hold the entry, find no slot and are
// sent back into the three places kept for acquires. A DEVICE acquire follows. Its wait is
// empty, but it finds no place until a slot frees, and it must still be answered within 8
// cycles of its acceptance.
BZM_TEST(fence_room_acquires_sent_back) {
  busy_setup(h);
  h.mem->config.ar_ready = 1.0;
  std::vector<uint64_t> held;
  std::vector<Sent> sent;
  uint64_t line = line_of(kWbBase) + 6144;
  h.model.track_line(line, false);
  h.mem->hold_line(line);
  sent.push_back({0, post(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 0)});
  wait_ar(h, 1);
  auto write = [&](int id, int k) { held_write(h, line_of(kWtBase) + 4096 + uint64_t(k), id, held, sent); };
  for (int id = 0; id < 16; ++id) {
    write(id, id);
    sent.push_back({id, post(h, kOpRelease, kScopeDevice, 0, 0, id)});
  }
  for (int k = 16; k < kQueueFillWrites; ++k) write(k % 16, k);
  h.run(200);
  for (int id = 56; id < 59; ++id) sent.push_back({id, post(h, kOpAcquire, kScopeDie, 0, 0, id)});
  h.run(100);
  Sent acquire{60, post(h, kOpAcquire, kScopeDevice, 0, 0, 60)};
  uint64_t delay = kNever;
  release_and_judge(h, acquire, held, "", delay, true);
  h.mem->release_line(line);
  for (auto& request : sent) h.wait_response(request.id, request.tag);
  h.drain();
}

#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kOpenBase = 0x000001000000ull;  // in no region, so DEFAULT_POLICY applies
constexpr uint64_t kAcquireBound = 8;  // counted cycles from acceptance to the answer, empty wait
constexpr int kMemoryCycles = 400;  // AR to first R beat, last W beat to B
constexpr int kHeldFillCycles = 3000;
constexpr int kFenceSlots = 16;
constexpr int kQueuedWrites = kQueueFillWrites - kWriteBuffers;

// REQUESTERS OF THE DIRECTED ROUNDS
constexpr int kReader = 1;
constexpr int kFirstSlotAcquirer = 2;  // 2 to 17
constexpr int kFirstWriter = 18;
constexpr int kWriters = 36;  // 18 to 53
constexpr int kSentBackIds[] = {61, 62, 63, 57, 56, 55};
constexpr int kEmptyWaitIds[] = {60, 59, 58};

struct Sent {
  int id;
  int tag;
  int key() const { return Harness::key(id, tag); }
};

Sent send_acquire(Harness& h, int scope, int id) { return {id, post(h, kOpAcquire, scope, 0, 0, id)}; }

// Scoped mode, write-through by default before the first write, memory answering in `cycles`
void open_setup(Harness& h, int cycles) {
  acquire_bound_setup(h, cycles);
  h.apb_write(kRegCtrl, uint32_t(kModeScoped) | uint32_t(kPolicyWt) << 4);
}

// The hooks of a round point into its locals.
struct HookGuard {
  Harness& h;
  ~HookGuard() {
    h.tick_hook = nullptr;
    h.accept_hook = nullptr;
  }
};

// ONE ROUND OF THE SENT-BACK CASE
struct Round {
  int fill_scope = kScopeDevice;  // also the scope of the acquires that wait for the fill
  int sent_back = 3;
  int gap = 9;  // idle port cycles before the first empty-wait acquire
  std::vector<int> empty_scopes{kScopeSystem};
  int fill_cycles = kMemoryCycles;  // AR to first R beat of the fill
  bool hold_writes = false;  // Bs held until the test returns them
};

struct Judged {
  int scope;
  uint64_t counted;  // kNever when unanswered
  bool reached;  // accepted while the fill was pending
};

// A read of a new line, 16 acquires that wait for its fill, 48 full-mask writes to new lines,
// `sent_back` more acquires that wait for the fill and find every fence slot taken, and after
// `gap` idle cycles the empty-wait acquires back to back. Each empty-wait acquire is wider than
// the fill and no other read is sent, so its wait is empty whenever it is ordered.
std::vector<Judged> run_round(Harness& h, const Round& round, uint64_t& next_line, const std::string& what,
                              bool verbose) {
  const char* at = what.c_str();
  HookGuard guard{h};
  uint64_t reads = h.mem->ar_count;
  uint64_t fill_line = next_line++;
  h.model.track_line(fill_line, false);

  // A fill slower than the memory latency is held, and let go so that its first beat is
  // driven `fill_cycles` after its AR.
  bool fill_held = round.fill_cycles != h.mem->config.fixed_cycles;
  if (fill_held) h.mem->hold_line(fill_line);
  h.tick_hook = [&](uint64_t ended) {
    if (fill_held && h.mem->ar_count > reads && ended + 2 >= h.mem->last_ar_cycle + uint64_t(round.fill_cycles)) {
      h.mem->release_line(fill_line);
      fill_held = false;
    }
  };
  std::set<uint64_t> accepts;
  h.accept_hook = [&](const Request&, uint64_t cycle) { accepts.insert(cycle); };

  // stimulus
  Sent read{kReader, post(h, kOpRead, round.fill_scope, line_addr(fill_line), ~0ull, kReader)};
  std::vector<Sent> waiting;
  for (int k = 0; k < kFenceSlots; ++k) waiting.push_back(send_acquire(h, round.fill_scope, kFirstSlotAcquirer + k));
  std::vector<Sent> writes;
  std::vector<uint64_t> held;
  for (int k = 0; k < kQueueFillWrites; ++k) {
    uint64_t line = next_line++;
    int id = kFirstWriter + k % kWriters;
    if (round.hold_writes) {
      held.push_back(line);
      writes.push_back({id, post_held_write(h, line, kScopeDie, id)});
    } else {
      h.model.track_line(line, false);
      writes.push_back({id, post(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, id)});
    }
  }
  for (int k = 0; k < round.sent_back; ++k) waiting.push_back(send_acquire(h, round.fill_scope, kSentBackIds[k]));

  // With a gap the acquires are posted once the request before them is taken, so that the
  // port is idle for exactly `gap` cycles.
  Sent before = round.sent_back ? waiting.back() : writes.back();
  if (round.gap > 0) {
    if (!wait_accepted(h, before.id, before.tag, 2000))
      TB_ERROR("%sthe request before the empty-wait acquires was not accepted within 2000 cycles", at);
    h.run(uint64_t(round.gap - 1));
  }
  uint64_t posted = h.cycle;
  std::vector<Sent> empty;
  for (size_t k = 0; k < round.empty_scopes.size(); ++k)
    empty.push_back(send_acquire(h, round.empty_scopes[k], kEmptyWaitIds[k]));

  // answers
  uint64_t limit = uint64_t(round.fill_cycles) + 2000;
  for (auto& acquire : empty) wait_answered(h, acquire.id, acquire.tag, limit);
  wait_answered(h, read.id, read.tag, limit);
  for (uint64_t line : held) h.mem->release_write_line(line);
  h.wait_response(read.id, read.tag, nullptr, 20000);
  for (auto* group : {&waiting, &writes, &empty})
    for (auto& request : *group) h.wait_response(request.id, request.tag, nullptr, 20000);
  if (fill_held) h.mem->release_line(fill_line);
  h.drain();

  std::vector<Judged> judged;
  if (h.stop()) return judged;

  // the fill
  uint64_t fill_done = h.mem->last_rlast_cycle;
  if (h.mem->ar_count != reads + 1 || line_of(h.mem->last_ar_addr) != fill_line ||
      line_of(h.mem->last_rlast_addr) != fill_line) {
    TB_ERROR("%s%llu AXI reads, expected the fill of line %llx alone, so the waits are not as built", at,
             (unsigned long long)(h.mem->ar_count - reads), (unsigned long long)fill_line);
    return judged;
  }
  if (h.mem->last_ar_scope != round.fill_scope)
    TB_ERROR("%sthe fill was issued at %s scope, expected %s", at, scope_name(h.mem->last_ar_scope),
             scope_name(round.fill_scope));

  // Acquires accepted before the AR wait for the fill only when the read is ordered ahead of
  // them. That is shown at the port by two acceptances in a row after the read: the first
  // request is still in the stage, so the read has left it.
  uint64_t read_accept = h.accept_cycle[read.key()];
  uint64_t read_gone = kNever;
  for (uint64_t cycle : accepts)
    if (cycle > read_accept && accepts.count(cycle + 1)) {
      read_gone = cycle;
      break;
    }
  uint64_t first_answer = kNever, last_answer = 0;
  for (auto& acquire : waiting) {
    uint64_t accepted = h.accept_cycle[acquire.key()], answer = h.answer_cycle[acquire.key()];
    first_answer = std::min(first_answer, answer);
    last_answer = std::max(last_answer, answer);
    if (accepted < read_gone)
      TB_ERROR("%sthe ports do not show the %s acquire of requester %d (accepted @%llu) ordered behind the read", at,
               scope_name(round.fill_scope), acquire.id, (unsigned long long)accepted);
    else if (answer <= fill_done)
      TB_ERROR("%s%s acquire of requester %d answered @%llu, before the last R beat of the fill it waits for @%llu", at,
               scope_name(round.fill_scope), acquire.id, (unsigned long long)answer, (unsigned long long)fill_done);
  }

  // empty-wait acquires, each offered in the cycle after the request before it is taken
  uint64_t offered = std::max(h.accept_cycle[before.key()], posted) + 1;
  for (size_t k = 0; k < empty.size(); ++k) {
    int scope = round.empty_scopes[k];
    int key = empty[k].key();
    if (!answered(h, empty[k].id, empty[k].tag)) {
      judged.push_back({scope, kNever, false});
      continue;
    }
    uint64_t accepted = h.accept_cycle[key], delay = h.answer_cycle[key] - accepted, counted = counted_delay(h, key);
    judged.push_back({scope, counted, accepted < fill_done});
    int queued = 0;
    for (auto& write : writes) queued += h.answer_cycle[write.key()] > accepted;
    if (scope <= round.fill_scope)
      TB_ERROR("%sa %s acquire waits for the %s fill, so it cannot be judged", at, scope_name(scope),
               scope_name(round.fill_scope));
    if (accepted >= fill_done)
      TB_ERROR("%sthe port took the %s acquire offered @%llu only @%llu, after the fill had ended @%llu, so the bound "
               "was not checked with the fill pending",
               at, scope_name(scope), (unsigned long long)offered, (unsigned long long)accepted,
               (unsigned long long)fill_done);
    else if (queued < kQueuedWrites)
      TB_ERROR("%sonly %d writes waited when the %s acquire was accepted, %d expected in the replay queue", at, queued,
               scope_name(scope), kQueuedWrites);
    if (verbose)
      TB_INFO("%sread accepted @%llu, fill AR @%llu, last R beat @%llu; %s acquire offered @%llu, accepted @%llu with "
              "%d writes waiting, answered %llu cycles later, %llu counted; %zu waiting acquires answered @%llu to @%llu",
              at, (unsigned long long)read_accept, (unsigned long long)h.mem->last_ar_cycle,
              (unsigned long long)fill_done, scope_name(scope), (unsigned long long)offered,
              (unsigned long long)accepted, queued, (unsigned long long)delay, (unsigned long long)counted,
              waiting.size(), (unsigned long long)first_answer, (unsigned long long)last_answer);
    if (counted > kAcquireBound)
      TB_ERROR("%s%s acquire with an empty wait answered %llu counted cycles after its acceptance @%llu (%llu in all), "
               "bound %llu",
               at, scope_name(scope), (unsigned long long)counted, (unsigned long long)accepted,
               (unsigned long long)delay, (unsigned long long)kAcquireBound);
    offered = accepted + 1;
  }
  return judged;
}

}  // namespace

// SYSTEM ACQUIRE BEHIND ACQUIRES SENT BACK FOR A SLOT
// The default policy is write-through, and memory answers every R 400 cycles after its AR and
// every B 400 cycles after the last W beat. A DEVICE read of a new line is followed, one
// request per cycle, by 16 DEVICE acquires that take every fence slot waiting for its fill, 48
// full-mask writes to new lines (16 in the write buffer, 32 in the replay queue) and three more
// DEVICE acquires, which T2 sends back to wait. A SYSTEM acquire is accepted ten cycles after
// the third. Only a DEVICE fill is pending, so its wait is empty.
BZM_TEST(acquire_wait_sent_back) {
  open_setup(h, kMemoryCycles);
  uint64_t next_line = line_of(kOpenBase);
  run_round(h, Round(), next_line, "", true);
}

// The same with every B held until the SYSTEM acquire and the read are answered, and the R
// of the DEVICE fill 3,000 cycles after its AR.
BZM_TEST(acquire_wait_sent_back_held) {
  open_setup(h, kMemoryCycles);
  uint64_t next_line = line_of(kOpenBase);
  Round round;
  round.fill_cycles = kHeldFillCycles;
  round.hold_writes = true;
  run_round(h, round, next_line, "", true);
}

// The same as acquire_wait_sent_back without the three acquires sent back.
BZM_TEST(acquire_wait_no_sent_back) {
  open_setup(h, kMemoryCycles);
  uint64_t next_line = line_of(kOpenBase);
  Round round;
  round.sent_back = 0;
  run_round(h, round, next_line, "", true);
}

namespace {

// SENT-BACK ACQUIRES, GAPS AND SCOPE PAIRS
// The round of acquire_wait_sent_back with first to last acquires sent back and 0 to 12 idle
// cycles before the empty-wait acquires, which come two or three back to back. With a DIE fill
// the waiting acquires are DIE and the empty-wait ones DEVICE and SYSTEM in turn. With a DEVICE
// fill the waiting acquires are DEVICE and the empty-wait ones SYSTEM. A round whose
// empty-wait acquire the port takes only after the fill has ended is marked with a star.
void sweep_sent_back(Harness& h, int first, int last) {
  open_setup(h, kMemoryCycles);
  uint64_t next_line = line_of(kOpenBase);
  int acquires = 0, late = 0, unreached = 0;
  uint64_t worst = 0;
  for (int fill_scope : {kScopeDie, kScopeDevice}) {
    for (int count : {2, 3}) {
      std::vector<int> scopes;
      for (int k = 0; k < count; ++k)
        scopes.push_back(fill_scope == kScopeDie && k % 2 == 0 ? kScopeDevice : kScopeSystem);
      for (int sent_back = first; sent_back <= last && !h.stop(); ++sent_back) {
        std::string row;
        for (int gap = 0; gap <= 12 && !h.stop(); ++gap) {
          char what[96];
          std::snprintf(what, sizeof what, "%s fill, %d empty-wait acquires, %d sent back, gap %d: ",
                        scope_name(fill_scope), count, sent_back, gap);
          Round round;
          round.fill_scope = fill_scope;
          round.sent_back = sent_back;
          round.gap = gap;
          round.empty_scopes = scopes;
          uint64_t round_worst = 0;
          bool reached = true;
          for (const Judged& result : run_round(h, round, next_line, what, false)) {
            ++acquires;
            late += result.counted > kAcquireBound;
            unreached += !result.reached;
            reached = reached && result.reached;
            round_worst = std::max(round_worst, result.counted);
          }
          worst = std::max(worst, round_worst);
          row += round_worst == kNever ? " -" : " " + std::to_string(round_worst);
          if (!reached) row += "*";
        }
        TB_INFO("%s fill, %d empty-wait acquires, %d sent back: worst counted cycles for gaps 0 to 12:%s",
                scope_name(fill_scope), count, sent_back, row.c_str());
      }
    }
  }
  TB_INFO("%d of %d empty-wait acquires answered after more than %llu counted cycles, worst %llu; %d taken by the "
          "port only after the fill had ended",
          late, acquires, (unsigned long long)kAcquireBound, (unsigned long long)worst, unreached);
}

}  // namespace

// With 1 to 4 acquires sent back, three wait in the replay queue and at most one in the port
// stage, so every empty-wait acquire is accepted while the fill is pending.
BZM_TEST(acquire_wait_sweep) { sweep_sent_back(h, 1, 4); }

// With 5 or 6 acquires sent back, two wait in the port stage for a place, so the port stage is
// full when the empty-wait acquires are offered.
BZM_TEST(acquire_wait_port_full) { sweep_sent_back(h, 5, 6); }

namespace {

// PORT LEDGER OF THE RANDOM TEST
// Reads and acquires as the ports show them. An entry can only be made by a read, and it has
// filled before the read is answered, so a fill can be pending only between a read's
// acceptance and its answer. The entry takes the read's scope or the line's, which is at most
// the widest scope the line was read at (its `reach`).
class Ledger {
 public:
  struct Read {
    uint64_t accept;
    uint64_t answer;
    int reach;
  };
  struct Acquire {
    int id;
    int scope;
    uint64_t accept;
    uint64_t answer;
    uint64_t counted;
    int writes_waiting;
    int fences_open;
  };

  explicit Ledger(Harness& h) : h_(h) {
    watch_fence_answers(h);
    auto fence_hook = h.response_hook;
    h.accept_hook = [this](const Request& req, uint64_t cycle) { accept(req, cycle); };
    h.response_hook = [this, fence_hook](const Response& rsp, uint64_t cycle) {
      fence_hook(rsp, cycle);
      answer(rsp, cycle);
    };
  }
  ~Ledger() {
    h_.accept_hook = nullptr;
    h_.response_hook = nullptr;
  }

  std::vector<Read> reads;
  std::vector<Acquire> acquires;
  int writes_open = 0;  // accepted and not answered, so not yet in the write buffer
  int fences_open = 0;
  bool release_open[kRequesters] = {};

 private:
  void accept(const Request& req, uint64_t cycle) {
    int key = Harness::key(req.id, req.tag);
    switch (req.op) {
      case kOpRead: {
        int& widest = widest_[line_of(req.addr)];
        widest = std::max(widest, req.scope);
        open_reads_[key] = reads.size();
        reads.push_back({cycle, kNever, widest});
        break;
      }
      case kOpWrite: ++writes_open; break;
      case kOpAcquire:
        open_acquires_[key] = acquires.size();
        acquires.push_back({req.id, req.scope, cycle, kNever, kNever, writes_open, fences_open});
        ++fences_open;
        break;
      case kOpRelease:
        release_open[req.id] = true;
        ++fences_open;
        break;
      default: break;
    }
  }

  void answer(const Response& rsp, uint64_t cycle) {
    int key = Harness::key(rsp.id, rsp.tag);
    switch (rsp.op) {
      case kRspReadData: {
        auto it = open_reads_.find(key);
        if (it == open_reads_.end()) break;
        reads[it->second].answer = cycle;
        open_reads_.erase(it);
        break;
      }
      case kRspWriteAck: --writes_open; break;
      case kRspAcquireAck: {
        --fences_open;
        auto it = open_acquires_.find(key);
        if (it == open_acquires_.end()) break;
        acquires[it->second].answer = cycle;
        acquires[it->second].counted = counted_delay(h_, key);
        open_acquires_.erase(it);
        break;
      }
      case kRspReleaseAck:
        release_open[rsp.id] = false;
        --fences_open;
        break;
      default: break;
    }
  }

  Harness& h_;
  std::map<int, size_t> open_reads_;
  std::map<int, size_t> open_acquires_;
  std::map<uint64_t, int> widest_;
};

// Last cycle in which an answer to an acquire accepted in `accept` meets the bound.
uint64_t bound_end(uint64_t accept) {
  uint64_t end = accept + kAcquireBound;
  for (;;) {
    auto first = std::upper_bound(fence_answers.begin(), fence_answers.end(), accept);
    auto last = std::upper_bound(fence_answers.begin(), fence_answers.end(), end);
    uint64_t next = accept + kAcquireBound + uint64_t(last - first);
    if (next == end) return end;
    end = next;
  }
}

// An acquire is judged when no read whose fill it could wait for is open from the cycle
// before its acceptance to the cycle after its bound ends, so its wait is empty whenever
// within its bound it is ordered.
bool empty_wait(const Ledger& ledger, const Ledger::Acquire& acquire) {
  uint64_t from = acquire.accept - 1, to = bound_end(acquire.accept) + 1;
  for (const auto& read : ledger.reads) {
    if (acquire.scope != kScopeDie && read.reach < acquire.scope) continue;
    if (read.accept <= to && (read.answer == kNever || read.answer >= from)) return false;
  }
  return true;
}

// Free requester among 40 to 63 for an acquire, or -1.
int free_acquirer(Harness& h) {
  int start = h.rng.range(0, 23);
  for (int k = 0; k < 24; ++k) {
    int id = 40 + (start + k) % 24;
    if (!h.acquire_open(id)) return id;
  }
  return -1;
}

}  // namespace

// ACQUIRES OF EVERY SCOPE UNDER FULL QUEUES
// Write-through writes to new lines with every B held keep the write buffer full and about 29
// writes in the replay queue, and memory returns the oldest held B one time in 50 cycles.
// Phases of 2,500 to 5,000 cycles pick the widest read scope: none, DIE or DEVICE. A phase
// with reads keeps up to three reads of new lines at its scope whose fills memory holds for
// 800 to 2,500 cycles, reads of a pool of lines kept for its scope, and acquires at its scope
// or narrower, which wait for the held fills, up to a cap on open fences of 14 to 21. A phase
// without reads keeps the fence slots busy with releases of the writers instead. Acquires of
// every scope come at random throughout. The ledger decides from the ports which acquires have
// an empty wait, and each of those must be answered within 8 counted cycles. i_rsp_ready stays
// high, and every answer is checked by the reference model.
BZM_TEST(acquire_wait_random) {
  standard_setup(h, kModeScoped, kPolicyWt);
  h.response_stall = 0.0;
  Ledger ledger(h);
  constexpr uint64_t kTrafficCycles = 40000;
  constexpr int kWaitingWrites = 29;

  uint64_t next_line = line_of(kOpenBase);
  std::vector<uint64_t> pools[2];  // short reads at DIE and at DEVICE scope
  for (auto& pool : pools)
    for (int k = 0; k < 32; ++k) {
      pool.push_back(next_line);
      h.model.track_line(next_line++, false);
    }
  std::deque<uint64_t> held_writes;
  std::vector<std::pair<uint64_t, uint64_t>> held_fills;  // line and the cycle it is let go
  int phase = -1;
  uint64_t phase_end = 0;
  int open_fences = 0;  // cap on open fences in the phase
  int writer = 0;
  int phases[3] = {};
  int offer_key = -1;  // the acquire at the port, offered in `offer_cycle`
  uint64_t offer_cycle = 0, port_wait = 0;
  auto offer_acquire = [&](int scope, int id) {
    offer_key = send_acquire(h, scope, id).key();
    offer_cycle = h.cycle + 1;
  };

  uint64_t end = h.cycle + kTrafficCycles;
  while (h.cycle < end && !h.stop()) {
    if (h.cycle >= phase_end) {
      phase = h.rng.range(-1, kScopeDevice);
      phase_end = h.cycle + uint64_t(h.rng.range(2500, 5000));
      open_fences = h.rng.range(kFenceSlots - 2, kFenceSlots + 5);
      ++phases[phase + 1];
    }

    // held fills and Bs
    for (auto it = held_fills.begin(); it != held_fills.end();) {
      if (it->second > h.cycle) {
        ++it;
        continue;
      }
      h.mem->release_line(it->first);
      it = held_fills.erase(it);
    }
    if (!held_writes.empty() && h.rng.chance(1.0 / 50)) {
      h.mem->release_write_line(held_writes.front());
      held_writes.pop_front();
    }

    // at most one new request, once the port has taken the last
    if (h.queued() == 0) {
      int roll = h.rng.range(0, 99);
      if (roll < 30 && ledger.writes_open < kWaitingWrites) {
        held_writes.push_back(next_line);
        post_held_write(h, next_line++, h.rng.range(0, kScopeSystem), writer);
        writer = (writer + 1) % 32;
      } else if (roll < 33 && phase >= 0 && held_fills.size() < 3) {
        h.model.track_line(next_line, false);
        h.mem->hold_line(next_line);
        post(h, kOpRead, phase, line_addr(next_line), ~0ull, 32 + h.rng.range(0, 7));
        held_fills.push_back({next_line++, h.cycle + uint64_t(h.rng.range(800, 2500))});
      } else if (roll < 38 && phase >= 0) {
        int scope = h.rng.range(0, phase);
        uint64_t line = h.rng.pick(pools[scope]);
        post(h, kOpRead, scope, line_addr(line) + uint64_t(h.rng.range(0, 1)) * kChunkBytes,
             h.rng.chance(0.5) ? ~0ull : 0xFFFFFFFFull, 32 + h.rng.range(0, 7));
      } else if (roll < 50 && ledger.fences_open < open_fences) {
        int id = phase >= 0 ? free_acquirer(h) : h.rng.range(0, 31);
        if (phase >= 0 && id >= 0)
          offer_acquire(h.rng.range(0, phase), id);
        else if (phase < 0 && !ledger.release_open[id] && h.outstanding(id) < 3)
          post(h, kOpRelease, h.rng.range(0, kScopeSystem), 0, 0, id);
      } else if (roll >= 94) {
        int id = free_acquirer(h);
        if (id >= 0) offer_acquire(h.rng.range(0, kScopeSystem), id);
      }
    }
    h.tick();
    if (offer_key >= 0 && h.accept_cycle.count(offer_key)) {
      port_wait = std::max(port_wait, h.accept_cycle[offer_key] - offer_cycle);
      offer_key = -1;
    }
  }

  for (auto& fill : held_fills) h.mem->release_line(fill.first);
  for (uint64_t line : held_writes) h.mem->release_write_line(line);
  h.drain(60000);
  if (h.stop()) return;

  // JUDGEMENT
  int total[3] = {}, judged[3] = {}, late[3] = {};
  uint64_t worst[3] = {};
  int pressed = 0;  // judged with the fence slots and the replay queue full
  int crowded = 0;  // and with as many fences open as slots and kept queue places
  for (const auto& acquire : ledger.acquires) {
    ++total[acquire.scope];
    if (!empty_wait(ledger, acquire)) continue;
    ++judged[acquire.scope];
    bool full = acquire.fences_open >= kFenceSlots && acquire.writes_waiting >= kWaitingWrites - 1;
    pressed += full;
    crowded += full && acquire.fences_open >= kFenceSlots + 3;
    worst[acquire.scope] = std::max(worst[acquire.scope], acquire.counted);
    if (acquire.counted <= kAcquireBound) continue;
    ++late[acquire.scope];
    TB_ERROR("%s acquire of requester %d accepted @%llu with %d fences open and %d writes waiting, and no fill it "
             "could wait for pending, answered %llu counted cycles after its acceptance (%llu in all), bound %llu",
             scope_name(acquire.scope), acquire.id, (unsigned long long)acquire.accept, acquire.fences_open,
             acquire.writes_waiting, (unsigned long long)acquire.counted,
             (unsigned long long)(acquire.answer - acquire.accept), (unsigned long long)kAcquireBound);
  }
  TB_INFO("phases without reads, with DIE and with DEVICE reads: %d, %d, %d; %zu reads; acquires waited up to %llu "
          "cycles at the request port",
          phases[0], phases[1], phases[2], ledger.reads.size(), (unsigned long long)port_wait);
  for (int scope = kScopeDie; scope <= kScopeSystem; ++scope) {
    TB_INFO("%s acquires: %d, %d with an empty wait, %d of them late, worst %llu counted cycles", scope_name(scope),
            total[scope], judged[scope], late[scope], (unsigned long long)worst[scope]);
    if (judged[scope] < 10)
      TB_ERROR("only %d %s acquires had an empty wait that the ports show, so the bound is hardly checked", judged[scope],
               scope_name(scope));
  }
  TB_INFO("%d empty-wait acquires accepted with at least %d fences open and %d writes waiting, %d of them with at "
          "least %d fences open",
          pressed, kFenceSlots, kWaitingWrites - 1, crowded, kFenceSlots + 3);
  if (pressed < 10) TB_ERROR("only %d empty-wait acquires met full fence slots and a full replay queue", pressed);
  if (crowded < 10) TB_ERROR("only %d empty-wait acquires met full fence slots with three more fences open", crowded);
}

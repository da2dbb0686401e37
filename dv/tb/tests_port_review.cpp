#include <algorithm>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kLeaveBase = 0x000000600000ull;  // region 6, starts write-back
constexpr uint64_t kAcquireBound = 8;  // cycles from acceptance to the answer, empty wait
constexpr int kEpochsPerVisit = 128;  // wide acquires per scrubber visit

bool clean_busy(Harness& h) { return (h.apb_read(kRegCtrl) & kCtrlCleanBusy) != 0; }

uint64_t answer_delay(Harness& h, int id, int tag) {
  return h.answer_cycle[Harness::key(id, tag)] - h.accept_cycle[Harness::key(id, tag)];
}

// Acquires whose answers are checked against the bound once they are all in.
class AcquireLog {
 public:
  AcquireLog(Harness& h, int first_id) : h_(h), next_id_(first_id) {}

  // Returns the requester and tag of the acquire.
  std::pair<int, int> send(int scope) {
    int id, tag;
    for (;;) {
      id = next_id_;
      next_id_ = (next_id_ + 1) % kRequesters;
      if (!h_.acquire_open(id) && (tag = h_.alloc_tag(id)) >= 0) break;
      if (h_.stop()) return {0, 0};
      h_.tick();
    }
    h_.send(make_request(kOpAcquire, scope, 0, 0, id, tag));
    sent_.push_back({id, tag});
    return sent_.back();
  }

  // Waits until the port has taken every acquire sent; false after `limit` cycles.
  bool wait_sent(uint64_t limit = 2000) {
    uint64_t start = h_.cycle;
    while (h_.queued() > 0 && !h_.stop())
      if (h_.cycle - start >= limit) return false;
      else h_.tick();
    return true;
  }

  // Every acquire answered within the bound; returns the slowest answer.
  uint64_t check(const char* what) {
    uint64_t worst = 0;
    int late = 0;
    for (auto& sent : sent_) {
      h_.wait_response(sent.first, sent.second);
      if (h_.stop()) break;
      uint64_t delay = answer_delay(h_, sent.first, sent.second);
      worst = std::max(worst, delay);
      if (delay > kAcquireBound && late++ < 4)
        TB_ERROR("%s: acquire of requester %d answered %llu cycles after acceptance @%llu, bound %llu", what,
                 sent.first, (unsigned long long)delay,
                 (unsigned long long)h_.accept_cycle[Harness::key(sent.first, sent.second)],
                 (unsigned long long)kAcquireBound);
    }
    if (late) TB_INFO("%s: %d of %zu acquires late", what, late, sent_.size());
    sent_.clear();
    return worst;
  }

 private:
  Harness& h_;
  int next_id_;
  std::vector<std::pair<int, int>> sent_;
};

}  // namespace

// ACQUIRE DURING THE WRITE BUFFER WAIT
// A dirty line of region 6 is in set 0 and every write buffer entry is held by a write-through
// write whose B memory holds back. Region 6 then leaves write-back, so the walk's first visit
// finds no free entry and S0 takes no request but fences. A read hit offered then waits at
// the head of the port stage. An acquire of each scope offered behind it must pass it and be
// answered within 8 cycles of its acceptance, and the read must still be unanswered while the
// Bs are held. Once they are released, the walk completes and the read is answered.
BZM_TEST(port_acquire_in_visit_hold) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  h.program_region(6, kLeaveBase, kLeaveBase + kRegionSpan - 1, kPolicyWb);
  uint64_t dirty_line = line_of(kLeaveBase);
  h.model.track_line(dirty_line, false);
  uint8_t data[kChunkBytes];
  random_chunk(h, data);
  transact(h, kOpWrite, kScopeDie, line_addr(dirty_line), ~0ull, 0, data);
  uint64_t hit_line = line_of(kWbBase) + 40;
  h.model.track_line(hit_line, false);
  uint8_t hit_data[kChunkBytes];
  random_chunk(h, hit_data);
  transact(h, kOpWrite, kScopeDie, line_addr(hit_line), ~0ull, 8, hit_data);

  std::vector<uint64_t> held;
  for (int k = 0; k < 16; ++k) {
    uint64_t line = line_of(kWtBase) + 1 + uint64_t(k);
    h.model.track_line(line, false);
    h.mem->hold_write_line(line);
    held.push_back(line);
    random_chunk(h, data);
    transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 4 * k + 1, data);
  }
  h.run(50);

  h.program_region(6, kLeaveBase, kLeaveBase + kRegionSpan - 1, kPolicyWt);
  h.run(200);
  if (!clean_busy(h)) TB_ERROR("CLEAN_BUSY clear with the walk's write-back short of a write buffer entry");

  int read_tag = post(h, kOpRead, kScopeDie, line_addr(hit_line), ~0ull, 9);
  h.run(20);
  AcquireLog acquires(h, 20);
  std::vector<std::pair<int, int>> fences;
  for (int scope : {kScopeDie, kScopeDevice, kScopeSystem}) {
    fences.push_back(acquires.send(scope));
    if (!acquires.wait_sent(100)) TB_ERROR("acquire of scope %d not accepted within 100 cycles", scope);
    h.run(20);
  }
  h.run(100);
  for (auto& fence : fences) {
    auto accepted = h.accept_cycle.find(Harness::key(fence.first, fence.second));
    if (accepted == h.accept_cycle.end())
      TB_ERROR("acquire of requester %d not accepted while the Bs were held", fence.first);
    else if (!answered(h, fence.first, fence.second))
      TB_ERROR("acquire of requester %d unanswered %llu cycles after acceptance, with the Bs still held",
               fence.first, (unsigned long long)(h.cycle - accepted->second));
  }
  if (answered(h, 9, read_tag)) TB_ERROR("read answered while the walk held S0 for a write buffer entry");

  for (uint64_t line : held) h.mem->release_write_line(line);
  uint64_t worst = acquires.check("acquire during the write buffer wait");
  TB_INFO("acquires during the write buffer wait answered at most %llu cycles after acceptance",
          (unsigned long long)worst);
  Response read = result(h, 9, read_tag);
  expect_bytes(read, ~0ull, hit_data, "read held behind the write buffer wait");
  if (!wait_walk_end(h, 40000)) TB_ERROR("CLEAN_BUSY still set 40000 cycles after the Bs were released");
  h.drain();
}

// ACQUIRE BEHIND A SCRUBBER VISIT AND A CLEAN VISIT
// A walk is restarted in every round, so it visits sets throughout. In each round DEVICE
// acquires bring the acquire epoch to one short of a multiple of 128, then the acquire that
// makes a scrubber visit due is followed, after 0 to 7 idle cycles, by a DIE acquire. The
// offsets sweep the second acquire across the scrubber visit and the clean visits around it.
// No fill is pending, so every acquire of the run must be answered within 8 cycles of its
// acceptance.
BZM_TEST(port_acquire_scrub_and_clean_visit) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  h.program_region(6, kLeaveBase, kLeaveBase + kRegionSpan - 1, kPolicyWb);
  uint64_t line = line_of(kLeaveBase) + 3;
  h.model.track_line(line, false);
  uint8_t data[kChunkBytes];
  random_chunk(h, data);
  transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 0, data);

  AcquireLog acquires(h, 20);
  uint64_t epoch = 0;
  uint64_t worst = 0;
  int walking = 0;
  const int rounds = 48;
  for (int round = 0; round < rounds && !h.stop(); ++round) {
    h.program_region(6, kLeaveBase, kLeaveBase + kRegionSpan - 1, kPolicyWb);
    h.run(uint64_t(h.rng.range(10, 40)));
    while (epoch % kEpochsPerVisit != kEpochsPerVisit - 1) {
      acquires.send(h.rng.chance(0.5) ? kScopeDevice : kScopeSystem);
      ++epoch;
    }
    bool taken = acquires.wait_sent();
    h.run(uint64_t(h.rng.range(8, 12)) + uint64_t(round / 8));
    acquires.send(kScopeDevice);
    ++epoch;
    taken = taken && acquires.wait_sent();
    h.run(uint64_t(round % 8));
    acquires.send(kScopeDie);
    taken = taken && acquires.wait_sent();
    if (!taken) TB_ERROR("round %d: acquires not accepted within 2000 cycles", round);
    worst = std::max(worst, acquires.check("acquire during a walk with a scrubber visit due"));
    walking += clean_busy(h);
  }
  TB_INFO("%d of %d rounds read CLEAN_BUSY set after their acquires; slowest acquire answered %llu cycles "
          "after acceptance",
          walking, rounds, (unsigned long long)worst);
  if (walking < rounds / 2) TB_ERROR("the walk ran past only %d of %d rounds", walking, rounds);
  h.drain();
}

// APB SETUP PHASE IN RESET
// The setup phase of an access is driven in the last reset cycles and its access phase from
// cycle 0 until PREADY. PREADY must be low in cycle 0 and high in cycle 1, without PSLVERR. A
// read returns zero and a write has no effect, which the reads after the reset check.
BZM_TEST(apb_setup_in_reset) {
  standard_setup(h);
  struct Case {
    bool write;
    uint32_t addr;
    uint32_t data;
    int setup_cycles;
    const char* what;
  };
  const Case cases[] = {
      {false, kRegId, 0, 1, "ID read with one setup cycle in reset"},
      {false, kRegFairPeriod, 0, 4, "FAIR_PERIOD read with four setup cycles in reset"},
      {true, kRegIrqEnable, 0xF, 2, "IRQ_ENABLE write"},
      {true, kRegCtrl, 0x31, 3, "CTRL write"},
      {true, region_reg(5, kRegRegionCtrl), 0x11, 1, "REGION_CTRL write"},
  };
  for (const Case& access : cases) {
    if (h.stop()) break;
    h.apb_in_reset.valid = true;
    h.apb_in_reset.write = access.write;
    h.apb_in_reset.addr = access.addr;
    h.apb_in_reset.data = access.data;
    h.apb_in_reset.setup_cycles = access.setup_cycles;
    h.reset_slice(4 + access.setup_cycles);
    if (h.apb_in_reset.wait_cycles != 1)
      TB_ERROR("%s: PREADY rose %d cycles into the access phase held from reset, expected 1", access.what,
               h.apb_in_reset.wait_cycles);
    if (h.apb_in_reset.slverr) TB_ERROR("%s: PSLVERR set", access.what);
    if (!access.write && h.apb_in_reset.rdata != 0)
      TB_ERROR("%s: PRDATA %08x, expected zero", access.what, h.apb_in_reset.rdata);
    if (access.write) {
      uint32_t value = h.apb_read(access.addr);
      if (value != 0) TB_ERROR("%s: register reads %08x after reset, expected its reset value 0", access.what, value);
    }
  }
  standard_setup(h);
  h.model.track_line(line_of(kWbBase) + 5, false);
  transact(h, kOpRead, kScopeDie, line_addr(line_of(kWbBase) + 5), ~0ull, 2);
  h.drain();
}

#include <cinttypes>

#include "amo_steps.h"
#include "amo_tests.h"
#include "bzm_amo_regs.h"

namespace {

// One producer hands data to consumers through a flag: plain writes of the data, then an EXCH
// of the flag with release semantics; consumers poll the flag with acquire semantics and then
// read the data, which must be the producer's.
void message_passing(AmoHarness& h, int policy, int scope, int rounds) {
  setup(h);
  uint64_t data = kRegionBase[policy] + 0x1000;
  uint64_t flag = kRegionBase[policy] + 0x1800;
  int stale = 0, handoffs = 0;
  for (int round = 1; round <= rounds && !h.hung; ++round) {
    AmoRequest write;
    write.op = kReqWrite;
    write.addr = data;
    write.mask = ~0ull;
    write.scope = scope;
    for (auto& byte : write.data) byte = uint8_t(h.rng.next());
    write.id = 4;
    one(h, write);
    auto exch = atomic(kReqAtomic, kAmoExch, kTypeU32, flag, 0xF, scope, kSemRelease, 4, -1);
    exch.set_operand(0, uint64_t(round));
    exch.tag = h.alloc_tag(4);
    h.send(exch);

    // consumers poll until they see the round
    for (int consumer = 8; consumer < 16 && !h.hung; ++consumer) {
      for (int poll = 0; poll < 400 && !h.hung; ++poll) {
        auto get = atomic(kReqAtomic, kAmoOr, kTypeU32, flag, 0xF, scope, kSemAcquire, consumer, -1);
        auto rsp = one(h, get);
        if (old_value(rsp, flag) != uint32_t(round)) continue;
        AmoRequest read;
        read.op = kReqRead;
        read.addr = data;
        read.mask = ~0ull;
        read.scope = scope;
        read.id = consumer;
        auto seen = one(h, read);
        ++handoffs;
        if (std::memcmp(seen.data, write.data, 64) != 0) ++stale;
        break;
      }
    }
    h.wait_response(4, exch.tag);
  }
  h.wait_idle();
  h.check_words_final(0);
  std::printf("message passing at %s: %d handoffs, %d stale reads\n", scope_name(scope), handoffs, stale);
  if (stale) TB_ERROR("%d stale reads after an acquire", stale);
  if (handoffs < rounds) TB_ERROR("only %d handoffs in %d rounds", handoffs, rounds);
}

}  // namespace

// USE CASES
AMO_TEST(amo_uc1_local) { message_passing(h, kPolicyWriteBack, 0, 20); }
AMO_TEST(amo_uc1_far) { message_passing(h, kPolicyWriteThrough, 1, 20); }

// Histogram: hot reductions on 8 bins with plain reads and writes of the other bytes of their
// chunks.
AMO_TEST(amo_uc2_histogram) {
  setup(h);
  Mix mix;
  mix.chunks = 8;
  mix.wide_types = false;
  mix.plain = 0.3;
  mix.reduce = 1.0;
  mix.release = mix.acquire = 0;
  mix.max_outstanding = 32;
  h.generator = [&h, mix](AmoRequest& req) {
    if (!random_atomic(h, mix, req)) return false;
    if (req.op == kReqReduce || req.op == kReqAtomic) {
      // one bin per chunk, ADD reductions only, so they commute
      uint64_t bin_lane = 1;
      req.op = kReqReduce;
      req.amo_op = kAmoAdd;
      req.amo_type = kTypeU32;
      req.mask = lane_mask(kTypeU32, int(bin_lane));
      req.set_operand(int(bin_lane), uint64_t(h.rng.range(1, 3)));
    }
    return true;
  };
  h.generate = true;
  h.run(30000);
  h.wait_idle();
  h.check_words_final(0);
}

// Far counters shared with a remote agent; each requester's DIE read after its own atomic sees it.
AMO_TEST(amo_uc3_far_counters) {
  setup(h);
  std::vector<uint64_t> counters;
  for (int k = 0; k < 8; ++k) counters.push_back(kRegionBase[kPolicyWriteThrough] + 0x2000 + uint64_t(k) * 64 + 4);
  for (uint64_t addr : counters) h.far.config.remote_words.push_back({addr, kTypeU32});
  h.far.config.remote_rate = 0.05;
  for (int n = 0; n < 300 && !h.hung; ++n) {
    int id = h.rng.range(0, kRequesterIds - 1);
    uint64_t addr = counters[size_t(h.rng.range(0, 7))];
    auto rsp = add_one(h, id, addr, 1, 1);
    if (rsp.error) TB_ERROR("far counter answered with error");
    AmoResponse read;
    h.read_chunk(id, addr, &read);
    if (old_value(read, addr) - old_value(rsp, addr) > 0x7FFFFFFFu || old_value(read, addr) == old_value(rsp, addr))
      TB_ERROR("DIE read of %" PRIx64 " after the atomic sees %u, the atomic returned %u", addr, old_value(read, addr),
               old_value(rsp, addr));
  }
  h.far.config.remote_rate = 0;
  h.wait_idle();
  h.check_words_final(0, 1);
}

// A region leaves write-back while its chunks are buffered and dirty. The unit's table changes
// first; once FLUSH_BUSY reads 0, the slice's table follows and its clean walk runs.
AMO_TEST(amo_uc4_region_change) {
  setup(h);
  int slice_policy = kPolicyWriteBack;
  h.slice.policy_of = [&](uint64_t addr) {
    if (addr >= kRegionBase[0] && addr < kRegionBase[0] + kRegionSize) return slice_policy;
    return h.policy_of(addr);
  };
  Mix mix;
  mix.chunks = 16;
  mix.plain = 0.2;
  mix.max_outstanding = 4;
  mix.release = mix.acquire = 0;
  h.generator = [&h, mix](AmoRequest& req) { return random_atomic(h, mix, req); };
  h.generate = true;
  h.run(4000);
  for (int policy : {kPolicyWriteThrough, kPolicyWriteBack, kPolicyUncached}) {
    h.generate = true;
    h.program_region(0, kRegionBase[0], kRegionBase[0] + kRegionSize - 4096, policy);
    int polls = 0;
    while ((h.apb_read(BZM_AMO_CTRL_OFFSET) & BZM_AMO_CTRL_FLUSH_BUSY_MASK) && polls < 2000 && !h.hung) ++polls;
    if (polls >= 2000) TB_ERROR("FLUSH_BUSY still set after 2000 reads");
    slice_policy = policy;
    h.slice.clean_walk([](uint64_t addr) { return addr >= kRegionBase[0] && addr < kRegionBase[0] + kRegionSize; },
                       h.cycle);
    h.run(4000);
  }
  h.wait_idle();
  h.check_words_final(0);
}

// LIMITS
// 33 far atomics on 33 chunks while memory performs nothing: at most 32 are outstanding.
AMO_TEST(amo_far_limit) {
  setup(h);
  h.far.hold(true);
  std::vector<std::pair<int, int>> sent;
  for (int k = 0; k < 33; ++k) {
    int id = k % kRequesterIds;
    auto req = atomic(kReqReduce, kAmoAdd, kTypeU32, kRegionBase[kPolicyUncached] + uint64_t(k) * 64, 0xF, 0, 0, id,
                      h.alloc_tag(id));
    req.set_operand(0, 1);
    h.send(req);
    sent.push_back({id, req.tag});
  }
  h.run(3000);
  if (h.far.aw_count > 32) TB_ERROR("%" PRIu64 " AXI atomics issued with none answered", h.far.aw_count);
  if (h.far.aw_count < 32) TB_ERROR("only %" PRIu64 " AXI atomics issued for 33 chunks", h.far.aw_count);
  h.far.hold(false);
  for (auto& s : sent) h.wait_response(s.first, s.second);
  h.wait_idle();
  h.check_words_final(0);
}

// Every buffer entry pinned by a write the slice does not answer, and more chunks waiting. The
// 32 chunks are made dirty, the slice stops answering, and the age limit writes every entry.
AMO_TEST(amo_buffer_pinned) {
  setup(h);
  h.apb_write(BZM_AMO_AGE_LIMIT_OFFSET, 4);
  auto chunk = [](int k) { return kRegionBase[0] + 0x4000 + uint64_t(k) * 64; };
  for (int k = 0; k < 32; ++k) add_one(h, k, chunk(k), 1, 0);
  h.slice.hold(true);
  for (int k = 0; k < 32; ++k) add_one(h, k, chunk(k) + 4, 1, 0);
  h.run(200);
  uint64_t fetches = h.slice.own_fetches;
  if (fetches != 32) TB_ERROR("%" PRIu64 " fetches for 32 chunks", fetches);

  std::vector<std::pair<int, int>> sent;
  for (int k = 32; k < 40; ++k) {
    auto req = atomic(kReqAtomic, kAmoAdd, kTypeU32, chunk(k), 0xF, 0, 0, k, h.alloc_tag(k));
    req.set_operand(0, 1);
    h.send(req);
    sent.push_back({k, req.tag});
  }
  h.run(2000);
  if (h.slice.own_fetches != fetches)
    TB_ERROR("%" PRIu64 " fetches while every entry has a write unanswered", h.slice.own_fetches - fetches);
  for (auto& s : sent)
    if (h.answers.count(AmoHarness::key(s.first, s.second))) TB_ERROR("an atomic on a new chunk answered while every entry is pinned");
  h.slice.hold(false);
  for (auto& s : sent) h.wait_response(s.first, s.second);
  h.wait_idle();
  if (h.slice.own_fetches != fetches + 8) TB_ERROR("%" PRIu64 " fetches for the 8 new chunks", h.slice.own_fetches - fetches);
  h.check_words_final(0);
}

// More than 16 requests held on one line: the hold queue fills and the port stalls, and every
// request is answered once the line's fetch returns.
AMO_TEST(amo_hold_full) {
  setup(h);
  uint64_t chunk = kRegionBase[0] + 0x6000;
  h.slice.hold(true);
  std::vector<std::pair<int, int>> sent;
  for (int k = 0; k < 24; ++k) {
    int id = k % kRequesterIds;
    AmoRequest req;
    if (k % 3 == 0) {
      req = atomic(kReqAtomic, kAmoAdd, kTypeU32, chunk, 0xF, 0, 0, id, h.alloc_tag(id));
      req.set_operand(0, 1);
    } else {
      req.op = kReqRead;
      req.addr = chunk;
      req.mask = 0xFFull << 32;
      req.id = id;
      req.tag = h.alloc_tag(id);
    }
    h.send(req);
    sent.push_back({id, req.tag});
  }
  uint64_t answered = h.responses;
  h.run(1000);
  if (h.accepted >= 24) TB_ERROR("all 24 requests accepted while the line's fetch waits");
  if (h.accepted < 17) TB_ERROR("only %" PRIu64 " requests accepted, fewer than the hold queue of 16 and one fetching", h.accepted);
  if (h.responses != answered) TB_ERROR("a request of the line answered while its fetch waits");
  h.slice.hold(false);
  for (auto& s : sent) h.wait_response(s.first, s.second);
  h.wait_idle();
  h.check_words_final(0);
}

#include <algorithm>
#include <cinttypes>

#include "amo_steps.h"
#include "amo_tests.h"

namespace {

// Requests offered at the slice port and answers the unit took there, with their cycles, and the
// cycle of the last response of every AXI atomic. The harness's own hooks stay chained.
class PortLog {
 public:
  struct Item {
    AmoRequest req;
    uint64_t cycle = 0;
  };
  std::vector<Item> sent;
  std::vector<Item> taken;
  std::vector<uint64_t> far_done;

  explicit PortLog(AmoHarness& h) : h_(h) {
    prior_request_ = h.slice.on_request;
    prior_answer_ = h.slice.on_answer;
    prior_tick_ = h.tick_hook;
    far_seen_ = h.far.completed;
    h.slice.on_request = [this](const AmoRequest& req, uint64_t offered) {
      sent.push_back({req, offered});
      if (prior_request_) prior_request_(req, offered);
    };
    h.slice.on_answer = [this](const AmoRequest& req, const AmoResponse& rsp, uint64_t offered) {
      taken.push_back({req, h_.cycle});
      if (prior_answer_) prior_answer_(req, rsp, offered);
    };
    h.tick_hook = [this](uint64_t cycle) {
      for (; far_seen_ < h_.far.completed; ++far_seen_) far_done.push_back(cycle);
      if (prior_tick_) prior_tick_(cycle);
    };
  }
  ~PortLog() {
    h_.slice.on_request = prior_request_;
    h_.slice.on_answer = prior_answer_;
    h_.tick_hook = prior_tick_;
  }

  // first cycle from position `from` of a request or answer with the given op, id and address
  int64_t offered(size_t from, int op, int id, uint64_t addr = ~0ull, int scope = -1) const {
    return first(sent, from, op, id, addr, scope);
  }
  int64_t answered(size_t from, int op, int id, uint64_t addr = ~0ull, int scope = -1) const {
    return first(taken, from, op, id, addr, scope);
  }
  int64_t far_last(size_t from) const {
    int64_t last = kNotSeen;
    for (size_t k = from; k < far_done.size(); ++k) last = std::max(last, int64_t(far_done[k]));
    return last;
  }

 private:
  static int64_t first(const std::vector<Item>& items, size_t from, int op, int id, uint64_t addr, int scope) {
    for (size_t k = from; k < items.size(); ++k) {
      const AmoRequest& req = items[k].req;
      if (req.op == op && req.id == id && (addr == ~0ull || req.addr == addr) && (scope < 0 || req.scope == scope))
        return int64_t(items[k].cycle);
    }
    return kNotSeen;
  }

  AmoHarness& h_;
  std::function<void(const AmoRequest&, uint64_t)> prior_request_;
  std::function<void(const AmoRequest&, const AmoResponse&, uint64_t)> prior_answer_;
  std::function<void(uint64_t)> prior_tick_;
  uint64_t far_seen_ = 0;
};

AmoRequest send_plain(AmoHarness& h, int op, uint64_t addr, uint64_t mask, int scope, int id) {
  AmoRequest req = plain(op, addr, mask, scope, id, h.alloc_tag(id));
  for (auto& byte : req.data) byte = uint8_t(h.rng.next());
  h.send(req);
  return req;
}

AmoRequest release(AmoHarness& h, int id, int scope) { return send_plain(h, kReqRelease, 0, 0, scope, id); }

AmoRequest add(AmoHarness& h, int op, uint64_t chunk, int lane, uint64_t operand, int scope, int id) {
  auto req = atomic(op, kAmoAdd, kTypeU32, chunk, lane_mask(kTypeU32, lane), scope, kSemRelaxed, id, h.alloc_tag(id));
  req.set_operand(lane, operand);
  h.send(req);
  return req;
}

uint32_t slice_word(AmoHarness& h, uint64_t addr) {
  uint32_t value = 0;
  for (int b = 0; b < 4; ++b) value |= uint32_t(h.slice.view(addr + uint64_t(b))) << (8 * b);
  return value;
}

bool answered_upstream(AmoHarness& h, const AmoRequest& req) {
  return h.answers.count(AmoHarness::key(req.id, req.tag)) && !h.board.pending(req.id, req.tag);
}

// The order `first` < `second` of two port events, both of which must have happened.
void expect_before(int64_t first, const char* first_name, int64_t second, const char* second_name) {
  if (first == kNotSeen) TB_ERROR("%s never seen", first_name);
  if (second == kNotSeen) TB_ERROR("%s never seen", second_name);
  if (first != kNotSeen && second != kNotSeen && first >= second)
    TB_ERROR("%s in cycle %" PRId64 ", not before %s in cycle %" PRId64, first_name, first, second_name, second);
}

// For a release wider than DIE: the unit's own RELEASE at the scope comes after `after`, the
// passed RELEASE after it, and the upstream answer after the own RELEASE's answer.
void expect_own_release(AmoHarness& h, const PortLog& log, size_t sent_from, size_t taken_from, const AmoRequest& rel,
                        int64_t after, const char* after_name) {
  int own = h.board.own_id;
  int64_t own_sent = log.offered(sent_from, kReqRelease, own, ~0ull, rel.scope);
  int64_t own_answer = log.answered(taken_from, kReqRelease, own, ~0ull, rel.scope);
  int64_t passed = log.offered(sent_from, kReqRelease, rel.id, ~0ull, rel.scope);
  int64_t upstream = h.answer_cycle.count(AmoHarness::key(rel.id, rel.tag))
                         ? int64_t(h.answer_cycle[AmoHarness::key(rel.id, rel.tag)])
                         : kNotSeen;
  expect_before(after, after_name, own_sent, "the unit's own RELEASE");
  expect_before(own_sent, "the unit's own RELEASE", passed, "the passed RELEASE");
  expect_before(own_answer, "the answer of the unit's own RELEASE", upstream, "the upstream RELEASE_ACK");
}

// RELEASE BEHIND HELD LOCAL ATOMICS
// Three ADDs of requester r on one word, whose chunk's fetch the slice holds, then a plain
// RELEASE of r at `scope`. In the second round a plain WRITE of r to the chunk waits behind the
// atomics in the hold queue as well. The RELEASE reaches the slice only after the fetch is
// answered (and after the held WRITE). At DEVICE the atomics are DIE atomics of a write-through
// region, so the unit writes the entry and sends its own release first, and memory holds their
// sum when the RELEASE is answered upstream.
void behind_local(AmoHarness& h, int scope) {
  ready_setup(h);
  PortLog log(h);
  const int r = 17;
  const int own = h.board.own_id;
  int policy = scope == 0 ? kPolicyWriteBack : kPolicyWriteThrough;

  for (int round = 0; round < 2; ++round) {
    uint64_t chunk = kRegionBase[policy] + 0x6000 + uint64_t(round) * 0x100;
    uint32_t before = slice_word(h, chunk);
    size_t sent_from = log.sent.size(), taken_from = log.taken.size();

    h.slice.hold(true);
    std::vector<AmoRequest> adds;
    for (int k = 0; k < 3; ++k) adds.push_back(add(h, kReqAtomic, chunk, 0, uint64_t(k + 1), 0, r));
    AmoRequest write;
    if (round == 1) write = send_plain(h, kReqWrite, chunk, 0xFull << 32, 0, r);
    AmoRequest rel = release(h, r, scope);

    uint32_t memory_at_answer = 0;
    bool seen_answer = false;
    h.response_hook = [&](const AmoResponse& rsp, uint64_t) {
      if (rsp.id == rel.id && rsp.tag == rel.tag) {
        memory_at_answer = uint32_t(h.store.read(chunk, 4));
        seen_answer = true;
      }
    };

    // held: the fetch is at the slice, the RELEASE is not
    h.run(200);
    if (accepted(h, rel) == kNotSeen) TB_ERROR("round %d: RELEASE not accepted within 200 cycles", round);
    if (log.offered(sent_from, kReqRead, own, chunk) == kNotSeen) TB_ERROR("round %d: no fetch of the chunk", round);
    if (log.offered(sent_from, kReqRelease, r) != kNotSeen)
      TB_ERROR("round %d: RELEASE of r at the slice while r's atomics wait for their fetch", round);
    if (round == 1 && log.offered(sent_from, kReqWrite, r) != kNotSeen)
      TB_ERROR("round %d: plain WRITE passed while the chunk is fetching", round);

    h.slice.hold(false);
    std::vector<AmoResponse> olds(adds.size());
    for (size_t k = 0; k < adds.size(); ++k) h.wait_response(r, adds[k].tag, &olds[k]);
    if (round == 1) h.wait_response(r, write.tag);
    h.wait_response(r, rel.tag);
    h.response_hook = nullptr;
    if (h.hung) return;

    // atomics of one chunk in acceptance order
    uint32_t expected = before;
    for (size_t k = 0; k < adds.size(); ++k) {
      if (olds[k].error) TB_ERROR("round %d: atomic %zu answered with error", round, k);
      if (old_value(olds[k], chunk) != expected)
        TB_ERROR("round %d: atomic %zu returned %08x, expected %08x", round, k, old_value(olds[k], chunk), expected);
      expected += uint32_t(k + 1);
    }

    int64_t fetch_answer = log.answered(taken_from, kReqRead, own, chunk);
    int64_t passed = log.offered(sent_from, kReqRelease, r, ~0ull, scope);
    expect_before(fetch_answer, "the fetch's answer", passed, "the RELEASE at the slice port");
    if (round == 1) expect_before(log.offered(sent_from, kReqWrite, r, chunk), "the held plain WRITE", passed,
                                  "the RELEASE at the slice port");
    if (fetch_answer != kNotSeen && passed != kNotSeen)
      std::printf("round %d, %s: fetch answered in cycle %" PRId64 ", RELEASE at the slice port %" PRId64
                  " cycles later\n", round, scope ? "DEVICE" : "DIE", fetch_answer, passed - fetch_answer);

    if (scope > 0) {
      int64_t own_write = log.offered(sent_from, kReqWrite, own, chunk);
      int64_t own_write_answer = log.answered(taken_from, kReqWrite, own, chunk);
      expect_before(fetch_answer, "the fetch's answer", own_write, "the unit's write of the chunk");
      expect_own_release(h, log, sent_from, taken_from, rel, own_write_answer, "the answer of the unit's write");
      if (!seen_answer) TB_ERROR("round %d: RELEASE_ACK not seen", round);
      else if (memory_at_answer != expected)
        TB_ERROR("round %d: memory holds %08x when the DEVICE RELEASE is answered, expected %08x", round,
                 memory_at_answer, expected);
    }
  }
  h.wait_idle();
  h.check_words_final(0);
}

// RELEASE BEHIND AN OUTSTANDING FAR ATOMIC
// A far ATOMIC of r on two lanes, then a far REDUCE, each outstanding on AXI while memory holds
// its responses, then a plain RELEASE of r. The RELEASE reaches the slice only after the last B
// or R of the far atomic.
void behind_far(AmoHarness& h, int scope) {
  ready_setup(h);
  PortLog log(h);
  const int r = 26;

  for (int op : {kReqAtomic, kReqReduce}) {
    uint64_t chunk = kRegionBase[kPolicyUncached] + 0x6400 + (op == kReqReduce ? 0x100 : 0);
    size_t sent_from = log.sent.size(), taken_from = log.taken.size(), far_from = log.far_done.size();
    uint64_t issued = h.far.aw_count;

    h.far.hold(true);
    auto req = atomic(op, kAmoAdd, kTypeU32, chunk, lane_mask(kTypeU32, 1) | lane_mask(kTypeU32, 5), 0, kSemRelaxed,
                      r, h.alloc_tag(r));
    req.set_operand(1, 3);
    req.set_operand(5, 7);
    h.send(req);
    if (!run_until(h, [&] { return h.far.aw_count >= issued + 2; }, 2000, "both AW of the far atomic")) return;

    AmoRequest rel = release(h, r, scope);
    h.run(200);
    if (accepted(h, rel) == kNotSeen) TB_ERROR("%s: RELEASE not accepted within 200 cycles", req_op_name(op));
    if (log.offered(sent_from, kReqRelease, r) != kNotSeen)
      TB_ERROR("%s: RELEASE of r at the slice while r's far atomic is outstanding", req_op_name(op));
    if (answered_upstream(h, req)) TB_ERROR("%s: far atomic answered while memory holds its responses", req_op_name(op));

    h.far.hold(false);
    AmoResponse rsp;
    h.wait_response(r, req.tag, &rsp);
    h.wait_response(r, rel.tag);
    if (h.hung) return;
    if (rsp.error) TB_ERROR("%s: far atomic answered with error", req_op_name(op));

    if (log.far_done.size() - far_from != 2)
      TB_ERROR("%s: %zu AXI atomics completed, expected 2", req_op_name(op), log.far_done.size() - far_from);
    int64_t last = log.far_last(far_from);
    int64_t passed = log.offered(sent_from, kReqRelease, r, ~0ull, scope);
    expect_before(last, "the far atomic's last response", passed, "the RELEASE at the slice port");
    if (last != kNotSeen && passed != kNotSeen)
      std::printf("%s, %s: last AXI response in cycle %" PRId64 ", RELEASE at the slice port %" PRId64
                  " cycles later\n", req_op_name(op), scope ? "DEVICE" : "DIE", last, passed - last);
    if (scope > 0) expect_own_release(h, log, sent_from, taken_from, rel, last, "the far atomic's last response");
  }
  h.wait_idle();
  h.check_words_final(0);
}

// RELEASE AT THE LIMIT
// r has three releases outstanding at the slice: R1, then a plain WRITE that the slice delays by
// thousands of cycles, then R2 and R3, which the slice answers only after that WRITE. The fourth
// RELEASE waits until R1 is answered and then passes, while R2 and R3 are still outstanding.
// Requests leave the request stage in acceptance order, so requests of other requesters behind
// the waiting RELEASE reach the slice after it, and with the RELEASE and one of them in the
// stage of two places, the request port takes no third. A request of another requester
// accepted before the fourth RELEASE is not held.
void at_limit(AmoHarness& h, int scope) {
  ready_setup(h);
  PortLog log(h);
  const int r = 21, s = 30, t = 22;  // t shares r's group
  uint64_t delayed = kRegionBase[kPolicyWriteBack] + 0x6800;
  h.slice.config.line_delay[delayed >> 7] = 4000;
  size_t sent_from = log.sent.size(), taken_from = log.taken.size();

  h.slice.hold(true);
  AmoRequest r1 = release(h, r, 0);
  send_plain(h, kReqWrite, delayed, 0xF, 0, r);
  AmoRequest r2 = release(h, r, 0);
  AmoRequest r3 = release(h, r, 0);
  h.run(40);
  if (h.slice.releases_outstanding(r) != 3)
    TB_ERROR("%d releases of r at the slice, expected 3", h.slice.releases_outstanding(r));

  // another requester's read before the fourth RELEASE passes in the second cycle
  AmoRequest before = send_plain(h, kReqRead, kRegionBase[kPolicyWriteBack] + 0x6900, ~0ull, 0, s);
  h.run(20);
  int64_t before_passed = log.offered(sent_from, kReqRead, s);
  if (accepted(h, before) == kNotSeen || before_passed != accepted(h, before) + 2)
    TB_ERROR("read of another requester accepted in cycle %" PRId64 " reached the slice port in cycle %" PRId64
             ", expected two cycles later", accepted(h, before), before_passed);

  size_t follow_from = log.sent.size();
  AmoRequest r4 = release(h, r, scope);
  std::vector<AmoRequest> followers;
  followers.push_back(send_plain(h, kReqRead, kRegionBase[kPolicyWriteBack] + 0x6A00, ~0ull, 0, s));
  followers.push_back(send_plain(h, kReqWrite, kRegionBase[kPolicyWriteBack] + 0x6B00, 0xF0, 0, t));
  followers.push_back(send_plain(h, kReqRead, kRegionBase[kPolicyWriteBack] + 0x6C00, ~0ull, 0, s));
  h.run(300);

  int64_t r4_accepted = accepted(h, r4);
  if (r4_accepted == kNotSeen) TB_ERROR("fourth RELEASE not accepted");
  if (accepted(h, followers[0]) == kNotSeen || accepted(h, followers[0]) != r4_accepted + 1)
    TB_ERROR("request behind the waiting RELEASE accepted in cycle %" PRId64 ", expected %" PRId64,
             accepted(h, followers[0]), r4_accepted + 1);
  if (accepted(h, followers[1]) != kNotSeen)
    TB_ERROR("a third request taken while the waiting RELEASE and one request fill the request stage");
  if (log.offered(follow_from, kReqRelease, r) != kNotSeen)
    TB_ERROR("fourth RELEASE passed while r has three releases outstanding");
  for (auto& follower : followers)
    if (log.offered(follow_from, follower.op, follower.id, follower.addr) != kNotSeen)
      TB_ERROR("%s of id %d overtook the waiting RELEASE", req_op_name(follower.op), follower.id);
  if (scope > 0)
    std::printf("own RELEASE %s while the DEVICE RELEASE waits for r's limit\n",
                log.offered(sent_from, kReqRelease, h.board.own_id) != kNotSeen ? "sent" : "not sent");

  h.slice.hold(false);
  for (auto& follower : followers) h.wait_response(follower.id, follower.tag);
  h.wait_response(r, r1.tag);
  h.wait_response(r, r2.tag);
  h.wait_response(r, r3.tag);
  h.wait_response(r, r4.tag);
  if (h.hung) return;

  int64_t r1_answer = kNotSeen, r2_answer = kNotSeen;
  for (size_t k = taken_from; k < log.taken.size(); ++k) {
    const AmoRequest& req = log.taken[k].req;
    if (req.id != r || req.op != kReqRelease) continue;
    if (r1_answer == kNotSeen) r1_answer = int64_t(log.taken[k].cycle);
    else if (r2_answer == kNotSeen) r2_answer = int64_t(log.taken[k].cycle);
  }
  int64_t r4_passed = log.offered(follow_from, kReqRelease, r, ~0ull, scope);
  expect_before(r1_answer, "the first answer of r's releases", r4_passed, "the fourth RELEASE at the slice port");
  expect_before(r4_passed, "the fourth RELEASE at the slice port", r2_answer, "the second answer of r's releases");
  expect_before(r1_answer, "the first answer of r's releases", accepted(h, followers[1]),
                "the third request's acceptance");
  int64_t previous = r4_passed;
  for (auto& follower : followers) {
    int64_t at = log.offered(follow_from, follower.op, follower.id, follower.addr);
    expect_before(previous, "the request ahead", at, "the next request behind the RELEASE at the slice port");
    previous = at;
  }
  if (r1_answer != kNotSeen && r4_passed != kNotSeen)
    std::printf("%s: first release answered in cycle %" PRId64 ", fourth RELEASE at the slice port %" PRId64
                " cycles later, first follower %" PRId64 " cycles after it\n", scope ? "DEVICE" : "DIE", r1_answer,
                r4_passed - r1_answer, log.offered(follow_from, kReqRead, s) - r4_passed);
  if (scope > 0) expect_own_release(h, log, follow_from, taken_from, r4, r4_accepted, "the RELEASE's acceptance");
  h.slice.config.line_delay.clear();
  h.wait_idle();
  h.check_words_final(0);
}

}  // namespace

AMO_TEST(amo_release_local_die) { behind_local(h, 0); }
AMO_TEST(amo_release_local_device) { behind_local(h, 1); }
AMO_TEST(amo_release_far_die) { behind_far(h, 0); }
AMO_TEST(amo_release_far_device) { behind_far(h, 1); }
AMO_TEST(amo_release_limit_die) { at_limit(h, 0); }
AMO_TEST(amo_release_limit_device) { at_limit(h, 1); }

// RELEASE BESIDE ANOTHER REQUESTER'S ATOMICS
// Requester s has a far atomic outstanding on AXI and two local atomics waiting in the hold queue
// for their fetch. A plain RELEASE of r at DIE waits for none of them and reaches the slice in
// the second cycle after its acceptance. s is in another group, then in r's group.
AMO_TEST(amo_release_other_requester) {
  ready_setup(h);
  PortLog log(h);
  const int r = 40;
  const int own = h.board.own_id;

  for (int s : {12, 41}) {
    uint64_t far_chunk = kRegionBase[kPolicyUncached] + 0x6C00 + uint64_t(s) * 0x40;
    uint64_t local_chunk = kRegionBase[kPolicyWriteBack] + 0x7000 + uint64_t(s) * 0x40;
    size_t sent_from = log.sent.size();
    uint64_t issued = h.far.aw_count;

    h.far.hold(true);
    AmoRequest far = add(h, kReqAtomic, far_chunk, 2, 5, 0, s);
    if (!run_until(h, [&] { return h.far.aw_count > issued; }, 2000, "AW of the far atomic")) return;
    h.slice.hold(true);
    std::vector<AmoRequest> held;
    held.push_back(add(h, kReqAtomic, local_chunk, 0, 1, 0, s));
    held.push_back(add(h, kReqReduce, local_chunk, 1, 2, 0, s));
    if (!run_until(h, [&] { return log.offered(sent_from, kReqRead, own, local_chunk) != kNotSeen; }, 200,
                   "fetch of the local chunk"))
      return;
    h.run(10);

    AmoRequest rel = release(h, r, 0);
    h.run(20);
    int64_t at = accepted(h, rel);
    int64_t passed = log.offered(sent_from, kReqRelease, r);
    std::printf("s = %d: RELEASE accepted in cycle a, at the slice port in cycle a+%" PRId64 "\n", s,
                at == kNotSeen || passed == kNotSeen ? kNotSeen : passed - at);
    if (at == kNotSeen || passed != at + 2)
      TB_ERROR("s = %d: RELEASE of r accepted in cycle %" PRId64 " reached the slice port in cycle %" PRId64
               ", expected two cycles later", s, at, passed);
    if (answered_upstream(h, far)) TB_ERROR("s = %d: far atomic answered while memory holds it", s);
    for (auto& req : held)
      if (answered_upstream(h, req)) TB_ERROR("s = %d: local atomic answered before its fetch", s);

    h.far.hold(false);
    h.slice.hold(false);
    h.wait_response(s, far.tag);
    for (auto& req : held) h.wait_response(s, req.tag);
    h.wait_response(r, rel.tag);
    if (h.hung) return;
  }
  h.wait_idle();
  h.check_words_final(0);
}

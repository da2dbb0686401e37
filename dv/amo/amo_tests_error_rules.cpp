#include <algorithm>
#include <cinttypes>
#include <string>

#include "amo_steps.h"
#include "amo_tests.h"
#include "bzm_amo_regs.h"

namespace {

// PORT TRACE
// Requests offered at the slice port with the cycle of their first offer, the slice's answers
// with the cycle it first offered them, and every upstream response with its handshake cycle.
// The harness's own hooks stay chained.
class PortTrace {
 public:
  struct Item {
    AmoRequest req;
    AmoResponse rsp;
    uint64_t cycle = 0;
  };
  std::vector<Item> sent;
  std::vector<Item> answered;
  std::vector<Item> upstream;

  explicit PortTrace(AmoHarness& h) : h_(h) {
    prior_request_ = h.slice.on_request;
    prior_answer_ = h.slice.on_answer;
    prior_response_ = h.response_hook;
    h.slice.on_request = [this](const AmoRequest& req, uint64_t offered) {
      sent.push_back({req, AmoResponse(), offered});
      if (prior_request_) prior_request_(req, offered);
    };
    h.slice.on_answer = [this](const AmoRequest& req, const AmoResponse& rsp, uint64_t offered) {
      answered.push_back({req, rsp, offered});
      if (prior_answer_) prior_answer_(req, rsp, offered);
    };
    h.response_hook = [this](const AmoResponse& rsp, uint64_t cycle) {
      upstream.push_back({AmoRequest(), rsp, cycle});
      if (prior_response_) prior_response_(rsp, cycle);
    };
  }
  ~PortTrace() {
    h_.slice.on_request = prior_request_;
    h_.slice.on_answer = prior_answer_;
    h_.response_hook = prior_response_;
  }

  const Item* find_sent(size_t from, int op, int id, uint64_t addr = ~0ull, int scope = -1) const {
    return find(sent, from, op, id, addr, scope);
  }
  const Item* find_answer(size_t from, int op, int id, uint64_t addr = ~0ull, int scope = -1) const {
    return find(answered, from, op, id, addr, scope);
  }
  int64_t offered(size_t from, int op, int id, uint64_t addr = ~0ull, int scope = -1) const {
    const Item* item = find_sent(from, op, id, addr, scope);
    return item ? int64_t(item->cycle) : kNotSeen;
  }
  size_t count_sent(size_t from, int op, int id, uint64_t addr = ~0ull) const {
    size_t count = 0;
    for (size_t k = from; k < sent.size(); ++k)
      count += sent[k].req.op == op && sent[k].req.id == id && (addr == ~0ull || sent[k].req.addr == addr);
    return count;
  }
  size_t count_answers(size_t from, int op, int id, uint64_t addr, bool error) const {
    size_t count = 0;
    for (size_t k = from; k < answered.size(); ++k) {
      const Item& item = answered[k];
      count += item.req.op == op && item.req.id == id && (addr == ~0ull || item.req.addr == addr) &&
               item.rsp.error == error;
    }
    return count;
  }
  // upstream responses offered in `cycle`
  int upstream_in(uint64_t cycle) const {
    int count = 0;
    for (auto& item : upstream) count += item.cycle == cycle;
    return count;
  }

 private:
  static const Item* find(const std::vector<Item>& items, size_t from, int op, int id, uint64_t addr, int scope) {
    for (size_t k = from; k < items.size(); ++k) {
      const AmoRequest& req = items[k].req;
      if (req.op == op && req.id == id && (addr == ~0ull || req.addr == addr) && (scope < 0 || req.scope == scope))
        return &items[k];
    }
    return nullptr;
  }

  AmoHarness& h_;
  std::function<void(const AmoRequest&, uint64_t)> prior_request_;
  std::function<void(const AmoRequest&, const AmoResponse&, uint64_t)> prior_answer_;
  std::function<void(const AmoResponse&, uint64_t)> prior_response_;
};

bool is_fence(int op) { return op == kReqAcquire || op == kReqRelease; }

uint64_t bytes_value(const uint8_t* data, uint64_t addr, int bytes) {
  uint64_t value = 0;
  std::memcpy(&value, data + (addr & 63), size_t(bytes));
  return value;
}

uint64_t slice_value(AmoHarness& h, uint64_t addr, int bytes) {
  uint64_t value = 0;
  for (int b = 0; b < bytes; ++b) value |= uint64_t(h.slice.view(addr + uint64_t(b))) << (8 * b);
  return value;
}

int nonzero_bytes(const AmoResponse& rsp) {
  int count = 0;
  for (int b = 0; b < kAmoChunkBytes; ++b) count += rsp.data[b] != 0;
  return count;
}

void fill(AmoHarness& h, AmoRequest& req) {
  for (auto& byte : req.data) byte = uint8_t(h.rng.range(1, 255));
  for (auto& byte : req.compare) byte = uint8_t(h.rng.range(1, 255));
}

AmoRequest send_plain(AmoHarness& h, int op, uint64_t addr, uint64_t mask, int scope, int id) {
  AmoRequest req = plain(op, addr, mask, scope, id, h.alloc_tag(id));
  fill(h, req);
  h.send(req);
  return req;
}

// One request of `type` on `lanes` (a bit per lane), every lane with `operand`.
AmoRequest lanes_atomic(AmoHarness& h, int op, int amo_op, int type, uint64_t chunk, uint32_t lanes, uint64_t operand,
                        int scope, int sem, int id, uint64_t compare = 0) {
  uint64_t mask = 0;
  for (int lane = 0; lane < 16; ++lane)
    if ((lanes >> lane) & 1) mask |= lane_mask(type, lane);
  auto req = atomic(op, amo_op, type, chunk, mask, scope, sem, id, h.alloc_tag(id));
  for (int lane = 0; lane < kAmoChunkBytes / type_bytes(type); ++lane) {
    req.set_operand(lane, operand);
    req.set_compare(lane, compare);
  }
  h.send(req);
  return req;
}

// The answer of a request, with a check of the error flag, the response op and zero data on error.
AmoResponse answer_of(AmoHarness& h, const AmoRequest& req, bool expect_error, const char* what) {
  AmoResponse rsp;
  if (!h.wait_response(req.id, req.tag, &rsp)) return rsp;
  if (rsp.error != expect_error)
    TB_ERROR("%s: %s id %d answered %s, expected %s", what, req_op_name(req.op), req.id, rsp.error ? "with error" : "OKAY",
             expect_error ? "error" : "OKAY");
  if (rsp.op != expected_rsp_op(req.op))
    TB_ERROR("%s: %s id %d answered with response op %d, expected %d", what, req_op_name(req.op), req.id, rsp.op,
             expected_rsp_op(req.op));
  if (rsp.error && nonzero_bytes(rsp))
    TB_ERROR("%s: error response of %s id %d carries %d non-zero data bytes", what, req_op_name(req.op), req.id,
             nonzero_bytes(rsp));
  return rsp;
}

void expect_counter(AmoHarness& h, uint32_t offset, uint32_t expected, const char* name) {
  uint32_t value = h.apb_read(offset);
  if (value != expected) TB_ERROR("%s reads %u, expected %u", name, value, expected);
}

// Checks that the status bit is set and clears it, so the next case sees it set again.
void expect_status(AmoHarness& h, uint32_t mask, const char* name) {
  uint32_t status = h.apb_read(BZM_AMO_ERR_STATUS_OFFSET);
  if (!(status & mask)) TB_ERROR("ERR_STATUS.%s not set (ERR_STATUS %02x)", name, status);
  h.apb_write(BZM_AMO_ERR_STATUS_OFFSET, mask);
  if (h.apb_read(BZM_AMO_ERR_STATUS_OFFSET) & mask) TB_ERROR("ERR_STATUS.%s not cleared by a write of one", name);
}

void fail_lines(AmoHarness& h, uint64_t chunk) {
  h.slice.config.error_lines.insert(chunk >> 7);
  h.board.error_lines.insert(chunk >> 7);
}

// PASS-THROUGH TIMING
// Cycles of a passed request at the ports: acceptance, first offer at the slice port, the slice's
// first offer of the answer and the upstream response.
class PassClock {
 public:
  struct Timing {
    int64_t accept = kNotSeen, port = kNotSeen, slice_answer = kNotSeen, upstream = kNotSeen;
  };
  int checked_in = 0, checked_out = 0;

  PassClock(AmoHarness& h, const PortTrace& trace) : h_(h), trace_(trace) {}

  // found by id, op, scope and address from the given positions of the trace
  Timing timing(const AmoRequest& req, size_t sent_from, size_t answered_from) const {
    Timing t;
    t.accept = accepted(h_, req);
    uint64_t addr = is_fence(req.op) ? ~0ull : req.addr;
    const PortTrace::Item* sent = trace_.find_sent(sent_from, req.op, req.id, addr, req.scope);
    if (sent) t.port = int64_t(sent->cycle);
    const PortTrace::Item* answer = trace_.find_answer(answered_from, req.op, req.id, addr, req.scope);
    if (answer) t.slice_answer = int64_t(answer->cycle);
    auto up = h_.answer_cycle.find(AmoHarness::key(req.id, req.tag));
    if (up != h_.answer_cycle.end()) t.upstream = int64_t(up->second);
    return t;
  }

  // At the slice port in the first or second cycle after acceptance, and up to a cycle later for
  // each own write, fetch or drop the port took since passed requests last stopped waiting
  // (busy_from, the acceptance of the first request of that run).
  void check_in(const char* phase, const AmoRequest& req, const Timing& t, int64_t busy_from = kNotSeen) {
    ++checked_in;
    if (t.accept == kNotSeen || t.port == kNotSeen) {
      TB_ERROR("%s: %s at %s of id %d never reached the slice port", phase, req_op_name(req.op), scope_name(req.scope), req.id);
      return;
    }
    int64_t from = busy_from == kNotSeen ? t.accept : busy_from;
    int64_t own_first = 0;
    for (auto& item : trace_.sent)
      own_first += item.req.id == h_.board.own_id && item.req.op != kReqRelease && int64_t(item.cycle) >= from &&
                   int64_t(item.cycle) < t.port;
    int64_t due = t.accept + 2 + own_first;
    if (t.port >= t.accept + 1 && t.port <= due) return;
    std::string own_requests;
    for (auto& item : trace_.sent)
      if (item.req.id == h_.board.own_id && int64_t(item.cycle) >= from && int64_t(item.cycle) <= t.port)
        own_requests += std::string(" ") + req_op_name(item.req.op) + "@" + std::to_string(item.cycle);
    TB_ERROR("%s: %s at %s of id %d accepted in cycle %" PRId64 " reached the slice port in a+%" PRId64
             ", expected a+1 to a+%" PRId64 " (own requests at the port meanwhile:%s)", phase, req_op_name(req.op),
             scope_name(req.scope), req.id, t.accept, t.port - t.accept, due - t.accept,
             own_requests.empty() ? " none" : own_requests.c_str());
  }

  // upstream in the cycle after the slice offered the answer, unless other responses took the port,
  // and a cycle later behind the answer to an own fetch
  void check_out(const char* phase, const AmoRequest& req, const Timing& t) {
    ++checked_out;
    if (t.slice_answer == kNotSeen || t.upstream == kNotSeen) {
      TB_ERROR("%s: %s at %s of id %d: slice answer or upstream response not seen", phase, req_op_name(req.op),
               scope_name(req.scope), req.id);
      return;
    }
    int64_t waited = 0;
    for (int64_t c = t.slice_answer + 1; c < t.upstream; ++c) waited += trace_.upstream_in(uint64_t(c)) > 0;
    for (auto& item : trace_.answered)
      waited += item.req.id == h_.board.own_id && item.req.op == kReqRead && int64_t(item.cycle) == t.slice_answer - 1;
    if (t.upstream >= t.slice_answer && t.upstream <= t.slice_answer + 1 + waited) return;
    std::string answers;
    for (auto& item : trace_.answered)
      if (int64_t(item.cycle) >= t.slice_answer - 2 && int64_t(item.cycle) <= t.upstream)
        answers += std::string(" ") + req_op_name(item.req.op) + "/" + std::to_string(item.req.id) + "@" +
                   std::to_string(item.cycle);
    std::string responses;
    for (auto& item : trace_.upstream)
      if (int64_t(item.cycle) >= t.slice_answer && int64_t(item.cycle) <= t.upstream + 2)
        responses += " " + std::to_string(item.rsp.id) + "@" + std::to_string(item.cycle);
    TB_ERROR("%s: %s at %s of id %d answered by the slice in cycle %" PRId64 " went upstream in s+%" PRId64
             " with %" PRId64 " cycles taken by other responses, expected s+1 at the latest (slice answers offered "
             "around it:%s; upstream responses by id:%s)", phase, req_op_name(req.op), scope_name(req.scope), req.id,
             t.slice_answer, t.upstream - t.slice_answer, waited, answers.c_str(), responses.c_str());
  }

 private:
  AmoHarness& h_;
  const PortTrace& trace_;
};

}  // namespace

// REFUSED REQUESTS
// Every refused kind, sent back to back with non-zero data: op 7, the unit's own id with each op,
// each malformed ATOMIC and REDUCE, and ATOMIC and REDUCE while CTRL.ENABLE is 0, with a plain
// READ passing while disabled. Each is answered with error, the op's own response and zero data,
// reaches neither the slice port nor AXI, and leaves the chunk as it was. CNT_REFUSED counts
// each, ERR_STATUS.REFUSED is set, and no other counter moves.
AMO_TEST(amo_rules_refused) {
  ready_setup(h);
  PortTrace trace(h);
  const int own = h.board.own_id;
  const uint64_t local = kRegionBase[kPolicyWriteBack] + 0x2000;
  const uint64_t far = kRegionBase[kPolicyUncached] + 0x2000;
  uint64_t before_local = slice_value(h, local, 8), before_far = h.store.read(far, 8);
  uint64_t issued = h.far.aw_count;

  std::vector<AmoRequest> bad;
  auto add = [&](AmoRequest req) {
    req.tag = h.alloc_tag(req.id);
    fill(h, req);
    h.send(req);
    bad.push_back(req);
  };
  for (uint64_t chunk : {local, far}) {
    add(plain(kReqUnknown, chunk, ~0ull, 0, 6, 0));
    for (int op = kReqRead; op <= kReqReduce; ++op)
      add(atomic(op, kAmoAdd, kTypeU32, chunk, is_fence(op) ? 0 : 0xF, 0, kSemRelaxed, own, 0));
    for (int amo_op = 10; amo_op < 16; ++amo_op) add(atomic(kReqAtomic, amo_op, kTypeU32, chunk, 0xF, 0, 0, 1, 0));
    for (int type = 5; type < 8; ++type) add(atomic(kReqReduce, kAmoAdd, type, chunk, 0xF, 0, 0, 2, 0));
    add(atomic(kReqAtomic, kAmoMin, kTypeF32, chunk, 0xF, 0, 0, 3, 0));
    add(atomic(kReqReduce, kAmoExch, kTypeU32, chunk, 0xF, 0, 0, 3, 0));
    add(atomic(kReqReduce, kAmoCas, kTypeU64, chunk, 0xFF, 0, 0, 3, 0));
    add(atomic(kReqAtomic, kAmoAdd, kTypeU32, chunk, 0xF, 3, 0, 4, 0));
    add(atomic(kReqReduce, kAmoOr, kTypeU64, chunk, 0xFF, 3, kSemAcqRel, 4, 0));
    add(atomic(kReqAtomic, kAmoAdd, kTypeU32, chunk, 0, 0, 0, 5, 0));
    add(atomic(kReqAtomic, kAmoAdd, kTypeU32, chunk, 0x7, 0, 0, 5, 0));
    add(atomic(kReqReduce, kAmoAdd, kTypeU64, chunk, 0xF0, 0, 0, 5, 0));
  }
  for (auto& req : bad) answer_of(h, req, true, "refused");
  if (h.hung) return;

  h.set_control(false, 0);
  size_t sent_from = trace.sent.size();
  std::vector<AmoRequest> disabled;
  for (uint64_t chunk : {local, far})
    for (int op : {kReqAtomic, kReqReduce}) {
      auto req = atomic(op, kAmoAdd, kTypeU32, chunk, 0xF, 0, kSemRelaxed, 7, h.alloc_tag(7));
      fill(h, req);
      h.send(req);
      disabled.push_back(req);
    }
  AmoRequest read = send_plain(h, kReqRead, local, ~0ull, 0, 8);
  for (auto& req : disabled) answer_of(h, req, true, "CTRL.ENABLE 0");
  answer_of(h, read, false, "plain READ while disabled");
  if (!trace.find_sent(sent_from, kReqRead, 8, local)) TB_ERROR("plain READ while disabled never reached the slice port");
  h.set_control(true, 0);
  h.wait_idle();

  for (auto& item : trace.sent)
    if (item.req.id != 8)
      TB_ERROR("slice port: %s of id %d at %" PRIx64 " while only refused requests were sent", req_op_name(item.req.op),
               item.req.id, item.req.addr);
  if (h.far.aw_count != issued) TB_ERROR("%" PRIu64 " AXI atomics for refused requests", h.far.aw_count - issued);
  uint32_t refused = uint32_t(bad.size() + disabled.size());
  std::printf("%u requests refused\n", refused);
  expect_counter(h, BZM_AMO_CNT_REFUSED_OFFSET, refused, "CNT_REFUSED");
  for (uint32_t offset : {BZM_AMO_CNT_LOCAL_OFFSET, BZM_AMO_CNT_FAR_OFFSET, BZM_AMO_CNT_REDUCE_OFFSET,
                          BZM_AMO_CNT_BUF_HIT_OFFSET, BZM_AMO_CNT_BUF_MISS_OFFSET, BZM_AMO_CNT_FETCH_ERR_OFFSET})
    expect_counter(h, offset, 0, "a counter of performed atomics");
  expect_status(h, BZM_AMO_ERR_STATUS_REFUSED_MASK, "REFUSED");
  if (slice_value(h, local, 8) != before_local) TB_ERROR("refused requests changed the write-back chunk");
  if (h.store.read(far, 8) != before_far) TB_ERROR("refused requests changed memory");
  h.wait_idle();
}

// FAILED FETCH
// Per round, chunk C of a line is not buffered and its next fetch fails. While the slice holds
// every request, local atomics of both kinds on several lanes wait on the fetch: ATOMIC ADD on
// lanes 0, 3 and 7, REDUCE OR on the U64 lanes 4 and 5, ATOMIC CAS on lane 1, REDUCE INC on lane
// 2, and in the write-back round a relaxed ATOMIC MAX at DEVICE scope on lane 6, which is local
// there. In the write-through and streaming rounds, far DEVICE atomics (ATOMIC ADD on lane 0,
// REDUCE XOR on U64 lane 7) are held behind the fetch. After one failed fetch every local atomic
// is answered with error, zero data and no effect, each far atomic then goes to memory and
// returns the old values, CNT_FETCH_ERR counts one per round and the next atomic fetches C again.
AMO_TEST(amo_rules_fetch_error) {
  ready_setup(h);
  PortTrace trace(h);
  const int own = h.board.own_id;
  const int policies[] = {kPolicyWriteBack, kPolicyWriteThrough, kPolicyStreaming};
  uint32_t rounds = 0;

  for (int policy : policies) {
    uint64_t chunk = kRegionBase[policy] + 0x3000;
    bool with_far = policy != kPolicyWriteBack;
    fail_lines(h, chunk);
    h.slice.config.fetch_errors = 1;
    uint64_t before[16];
    for (int word = 0; word < 16; ++word) before[word] = slice_value(h, chunk + uint64_t(word) * 4, 4);
    uint64_t memory_lane0 = h.store.read(chunk, 4), memory_u64_7 = h.store.read(chunk + 56, 8);
    size_t sent_from = trace.sent.size();
    uint64_t issued = h.far.aw_count;
    ++rounds;

    h.slice.hold(true);
    std::vector<AmoRequest> local;
    local.push_back(lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, chunk, 0x89, 5, 0, kSemRelaxed, 1));
    local.push_back(lanes_atomic(h, kReqReduce, kAmoOr, kTypeU64, chunk, 0x30, 0xF0F0, 0, kSemRelaxed, 5));
    if (!run_until(h, [&] { return trace.offered(sent_from, kReqRead, own, chunk) != kNotSeen; }, 200, "fetch of C"))
      return;
    local.push_back(lanes_atomic(h, kReqAtomic, kAmoCas, kTypeU32, chunk, 0x2, 0x77, 0, kSemRelaxed, 9, before[1]));
    local.push_back(lanes_atomic(h, kReqReduce, kAmoInc, kTypeU32, chunk, 0x4, 0xFFFF, 0, kSemRelaxed, 13));
    std::vector<AmoRequest> far;
    if (with_far) {
      far.push_back(lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, chunk, 0x1, 0x10, 1, kSemRelaxed, 17));
      far.push_back(lanes_atomic(h, kReqReduce, kAmoXor, kTypeU64, chunk, 0x80, 0xFF, 1, kSemRelaxed, 21));
    }
    if (policy == kPolicyWriteBack)
      local.push_back(lanes_atomic(h, kReqAtomic, kAmoMax, kTypeU32, chunk, 0x40, 0xFFFFFFFF, 1, kSemRelaxed, 25));
    h.run(50);
    for (auto& req : local)
      if (accepted(h, req) == kNotSeen) TB_ERROR("round %u: %s id %d not accepted", rounds, req_op_name(req.op), req.id);
    if (h.far.aw_count != issued) TB_ERROR("round %u: far atomic issued while C is fetching", rounds);
    if (trace.find_sent(sent_from, kReqDrop, own, chunk)) TB_ERROR("round %u: drop of C while C is fetching", rounds);

    h.slice.hold(false);
    for (auto& req : local) answer_of(h, req, true, "local atomic behind the failed fetch");
    std::vector<AmoResponse> far_rsp;
    for (auto& req : far) far_rsp.push_back(answer_of(h, req, false, "far atomic held behind the failed fetch"));
    if (h.hung) return;
    h.wait_idle();

    size_t fetches = trace.count_sent(sent_from, kReqRead, own, chunk);
    std::printf("round %u (%s): %zu local atomics failed after %zu fetches, %zu far atomics performed\n", rounds,
                policy == kPolicyWriteBack ? "write-back" : policy == kPolicyWriteThrough ? "write-through" : "streaming",
                local.size(), fetches, far.size());
    if (fetches != 1) TB_ERROR("round %u: %zu fetches of C, expected one", rounds, fetches);
    if (trace.count_answers(0, kReqRead, own, chunk, true) != 1)
      TB_ERROR("round %u: the fetch of C was not answered with error by the slice model", rounds);
    if (with_far) {
      if (h.far.aw_count - issued != 2) TB_ERROR("round %u: %" PRIu64 " AXI atomics, expected 2", rounds, h.far.aw_count - issued);
      if (!far_rsp[0].error && bytes_value(far_rsp[0].data, chunk, 4) != memory_lane0)
        TB_ERROR("round %u: far ATOMIC returned %08" PRIx64 ", memory held %08" PRIx64, rounds,
                 bytes_value(far_rsp[0].data, chunk, 4), memory_lane0);
      if (h.store.read(chunk, 4) != uint32_t(memory_lane0 + 0x10))
        TB_ERROR("round %u: lane 0 in memory is %08" PRIx64 ", expected %08x", rounds, h.store.read(chunk, 4),
                 uint32_t(memory_lane0 + 0x10));
      if (h.store.read(chunk + 56, 8) != (memory_u64_7 ^ 0xFF)) TB_ERROR("round %u: U64 lane 7 in memory wrong", rounds);
    }
    expect_counter(h, BZM_AMO_CNT_FETCH_ERR_OFFSET, rounds, "CNT_FETCH_ERR");
    expect_status(h, BZM_AMO_ERR_STATUS_FETCH_ERR_MASK, "FETCH_ERR");

    // no effect of the failed ones: the slice's copy of every local lane is as before
    AmoResponse read;
    if (!h.read_chunk(30, chunk, &read)) return;
    if (read.error) TB_ERROR("round %u: plain READ of C answered with error", rounds);
    for (int word = 1; word < 14; ++word) {
      uint64_t value = bytes_value(read.data, chunk + uint64_t(word) * 4, 4);
      if (!read.error && value != before[word])
        TB_ERROR("round %u: word %d of C reads %08" PRIx64 " after the failed atomics, was %08" PRIx64, rounds, word,
                 value, before[word]);
    }

    // the entry was freed, so a new atomic fetches C again
    auto again = lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, chunk, 0x8, 1, 0, kSemRelaxed, 2);
    auto again_rsp = answer_of(h, again, false, "atomic after the failed fetch");
    if (bytes_value(again_rsp.data, chunk + 12, 4) != before[3])
      TB_ERROR("round %u: lane 3 returned %08" PRIx64 " after the failed fetch, expected %08" PRIx64, rounds,
               bytes_value(again_rsp.data, chunk + 12, 4), before[3]);
    if (trace.count_sent(sent_from, kReqRead, own, chunk) != 2)
      TB_ERROR("round %u: the atomic after the failed fetch did not fetch C again", rounds);
    h.wait_idle();
  }
  h.check_words_final(0);
}

// SLVERR AND DECERR ON FAR ATOMICS
// Far atomics of several kinds with an error forced on chosen lanes, beside one without errors:
// ATOMIC ADD on four lanes with SLVERR on lane 1, REDUCE ADD on two U64 lanes with DECERR on the
// second, ATOMIC CAS U64 with SLVERR, ATOMIC EXCH at DEVICE in a write-through region with
// DECERR, REDUCE INC with SLVERR, and an ATOMIC OR. Each failing request is answered with error
// and zero data, its other lanes keep their effect in memory and its failed lanes have none,
// every lane is issued once (no retry), and CNT_FAR_ERR counts the failed AXI atomics.
AMO_TEST(amo_rules_far_error) {
  ready_setup(h);
  const uint64_t base = kRegionBase[kPolicyUncached] + 0x4000;
  const uint64_t device = kRegionBase[kPolicyWriteThrough] + 0x4000;
  for (uint64_t chunk : {base, base + 0x80, base + 0x100, device, base + 0x180, base + 0x200}) h.board.error_lines.insert(chunk >> 7);
  uint64_t issued = h.far.aw_count;

  struct Case {
    AmoRequest req;
    std::vector<uint64_t> failing;  // lane addresses with an error
    bool error;
  };
  std::vector<Case> cases;
  auto lanes_of = [](const AmoRequest& req) {
    std::vector<uint64_t> addrs;
    for (int lane = 0; lane < req.lanes(); ++lane)
      if (req.lane_selected(lane)) addrs.push_back(req.addr + uint64_t(lane * type_bytes(req.amo_type)));
    return addrs;
  };
  std::map<uint64_t, uint64_t> before;
  auto snapshot = [&](const AmoRequest& req) {
    for (uint64_t addr : lanes_of(req)) before[addr] = h.store.read(addr, type_bytes(req.amo_type));
  };
  auto force = [&](uint64_t addr, int resp) { h.far.force_error(addr, resp); };

  // memory is read before the sends, since nothing touches these words meanwhile
  AmoRequest probe;
  probe = atomic(kReqAtomic, kAmoAdd, kTypeU32, base, 0xFFFF, 0, 0, 0, 0);
  snapshot(probe);
  force(base + 4, kRespSlvErr);
  cases.push_back({lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, base, 0xF, 3, 0, kSemRelaxed, 1), {base + 4}, true});
  probe = atomic(kReqReduce, kAmoAdd, kTypeU64, base + 0x80, 0xFFFF, 0, 0, 0, 0);
  snapshot(probe);
  force(base + 0x88, kRespDecErr);
  cases.push_back({lanes_atomic(h, kReqReduce, kAmoAdd, kTypeU64, base + 0x80, 0x3, 7, 0, kSemRelaxed, 5), {base + 0x88}, true});
  uint64_t cas_old = h.store.read(base + 0x100, 8);
  force(base + 0x100, kRespSlvErr);
  cases.push_back({lanes_atomic(h, kReqAtomic, kAmoCas, kTypeU64, base + 0x100, 0x1, 0x1234, 0, kSemRelaxed, 9, cas_old),
                   {base + 0x100}, true});
  before[base + 0x100] = cas_old;
  before[device + 8] = h.store.read(device + 8, 4);
  force(device + 8, kRespDecErr);
  cases.push_back({lanes_atomic(h, kReqAtomic, kAmoExch, kTypeU32, device, 0x4, 0xABCD, 1, kSemRelaxed, 13), {device + 8}, true});
  before[base + 0x180] = h.store.read(base + 0x180, 4);
  force(base + 0x180, kRespSlvErr);
  cases.push_back({lanes_atomic(h, kReqReduce, kAmoInc, kTypeU32, base + 0x180, 0x1, 100, 0, kSemRelaxed, 17), {base + 0x180}, true});
  probe = atomic(kReqAtomic, kAmoOr, kTypeU32, base + 0x200, 0x3, 0, 0, 0, 0);
  snapshot(probe);
  cases.push_back({lanes_atomic(h, kReqAtomic, kAmoOr, kTypeU32, base + 0x200, 0x1, 0x100, 0, kSemRelaxed, 21), {}, false});

  uint64_t lanes = 0;
  for (auto& c : cases) {
    auto rsp = answer_of(h, c.req, c.error, "far atomic");
    lanes += lanes_of(c.req).size();
    if (!c.error && c.req.op == kReqAtomic && bytes_value(rsp.data, c.req.addr, 4) != before[c.req.addr])
      TB_ERROR("ATOMIC OR without error returned %08" PRIx64 ", memory held %08" PRIx64, bytes_value(rsp.data, c.req.addr, 4),
               before[c.req.addr]);
  }
  if (h.hung) return;
  h.wait_idle();

  // memory: failed lanes unchanged, others applied once
  for (auto& c : cases) {
    int bytes = type_bytes(c.req.amo_type);
    for (uint64_t addr : lanes_of(c.req)) {
      bool failed = std::find(c.failing.begin(), c.failing.end(), addr) != c.failing.end();
      int lane = int((addr & 63) / uint64_t(bytes));
      uint64_t expected = failed ? before[addr]
                                 : amo_apply(c.req.amo_op, c.req.amo_type, before[addr], c.req.operand(lane),
                                             c.req.compare_value(lane));
      uint64_t now = h.store.read(addr, bytes);
      if (now != expected)
        TB_ERROR("%s %s lane at %" PRIx64 " (%s): memory holds %" PRIx64 ", expected %" PRIx64, req_op_name(c.req.op),
                 amo_op_name(c.req.amo_op), addr, failed ? "failed" : "OKAY", now, expected);
    }
  }
  std::printf("%" PRIu64 " AXI atomics for %" PRIu64 " lanes, %" PRIu64 " errors injected\n", h.far.aw_count - issued,
              lanes, h.far.errors_injected);
  if (h.far.aw_count - issued != lanes) TB_ERROR("%" PRIu64 " AXI atomics for %" PRIu64 " lanes: a lane was retried or lost",
                                                 h.far.aw_count - issued, lanes);
  if (h.far.errors_injected != 5) TB_ERROR("testbench: %" PRIu64 " errors injected, planned 5", h.far.errors_injected);
  expect_counter(h, BZM_AMO_CNT_FAR_ERR_OFFSET, 5, "CNT_FAR_ERR");
  expect_counter(h, BZM_AMO_CNT_FAR_OFFSET, uint32_t(lanes), "CNT_FAR");
  expect_status(h, BZM_AMO_ERR_STATUS_FAR_ERR_MASK, "FAR_ERR");

  // the chunk's slot was freed: a new far atomic on a failed lane sees it unchanged
  auto again = lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, base, 0x2, 1, 0, kSemRelaxed, 2);
  auto again_rsp = answer_of(h, again, false, "far atomic after SLVERR");
  if (bytes_value(again_rsp.data, base + 4, 4) != before[base + 4])
    TB_ERROR("far ATOMIC after SLVERR returned %08" PRIx64 ", expected %08" PRIx64, bytes_value(again_rsp.data, base + 4, 4),
             before[base + 4]);
  h.wait_idle();
  h.check_words_final(0);
}

// FAILED DROP
// Chunk D of a write-through line is dirty in the buffer after a local DIE atomic. While the
// slice holds every request, three far DEVICE atomics of D (ATOMIC ADD, REDUCE AND, ATOMIC CAS)
// wait for D's drop, and a local DIE ATOMIC and a plain READ of D's line are held behind the far
// slot. The drop fails: the three far atomics are answered with error and zero data, issue no AXI
// atomic and leave memory unchanged; ERR_STATUS.DROP_ERR is set. The local ATOMIC and the READ
// are not among the failed, and a far atomic after the failure is performed.
AMO_TEST(amo_rules_drop_error) {
  ready_setup(h);
  PortTrace trace(h);
  const int own = h.board.own_id;
  const uint64_t chunk = kRegionBase[kPolicyWriteThrough] + 0x5000;
  fail_lines(h, chunk);
  auto warm = lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, chunk, 0x1, 1, 0, kSemRelaxed, 40);
  auto warm_rsp = answer_of(h, warm, false, "local atomic that dirties D");
  uint32_t lane0 = uint32_t(bytes_value(warm_rsp.data, chunk, 4) + 1);
  h.wait_idle();
  uint64_t memory_lane4 = h.store.read(chunk + 16, 4), memory_lane5 = h.store.read(chunk + 20, 4);
  uint64_t memory_u64 = h.store.read(chunk + 48, 8);
  uint64_t issued = h.far.aw_count;
  size_t sent_from = trace.sent.size();
  h.slice.config.drop_error = 1.0;

  h.slice.hold(true);
  std::vector<AmoRequest> far;
  far.push_back(lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, chunk, 0x30, 9, 1, kSemRelaxed, 1));
  far.push_back(lanes_atomic(h, kReqReduce, kAmoAnd, kTypeU32, chunk, 0x20, 0, 2, kSemRelaxed, 5));
  far.push_back(lanes_atomic(h, kReqAtomic, kAmoCas, kTypeU64, chunk, 0x40, 7, 1, kSemRelaxed, 9, memory_u64));
  auto local = lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, chunk, 0x1, 2, 0, kSemRelaxed, 13);
  AmoRequest read = send_plain(h, kReqRead, chunk + 64, ~0ull, 0, 17);
  h.run(80);
  h.slice.hold(false);
  for (auto& req : far) answer_of(h, req, true, "far atomic waiting for the failed drop");
  auto local_rsp = answer_of(h, local, false, "local atomic held behind the far slot");
  answer_of(h, read, false, "plain READ held behind the far slot");
  if (h.hung) return;
  h.wait_idle();

  const PortTrace::Item* drop = trace.find_answer(sent_from, kReqDrop, own, chunk);
  std::printf("drop of D %s; %" PRIu64 " AXI atomics; local ATOMIC returned %08" PRIx64 "\n",
              drop ? (drop->rsp.error ? "answered with error" : "answered OKAY") : "not answered",
              h.far.aw_count - issued, bytes_value(local_rsp.data, chunk, 4));
  if (!drop || !drop->rsp.error) TB_ERROR("testbench: the drop of D was not answered with error");
  if (!trace.find_sent(sent_from, kReqWrite, own, chunk)) TB_ERROR("dirty bytes of D not written before its drop");
  if (h.far.aw_count != issued) TB_ERROR("%" PRIu64 " AXI atomics behind a failed drop", h.far.aw_count - issued);
  if (h.store.read(chunk + 16, 4) != memory_lane4 || h.store.read(chunk + 20, 4) != memory_lane5 ||
      h.store.read(chunk + 48, 8) != memory_u64)
    TB_ERROR("a far atomic behind the failed drop reached memory");
  if (bytes_value(local_rsp.data, chunk, 4) != lane0)
    TB_ERROR("local ATOMIC after the failed drop returned %08" PRIx64 ", expected %08x", bytes_value(local_rsp.data, chunk, 4),
             lane0);
  expect_status(h, BZM_AMO_ERR_STATUS_DROP_ERR_MASK, "DROP_ERR");
  expect_counter(h, BZM_AMO_CNT_FAR_OFFSET, 0, "CNT_FAR");

  h.slice.config.drop_error = 0;
  auto again = lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, chunk, 0x10, 9, 1, kSemRelaxed, 21);
  auto again_rsp = answer_of(h, again, false, "far atomic after the failed drop");
  if (bytes_value(again_rsp.data, chunk + 16, 4) != memory_lane4)
    TB_ERROR("far ATOMIC after the failed drop returned %08" PRIx64 ", memory held %08" PRIx64,
             bytes_value(again_rsp.data, chunk + 16, 4), memory_lane4);
  h.wait_idle();
  h.check_words_final(0);
}

// FAILED RELEASES
// A write of the unit's dirty bytes of write-through chunk W fails at memory, so the unit's next
// own RELEASE is answered with error. Cases, each after a local DIE atomic dirties W again: a
// plain RELEASE at DEVICE, a plain RELEASE at SYSTEM, a local ATOMIC with RELEASE at SYSTEM on a
// write-back chunk and a far REDUCE with ACQ_REL at DEVICE. Each is answered with error and zero
// data, the atomics have no effect, and CNT_REL_ERR counts each own release. Last, a requester's
// own write-through WRITE fails at memory, so the slice answers its RELEASE with error: its DIE
// ATOMIC with RELEASE semantics fails without effect and its plain DIE RELEASE carries the
// slice's error, while CNT_REL_ERR does not move.
AMO_TEST(amo_rules_release_error) {
  ready_setup(h);
  PortTrace trace(h);
  const int own = h.board.own_id;
  const uint64_t dirty = kRegionBase[kPolicyWriteThrough] + 0x6000;
  const uint64_t local = kRegionBase[kPolicyWriteBack] + 0x6000;
  const uint64_t far = kRegionBase[kPolicyWriteThrough] + 0x6400;
  h.board.fence_errors_allowed = true;
  for (uint64_t chunk : {local, far}) h.board.error_lines.insert(chunk >> 7);
  h.slice.config.error_lines.insert(dirty >> 7);
  h.slice.config.write_error = 1.0;
  uint64_t before_local = slice_value(h, local, 4);
  uint64_t before_far = h.store.read(far + 4, 4);
  auto touch = lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, local, 0x1, 0, 0, kSemRelaxed, 45);
  answer_of(h, touch, false, "atomic that buffers the write-back chunk");

  struct Case {
    const char* name;
    int op;
    int scope;
    int sem;
  };
  const Case cases[] = {{"plain RELEASE at DEVICE", kReqRelease, 1, 0},
                        {"plain RELEASE at SYSTEM", kReqRelease, 2, 0},
                        {"local ATOMIC with RELEASE at SYSTEM", kReqAtomic, 2, kSemRelease},
                        {"far REDUCE with ACQ_REL at DEVICE", kReqReduce, 1, kSemAcqRel}};
  uint32_t failed = 0;
  for (const Case& c : cases) {
    auto warm = lanes_atomic(h, kReqReduce, kAmoAdd, kTypeU32, dirty, 0x1, 1, 0, kSemRelaxed, 40);
    answer_of(h, warm, false, "local REDUCE that dirties W");
    h.wait_idle();
    size_t sent_from = trace.sent.size(), answered_from = trace.answered.size();
    uint64_t issued = h.far.aw_count;
    AmoRequest req;
    if (c.op == kReqRelease) {
      req = send_plain(h, kReqRelease, 0, 0, c.scope, 20);
    } else if (c.op == kReqAtomic) {
      req = lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, local, 0x1, 5, c.scope, c.sem, 24);
    } else {
      req = lanes_atomic(h, kReqReduce, kAmoAdd, kTypeU32, far, 0x2, 5, c.scope, c.sem, 28);
    }
    answer_of(h, req, true, c.name);
    h.wait_idle();
    ++failed;
    const PortTrace::Item* write = trace.find_sent(sent_from, kReqWrite, own, dirty);
    const PortTrace::Item* own_release = trace.find_answer(answered_from, kReqRelease, own);
    std::printf("%s: own WRITE of W %s, own RELEASE %s\n", c.name, write ? "sent" : "not sent",
                own_release ? (own_release->rsp.error ? "answered with error" : "answered OKAY") : "not answered");
    if (!write) TB_ERROR("%s: dirty bytes of W not written", c.name);
    if (!own_release || !own_release->rsp.error || own_release->req.scope != c.scope)
      TB_ERROR("%s: no own RELEASE at the scope answered with error", c.name);
    if (c.op == kReqReduce && h.far.aw_count != issued) TB_ERROR("%s: far atomic issued after its release failed", c.name);
    expect_counter(h, BZM_AMO_CNT_REL_ERR_OFFSET, failed, "CNT_REL_ERR");
    expect_status(h, BZM_AMO_ERR_STATUS_REL_ERR_MASK, "REL_ERR");
  }
  AmoResponse local_read;
  if (!h.read_chunk(36, local, &local_read)) return;
  if (bytes_value(local_read.data, local, 4) != before_local) TB_ERROR("the failed local ATOMIC had an effect");
  if (h.store.read(far + 4, 4) != before_far) TB_ERROR("the failed far REDUCE had an effect");

  // the requester's own release fails
  const uint64_t mine = kRegionBase[kPolicyWriteThrough] + 0x6800;
  h.slice.config.error_lines.insert(mine >> 7);
  h.board.error_lines.insert(mine >> 7);
  for (int round = 0; round < 2; ++round) {
    AmoRequest write = send_plain(h, kReqWrite, mine, 0xFF00ull << (16 * round), 0, 32);
    answer_of(h, write, false, "write-through WRITE that fails at memory");
    AmoRequest req = round == 0 ? lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, local, 0x1, 7, 0, kSemRelease, 32)
                                : send_plain(h, kReqRelease, 0, 0, 0, 32);
    answer_of(h, req, true, round == 0 ? "ATOMIC whose requester's RELEASE fails" : "plain RELEASE the slice fails");
  }
  h.wait_idle();
  expect_counter(h, BZM_AMO_CNT_REL_ERR_OFFSET, failed, "CNT_REL_ERR after the requester's failed releases");
  if (!h.read_chunk(36, local, &local_read)) return;
  if (bytes_value(local_read.data, local, 4) != before_local)
    TB_ERROR("the ATOMIC whose requester's RELEASE failed had an effect");
  h.slice.config.write_error = 0;
  h.wait_idle();
}

// PASS-THROUGH TIMING
// Phase 1, idle unit, slice answering in order: each of READ, WRITE, DROP, ACQUIRE and RELEASE
// at DIE, DEVICE and SYSTEM, one at a time. Each reaches the slice port in the first or second
// cycle after its acceptance, and its answer goes upstream in the cycle after the slice offered
// it. A RELEASE wider than DIE is excepted on the way in: the unit's own RELEASE at its scope goes
// first, and the passed RELEASE follows it.
// Phase 2, atomics in progress: dirty write-back chunks in the buffer and far atomics held at
// memory. A back-to-back stream of the same ops to other lines, from other requesters, keeps
// both bounds and acceptance order; wide RELEASEs are sent alone, and their answer goes upstream
// in the cycle after the later of the two release answers. Then a READ to a line with a dirty
// chunk waits for the unit's write of the chunk to be answered, and a READ to a line in far hold
// waits for the far atomics.
// Phase 3, requests queued behind a DEVICE or SYSTEM RELEASE that must write a dirty
// write-through chunk: the own WRITE, the own RELEASE and the passed RELEASE reach the slice port
// in that order, the requests behind follow in acceptance order, the port takes no third request
// before the own RELEASE is sent, a request taken after that reaches the slice port in the first
// or second cycle after its acceptance, and each answer goes upstream in the cycle after the
// slice's.
AMO_TEST(amo_rules_pass_latency) {
  ready_setup(h);
  h.apb_write(BZM_AMO_AGE_LIMIT_OFFSET, 0);
  PortTrace trace(h);
  const int own = h.board.own_id;
  h.run(20);

  PassClock clock(h, trace);
  auto timing_of = [&](const AmoRequest& req, size_t sent_from, size_t answered_from) {
    return clock.timing(req, sent_from, answered_from);
  };
  auto check_in = [&](const char* phase, const AmoRequest& req, const PassClock::Timing& t) { clock.check_in(phase, req, t); };
  auto check_out = [&](const char* phase, const AmoRequest& req, const PassClock::Timing& t) { clock.check_out(phase, req, t); };
  const int ops[] = {kReqRead, kReqWrite, kReqDrop, kReqAcquire, kReqRelease};

  // PHASE 1: IDLE
  h.slice.config.fixed = true;
  int line = 0;
  for (int scope = 0; scope < 3; ++scope)
    for (int op : ops) {
      h.wait_idle();
      size_t sent_from = trace.sent.size(), answered_from = trace.answered.size();
      uint64_t addr = is_fence(op) ? 0 : kRegionBase[line % 4] + 0x7000 + uint64_t(line) * 0x80;
      ++line;
      AmoRequest req = send_plain(h, op, addr, is_fence(op) ? 0 : ~0ull, scope, 3);
      if (!h.wait_response(req.id, req.tag)) return;
      PassClock::Timing t = timing_of(req, sent_from, answered_from);
      std::printf("idle: %-7s at %-6s a+%" PRId64 " in, s+%" PRId64 " out\n", req_op_name(op), scope_name(scope),
                  t.port - t.accept, t.upstream - t.slice_answer);
      if (op == kReqRelease && scope > 0) {
        int64_t own_release = trace.offered(sent_from, kReqRelease, own, ~0ull, scope);
        if (own_release == kNotSeen || t.port == kNotSeen || own_release >= t.port)
          TB_ERROR("idle: RELEASE at %s: own RELEASE in cycle %" PRId64 ", passed RELEASE in cycle %" PRId64
                   ", expected the own one first", scope_name(scope), own_release, t.port);
      } else {
        check_in("idle", req, t);
      }
      check_out("idle", req, t);
    }
  h.slice.config.fixed = false;
  h.wait_idle();

  // PHASE 2: ATOMICS IN PROGRESS
  const uint64_t buffered = kRegionBase[kPolicyWriteBack] + 0x7800;
  const uint64_t far = kRegionBase[kPolicyUncached] + 0x7800;
  for (int k = 0; k < 4; ++k) {
    auto warm = lanes_atomic(h, kReqReduce, kAmoAdd, kTypeU32, buffered + uint64_t(k) * 0x100, 0x1, 1, 0, kSemRelaxed, 60);
    answer_of(h, warm, false, "REDUCE that dirties a write-back chunk");
  }
  h.far.hold(true);
  std::vector<AmoRequest> far_atomics;
  for (int k = 0; k < 3; ++k)
    far_atomics.push_back(lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, far + uint64_t(k) * 0x100, 0x3, 1, 0, kSemRelaxed, 61));
  if (!run_until(h, [&] { return h.far.aw_count >= 6; }, 500, "AW of the held far atomics")) return;
  h.run(10);

  size_t sent_from = trace.sent.size(), answered_from = trace.answered.size();
  std::vector<AmoRequest> stream;
  int id = 4;
  for (int round = 0; round < 2; ++round)
    for (int scope = 0; scope < 3; ++scope)
      for (int op : ops) {
        if (op == kReqRelease && scope > 0) continue;
        uint64_t addr = is_fence(op) ? 0 : kRegionBase[line % 4] + 0x8000 + uint64_t(line) * 0x80;
        ++line;
        stream.push_back(send_plain(h, op, addr, is_fence(op) ? 0 : 0xFFFF0000FFFFull, scope, id));
        id = id % 50 + 4;
      }
  for (auto& req : stream)
    if (!h.wait_response(req.id, req.tag)) return;
  int64_t previous_accept = kNotSeen, previous_port = kNotSeen;
  int back_to_back = 0;
  for (auto& req : stream) {
    PassClock::Timing t = timing_of(req, sent_from, answered_from);
    check_in("atomics in progress", req, t);
    check_out("atomics in progress", req, t);
    if (previous_port != kNotSeen && t.port <= previous_port)
      TB_ERROR("atomics in progress: %s of id %d at the slice port out of acceptance order", req_op_name(req.op), req.id);
    back_to_back += previous_accept != kNotSeen && t.accept == previous_accept + 1;
    previous_accept = t.accept;
    previous_port = t.port;
  }
  std::printf("atomics in progress: %zu passed requests, %d accepted right after the one ahead\n", stream.size(), back_to_back);
  if (back_to_back < int(stream.size()) - 3) TB_ERROR("atomics in progress: the stream was not accepted back to back");
  for (int scope = 1; scope < 3; ++scope) {
    size_t wide_sent = trace.sent.size(), wide_answered = trace.answered.size();
    AmoRequest wide = send_plain(h, kReqRelease, 0, 0, scope, 57);
    if (!h.wait_response(wide.id, wide.tag)) return;
    PassClock::Timing t = timing_of(wide, wide_sent, wide_answered);
    int64_t own_answer = kNotSeen;
    if (const PortTrace::Item* item = trace.find_answer(wide_sent, kReqRelease, own, ~0ull, scope)) own_answer = int64_t(item->cycle);
    std::printf("atomics in progress: RELEASE at %s a+%" PRId64 " in, own RELEASE answered in %" PRId64
                ", passed answered in %" PRId64 ", upstream in %" PRId64 "\n", scope_name(scope), t.port - t.accept,
                own_answer, t.slice_answer, t.upstream);
    if (own_answer == kNotSeen) TB_ERROR("RELEASE at %s: no own RELEASE answered", scope_name(scope));
    // the answer waits for both releases
    PassClock::Timing last = t;
    last.slice_answer = std::max(t.slice_answer, own_answer);
    check_out("atomics in progress", wide, last);
  }
  // requests that meet atomics in progress are held
  size_t meet_from = trace.sent.size(), meet_answered = trace.answered.size();
  AmoRequest meet_dirty = send_plain(h, kReqRead, buffered + 0x100, ~0ull, 0, 62);
  AmoRequest meet_far = send_plain(h, kReqRead, far + 0x40, ~0ull, 0, 58);
  h.run(100);
  if (trace.find_sent(meet_from, kReqRead, 58, far + 0x40)) TB_ERROR("READ of a line in far hold passed");
  h.far.hold(false);
  for (auto& req : far_atomics) answer_of(h, req, false, "far atomic");
  answer_of(h, meet_dirty, false, "READ of a dirty chunk's line");
  answer_of(h, meet_far, false, "READ of a line in far hold");
  if (h.hung) return;
  int64_t write_answer = kNotSeen;
  if (const PortTrace::Item* item = trace.find_answer(meet_answered, kReqWrite, own, buffered + 0x100)) write_answer = int64_t(item->cycle);
  int64_t dirty_read = trace.offered(meet_from, kReqRead, 62, buffered + 0x100);
  std::printf("READ of a dirty chunk's line at the slice port in cycle %" PRId64 ", own WRITE answered in %" PRId64 "\n",
              dirty_read, write_answer);
  if (write_answer == kNotSeen || dirty_read == kNotSeen || dirty_read <= write_answer)
    TB_ERROR("READ of a dirty chunk's line reached the slice port in cycle %" PRId64 ", not after the own WRITE's answer in %" PRId64,
             dirty_read, write_answer);
  h.wait_idle();

  // PHASE 3: BEHIND A WIDE RELEASE
  h.slice.config.latency_min = 20;
  h.slice.config.latency_max = 30;
  for (int scope = 1; scope < 3; ++scope) {
    const uint64_t written = kRegionBase[kPolicyWriteThrough] + 0x7C00 + uint64_t(scope) * 0x100;
    const uint64_t lines = 0xF000 + uint64_t(scope) * 0x200;
    auto warm = lanes_atomic(h, kReqReduce, kAmoAdd, kTypeU32, written, 0x1, 1, 0, kSemRelaxed, 60);
    answer_of(h, warm, false, "REDUCE that dirties a write-through chunk");
    h.wait_idle();
    sent_from = trace.sent.size();
    answered_from = trace.answered.size();
    AmoRequest wide = send_plain(h, kReqRelease, 0, 0, scope, 40);
    std::vector<AmoRequest> behind;
    behind.push_back(send_plain(h, kReqRead, kRegionBase[kPolicyWriteBack] + lines, ~0ull, 0, 41));
    behind.push_back(send_plain(h, kReqWrite, kRegionBase[kPolicyStreaming] + lines, 0xFF, 1, 42));
    behind.push_back(send_plain(h, kReqAcquire, 0, 0, 0, 43));
    behind.push_back(send_plain(h, kReqDrop, kRegionBase[kPolicyUncached] + lines, ~0ull, 2, 44));
    behind.push_back(send_plain(h, kReqRelease, 0, 0, 0, 45));
    if (!h.wait_response(wide.id, wide.tag)) return;
    for (auto& req : behind)
      if (!h.wait_response(req.id, req.tag)) return;
    PassClock::Timing w = timing_of(wide, sent_from, answered_from);
    const PortTrace::Item* own_write = trace.find_sent(sent_from, kReqWrite, own, written);
    int64_t own_release = trace.offered(sent_from, kReqRelease, own, ~0ull, scope);
    std::printf("behind a RELEASE at %s: accepted in %" PRId64 ", own WRITE in %" PRId64 ", own RELEASE in %" PRId64
                ", passed in %" PRId64 "\n", scope_name(scope), w.accept, own_write ? int64_t(own_write->cycle) : kNotSeen,
                own_release, w.port);
    if (!own_write || own_release == kNotSeen || own_release <= int64_t(own_write->cycle) || w.port <= own_release)
      TB_ERROR("RELEASE at %s: expected the own WRITE, the own RELEASE and then the passed RELEASE at the slice port",
               scope_name(scope));
    previous_port = w.port;
    for (size_t k = 0; k < behind.size(); ++k) {
      PassClock::Timing t = timing_of(behind[k], sent_from, answered_from);
      std::printf("  %-7s behind it: accepted a+%" PRId64 " after the RELEASE, at the slice port %+" PRId64
                  " after the RELEASE, s+%" PRId64 " out\n", req_op_name(behind[k].op), t.accept - w.accept,
                  t.port - w.port, t.upstream - t.slice_answer);
      if (t.port == kNotSeen || t.port <= previous_port)
        TB_ERROR("behind a RELEASE at %s: %s not at the slice port after the request ahead of it", scope_name(scope),
                 req_op_name(behind[k].op));
      // The RELEASE holds the head of the stage until it sends its own RELEASE, and the request
      // behind it the second place, so a third is taken no earlier.
      if (k >= 1 && t.accept != kNotSeen && own_release != kNotSeen && t.accept < own_release)
        TB_ERROR("behind a RELEASE at %s: %s accepted in cycle %" PRId64 " while the RELEASE and the request behind it "
                 "held the stage", scope_name(scope), req_op_name(behind[k].op), t.accept);
      // a request taken once the RELEASE has left the stage is timed as any other
      if (k >= 1) check_in("behind a wide RELEASE", behind[k], t);
      check_out("behind a wide RELEASE", behind[k], t);
      previous_port = t.port;
    }
    h.wait_idle();
  }
  std::printf("%d requests checked on the way in, %d on the way out\n", clock.checked_in, clock.checked_out);
  h.wait_idle();
  h.check_words_final(0);
}

// PASS-THROUGH BESIDE THE UNIT'S OWN REQUESTS
// Back-to-back plain requests of every op at DIE and DEVICE scope (wide RELEASEs left out), each
// to a line no atomic uses, while the unit sends its own requests to the slice: a plain READ to
// a line with a dirty write-back chunk makes it write the chunk, an ATOMIC to a chunk not
// buffered makes it fetch, and a far DEVICE ATOMIC of a write-through chunk makes it drop the
// chunk. These three meet atomics and are not timed. Every other request of the stream reaches
// the slice port in acceptance order, in the first or second cycle after its acceptance, and up to
// a cycle later for each own write, fetch or drop that the port took while passed requests waited.
// Its answer goes upstream in the cycle after the slice offered it, unless another response took
// the port or the slice answered an own fetch in the cycle before.
AMO_TEST(amo_rules_pass_beside_own) {
  ready_setup(h);
  h.apb_write(BZM_AMO_AGE_LIMIT_OFFSET, 0);
  PortTrace trace(h);
  PassClock clock(h, trace);
  const uint64_t buffered = kRegionBase[kPolicyWriteBack] + 0x6000;
  for (int k = 0; k < 2; ++k) {
    auto warm = lanes_atomic(h, kReqReduce, kAmoAdd, kTypeU32, buffered + uint64_t(k) * 0x100, 0x1, 1, 0, kSemRelaxed, 60);
    answer_of(h, warm, false, "REDUCE that dirties a write-back chunk");
  }
  h.wait_idle();

  for (int round = 0; round < 2; ++round) {
    size_t sent_from = trace.sent.size(), answered_from = trace.answered.size();
    std::vector<AmoRequest> stream, meeting;
    int n = 0;
    for (int repeat = 0; repeat < 3; ++repeat)
      for (int scope = 0; scope < 2; ++scope)
        for (int op : {kReqRead, kReqWrite, kReqDrop, kReqAcquire, kReqRelease}) {
          if (op == kReqRelease && scope > 0) continue;
          if (n == 3) meeting.push_back(send_plain(h, kReqRead, buffered + uint64_t(round) * 0x100, ~0ull, 0, 61));
          if (n == 9)
            meeting.push_back(lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32,
                                           kRegionBase[kPolicyWriteBack] + 0x6800 + uint64_t(round) * 0x100, 0x1, 1, 0,
                                           kSemRelaxed, 62));
          if (n == 15)
            meeting.push_back(lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32,
                                           kRegionBase[kPolicyWriteThrough] + 0x6800 + uint64_t(round) * 0x100, 0x1, 1, 1,
                                           kSemRelaxed, 59));
          uint64_t addr = is_fence(op) ? 0 : kRegionBase[n % 4] + 0xE000 + uint64_t(round * 40 + n) * 0x80;
          stream.push_back(send_plain(h, op, addr, is_fence(op) ? 0 : ~0ull, scope, 1 + n));
          ++n;
        }
    for (auto& req : stream)
      if (!h.wait_response(req.id, req.tag)) return;
    for (auto& req : meeting) {
      answer_of(h, req, false, "request that meets an atomic");
      std::printf("round %d: %s of id %d meets an atomic: accepted in cycle %" PRId64 ", answered in %" PRIu64 "\n", round,
                  req_op_name(req.op), req.id, accepted(h, req), h.answer_cycle[AmoHarness::key(req.id, req.tag)]);
    }
    if (h.hung) return;

    int64_t previous_port = kNotSeen, last_port = kNotSeen, busy_from = kNotSeen;
    for (auto& req : stream) {
      PassClock::Timing t = clock.timing(req, sent_from, answered_from);
      if (last_port == kNotSeen || t.accept >= last_port) busy_from = t.accept;
      last_port = std::max(last_port, t.port);
      clock.check_in("beside own requests", req, t, busy_from);
      clock.check_out("beside own requests", req, t);
      if (previous_port != kNotSeen && t.port <= previous_port)
        TB_ERROR("beside own requests: %s of id %d at the slice port out of acceptance order", req_op_name(req.op), req.id);
      previous_port = t.port;
    }
    int own_requests = 0;
    for (size_t k = sent_from; k < trace.sent.size(); ++k) own_requests += trace.sent[k].req.id == h.board.own_id;
    std::printf("round %d: %zu passed requests timed, %d own requests at the slice port meanwhile\n", round, stream.size(),
                own_requests);
    if (own_requests < 3) TB_ERROR("testbench: round %d made only %d own requests", round, own_requests);
    h.wait_idle();
  }
  h.check_words_final(0);
}

// DATA OF PASSED REQUESTS
// Passed READs of every policy and scope, answered OKAY or with error and non-zero data by the
// slice, while ATOMICs with return on other chunks put old values on the response port in the
// cycles around them. Then every plain op at the reserved scope, which the slice fails, READs and
// WRITEs with an empty mask, a passed DROP the slice fails and a DIE RELEASE of a requester
// whose write failed at memory. Every answer upstream carries the slice's error flag, an error
// answer zero data, an OKAY READ_DATA the slice's data and any other response zero data, and
// every one of these requests reached the slice port.
AMO_TEST(amo_rules_rsp_data) {
  ready_setup(h);
  PortTrace trace(h);
  h.slice.config.read_error = 0.5;
  h.slice.config.read_error_data = 0xC3;
  h.board.fence_errors_allowed = true;
  const uint64_t hot = kRegionBase[kPolicyWriteBack] + 0xA000;

  struct Sent {
    AmoRequest req;
    size_t from;
    AmoResponse up;
  };
  std::vector<Sent> passed;
  auto pass = [&](int op, uint64_t addr, uint64_t mask, int scope, int id) {
    size_t from = trace.sent.size();
    passed.push_back({send_plain(h, op, addr, mask, scope, id), from, AmoResponse()});
  };
  // answers are kept at once, since a tag can be used again once answered
  auto collect = [&](size_t from) {
    for (size_t k = from; k < passed.size(); ++k)
      if (!h.wait_response(passed[k].req.id, passed[k].req.tag, &passed[k].up)) return false;
    return true;
  };
  int id = 1;
  for (int round = 0; round < 4; ++round)
    for (int policy = 0; policy < 4; ++policy)
      for (int scope = 0; scope < 3; ++scope) {
        uint64_t chunk = kRegionBase[policy] + 0xA400 + uint64_t(round * 12 + policy * 3 + scope) * 0x80;
        fail_lines(h, chunk);
        pass(kReqRead, chunk, round == 3 ? 0x00FF00FF00FF00FFull : ~0ull, scope, id);
        lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, hot, 1u << (id % 16), 1, 0, kSemRelaxed, 62 - id % 8);
        id = id % 40 + 1;
      }
  if (!collect(0)) return;
  h.wait_idle();
  h.slice.config.read_error = 0;

  size_t special = passed.size();
  const uint64_t reserved = kRegionBase[kPolicyWriteThrough] + 0xB400;
  for (int op : {kReqRead, kReqWrite, kReqDrop, kReqAcquire, kReqRelease}) {
    h.board.error_lines.insert(reserved >> 7);
    h.slice.config.read_error_data = 0x5A;
    pass(op, is_fence(op) ? 0 : reserved, is_fence(op) ? 0 : ~0ull, 3, 44);
  }
  pass(kReqRead, kRegionBase[kPolicyWriteBack] + 0xB800, 0, 0, 45);
  pass(kReqWrite, kRegionBase[kPolicyWriteBack] + 0xB800, 0, 0, 46);
  const uint64_t dropped = kRegionBase[kPolicyWriteThrough] + 0xBC00;
  fail_lines(h, dropped);
  h.slice.config.drop_error = 1.0;
  pass(kReqDrop, dropped, ~0ull, 0, 47);
  if (!collect(special)) return;
  h.slice.config.drop_error = 0;
  const uint64_t failing = kRegionBase[kPolicyWriteThrough] + 0xBE00;
  fail_lines(h, failing);
  h.slice.config.write_error = 1.0;
  AmoRequest write = send_plain(h, kReqWrite, failing, 0xF0, 0, 48);
  answer_of(h, write, false, "write-through WRITE");
  pass(kReqRelease, 0, 0, 0, 48);
  if (!collect(passed.size() - 1)) return;
  h.slice.config.write_error = 0;
  h.wait_idle();

  int errors = 0, reads = 0;
  for (size_t k = 0; k < passed.size(); ++k) {
    const AmoRequest& req = passed[k].req;
    uint64_t addr = is_fence(req.op) ? ~0ull : req.addr;
    const PortTrace::Item* sent = trace.find_sent(passed[k].from, req.op, req.id, addr, req.scope);
    const PortTrace::Item* answer = trace.find_answer(0, req.op, req.id, addr, req.scope);
    if (!sent || sent->req.mask != req.mask) {
      TB_ERROR("%s at %s of id %d mask %016" PRIx64 " did not reach the slice port unchanged", req_op_name(req.op),
               scope_name(req.scope), req.id, req.mask);
      continue;
    }
    if (!answer) {
      TB_ERROR("%s at %s of id %d: no answer of the slice", req_op_name(req.op), scope_name(req.scope), req.id);
      continue;
    }
    const AmoResponse& up = passed[k].up;
    bool expect_error = answer->rsp.error;
    errors += expect_error;
    reads += req.op == kReqRead && !expect_error;
    if (up.error != expect_error)
      TB_ERROR("%s at %s of id %d: the slice answered %s, upstream %s", req_op_name(req.op), scope_name(req.scope), req.id,
               expect_error ? "with error" : "OKAY", up.error ? "with error" : "OKAY");
    if (up.op != answer->rsp.op)
      TB_ERROR("%s of id %d: response op %d upstream, %d from the slice", req_op_name(req.op), req.id, up.op, answer->rsp.op);
    bool slice_data = req.op == kReqRead && !up.error;
    for (int b = 0; b < kAmoChunkBytes; ++b) {
      uint8_t expected = slice_data ? answer->rsp.data[b] : 0;
      if (up.data[b] != expected) {
        TB_ERROR("%s at %s of id %d (%s): byte %d upstream is %02x, expected %02x", req_op_name(req.op), scope_name(req.scope),
                 req.id, up.error ? "error" : "OKAY", b, up.data[b], expected);
        break;
      }
    }
  }
  std::printf("%zu passed requests: %d answered with error, %d READs with data\n", passed.size(), errors, reads);
  if (errors < 10 || reads < 10) TB_ERROR("testbench: too few errors (%d) or good reads (%d) to check", errors, reads);
  expect_counter(h, BZM_AMO_CNT_REFUSED_OFFSET, 0, "CNT_REFUSED");
  h.wait_idle();
}

// CNT_FAR_ERR CLEARED RIGHT AFTER AN ERROR
// A REDUCE of one lane is answered with SLVERR on B, its only response. A CNT_CTRL clear whose
// access phase comes 2 to 6 cycles after that B drops the error, which happened before the access
// phase, so CNT_FAR_ERR reads 0 once the unit is idle.
AMO_TEST(amo_rules_far_error_clear) {
  ready_setup(h);
  std::vector<uint64_t> completions;  // cycle of the last response of each AXI atomic
  uint64_t completed_seen = h.far.completed;
  h.tick_hook = [&](uint64_t cycle) {
    for (; completed_seen < h.far.completed; ++completed_seen) completions.push_back(cycle);
  };
  const uint64_t calibration = kRegionBase[kPolicyUncached] + 0xB000;
  h.board.error_lines.insert(calibration >> 7);
  for (int trial = 0; trial < 5 && !h.hung; ++trial) {
    uint64_t lane = calibration + uint64_t(trial) * 4;
    h.far.force_error(lane, kRespSlvErr);
    size_t done_from = completions.size();
    auto req = lanes_atomic(h, kReqReduce, kAmoAdd, kTypeU32, calibration, 1u << trial, 1, 0, kSemRelaxed, 30);
    if (!run_until(h, [&] { return completions.size() > done_from; }, 2000, "B of the REDUCE")) return;
    int64_t event = int64_t(completions[done_from]);
    h.run(uint64_t(trial));
    int64_t access = int64_t(h.cycle) + 1;
    h.apb_write(BZM_AMO_CNT_CTRL_OFFSET, BZM_AMO_CNT_CTRL_CLEAR_MASK);
    answer_of(h, req, true, "REDUCE with SLVERR");
    h.wait_idle();
    uint32_t errors = h.apb_read(BZM_AMO_CNT_FAR_ERR_OFFSET);
    std::printf("SLVERR B in cycle %" PRId64 ", clear with its access phase in cycle %" PRId64 " (B%+" PRId64
                "): CNT_FAR_ERR %u\n", event, access, access - event, errors);
    if (errors != 0)
      TB_ERROR("CNT_FAR_ERR reads %u after a clear whose access phase came %" PRId64
               " cycles after the SLVERR B, expected 0", errors, access - event);
  }

  // without a clear the error counts
  h.far.force_error(calibration + 20, kRespSlvErr);
  auto last = lanes_atomic(h, kReqReduce, kAmoAdd, kTypeU32, calibration, 1u << 5, 1, 0, kSemRelaxed, 30);
  answer_of(h, last, true, "REDUCE with SLVERR");
  h.wait_idle();
  expect_counter(h, BZM_AMO_CNT_FAR_ERR_OFFSET, 1, "CNT_FAR_ERR after an error without a clear");
  h.tick_hook = nullptr;
  h.wait_idle();
  h.check_words_final(0);
}

// FAR PENDING COUNT
// Far atomics of every AXI kind (AtomicLoad, AtomicStore, AtomicSwap, AtomicCompare) in phases
// of AW backpressure alone, W backpressure alone, both with short memory latency, and long
// latency with memory held now and then so that B and R come late and in either order, and one
// lane answered with SLVERR. After each phase CNT_FAR and CNT_FAR_PENDING are exact. A second
// pass runs the phases again with a CNT_CTRL clear in mid-traffic, whose access phase is in
// cycle A: afterwards CNT_FAR_PENDING holds exactly the counted cycles from A on, and CNT_FAR at
// most the AW handshakes from A on, since a lane may count as issued before its handshake. A read in
// mid-traffic never shows a counted cycle later than the one before its access phase.
AMO_TEST(amo_rules_far_pending) {
  ready_setup(h);
  std::vector<uint64_t> pending_sum, issued_sum;  // by cycle, after the AXI port is observed
  bool toggle_hold = false;
  h.tick_hook = [&](uint64_t cycle) {
    if (pending_sum.size() <= cycle) {
      pending_sum.resize(cycle + 1, pending_sum.empty() ? 0 : pending_sum.back());
      issued_sum.resize(cycle + 1, issued_sum.empty() ? 0 : issued_sum.back());
    }
    pending_sum[cycle] = h.far.outstanding_sum;
    issued_sum[cycle] = h.far.aw_count;
    if (toggle_hold && h.rng.chance(0.05)) h.far.hold(h.rng.chance(0.5));
  };
  h.run(4);
  // value of a running sum after cycle `cycle`
  auto sum_at = [&](const std::vector<uint64_t>& sums, int64_t cycle) {
    if (cycle < 0 || sums.empty()) return uint64_t(0);
    return sums[std::min<uint64_t>(uint64_t(cycle), sums.size() - 1)];
  };
  // An atomic counts in the cycles after its AW handshake up to its last response. The testbench
  // sum after cycle c holds the cycles from each AW handshake up to c, so the counted cycles up to
  // c are the sum after c-1.
  auto counted_up_to = [&](int64_t cycle) { return sum_at(pending_sum, cycle - 1); };

  h.apb_write(BZM_AMO_CNT_CTRL_OFFSET, BZM_AMO_CNT_CTRL_CLEAR_MASK);
  h.wait_idle();
  uint64_t pending_base = h.far.outstanding_sum, issued_base = h.far.aw_count;

  struct Phase {
    const char* name;
    int latency_min, latency_max;
    double aw_ready, w_ready;
    bool hold;
  };
  const Phase phases[] = {{"AW backpressure", 2, 12, 0.3, 1.0, false},
                          {"W backpressure", 2, 12, 1.0, 0.3, false},
                          {"AW and W backpressure", 1, 4, 0.5, 0.5, false},
                          {"long latency, memory held at times", 40, 400, 0.7, 0.7, true}};
  const uint64_t base = kRegionBase[kPolicyUncached] + 0xC000;
  const uint64_t device = kRegionBase[kPolicyStreaming] + 0xC000;
  int index = 0, mid_reads = 0, worst_lag = 0;
  for (int pass = 0; pass < 2; ++pass)
    for (const Phase& phase : phases) {
      h.far.config.latency_min = phase.latency_min;
      h.far.config.latency_max = phase.latency_max;
      h.far.config.aw_ready = phase.aw_ready;
      h.far.config.w_ready = phase.w_ready;
      toggle_hold = phase.hold;
      uint64_t aw_stalls = h.far.aw_stalls, w_stalls = h.far.w_stalls, issued = h.far.aw_count;
      uint64_t chunk = base + uint64_t(index) * 0x400;
      uint64_t streaming = device + uint64_t(index) * 0x400;
      ++index;
      char name[96];
      std::snprintf(name, sizeof name, "%s%s", phase.name, pass ? ", cleared in traffic" : "");

      std::vector<AmoRequest> sent;
      sent.push_back(lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, chunk, 0xFFFF, 1, 0, kSemRelaxed, 1));
      sent.push_back(lanes_atomic(h, kReqReduce, kAmoXor, kTypeU64, chunk + 0x40, 0xF, 3, 0, kSemRelaxed, 5));
      sent.push_back(lanes_atomic(h, kReqAtomic, kAmoExch, kTypeU32, chunk + 0x80, 0x5, 9, 0, kSemRelaxed, 9));
      sent.push_back(lanes_atomic(h, kReqAtomic, kAmoCas, kTypeU64, chunk + 0xC0, 0x3, 4, 0, kSemRelaxed, 13,
                                  h.store.read(chunk + 0xC0, 8)));
      sent.push_back(lanes_atomic(h, kReqReduce, kAmoAdd, kTypeF32, streaming, 0x3, 0x3F800000u, 1, kSemRelaxed, 17));
      sent.push_back(lanes_atomic(h, kReqAtomic, kAmoDec, kTypeS32, streaming + 0x40, 0x1, 50, 2, kSemRelaxed, 21));
      uint64_t failing = chunk + 0x100;
      h.board.error_lines.insert(failing >> 7);
      h.far.force_error(failing + 8, kRespSlvErr);
      sent.push_back(lanes_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, failing, 0x6, 1, 0, kSemRelaxed, 25));
      const uint64_t lanes = 16 + 4 + 2 + 2 + 2 + 1 + 2;

      int64_t cleared = kNotSeen;
      for (int k = 0; k < 6 && !h.hung; ++k) {
        h.run(uint64_t(h.rng.range(3, phase.latency_max / 2 + 5)));
        if (pass == 1 && k == 2) {
          cleared = int64_t(h.cycle) + 1;
          h.apb_write(BZM_AMO_CNT_CTRL_OFFSET, BZM_AMO_CNT_CTRL_CLEAR_MASK);
          continue;
        }
        // the access phase is in the cycle after the setup
        uint64_t setup = h.cycle;
        uint32_t pending = h.apb_read(BZM_AMO_CNT_FAR_PENDING_OFFSET);
        int64_t since = cleared == kNotSeen ? -1 : cleared - 1;
        uint64_t from = cleared == kNotSeen ? pending_base : counted_up_to(since);
        uint64_t latest = counted_up_to(int64_t(setup)) - from;
        ++mid_reads;
        int lag = 0;
        while (lag < 8 && counted_up_to(int64_t(setup) - lag) - from > pending) ++lag;
        worst_lag = std::max(worst_lag, lag);
        if (pending > latest)
          TB_ERROR("%s: CNT_FAR_PENDING reads %u in a read set up in cycle %" PRIu64 ", more than the %" PRIu64
                   " cycles counted up to that cycle", name, pending, setup, latest);
      }
      for (auto& req : sent) answer_of(h, req, req.id == 25, name);
      if (h.hung) return;
      toggle_hold = false;
      h.far.hold(false);
      h.wait_idle();
      h.run(4);
      std::printf("%s: %" PRIu64 " AXI atomics, %" PRIu64 " AW and %" PRIu64 " W cycles stalled, peak %d outstanding\n",
                  name, h.far.aw_count - issued, h.far.aw_stalls - aw_stalls, h.far.w_stalls - w_stalls,
                  h.far.max_outstanding);
      if (h.far.aw_count - issued != lanes)
        TB_ERROR("%s: %" PRIu64 " AXI atomics, expected %" PRIu64, name, h.far.aw_count - issued, lanes);
      if (phase.aw_ready < 1.0 && h.far.aw_stalls == aw_stalls) TB_ERROR("%s: no AW held back", name);
      if (phase.w_ready < 1.0 && h.far.w_stalls == w_stalls) TB_ERROR("%s: no W held back", name);

      // after the clear, counts from its access phase on
      uint64_t far_low = h.far.aw_count - issued_base, far_high = far_low;
      uint64_t from = pending_base;
      if (cleared != kNotSeen) {
        from = counted_up_to(cleared - 1);
        far_low = 0;
        far_high = h.far.aw_count - sum_at(issued_sum, cleared - 1);
      }
      uint32_t far = h.apb_read(BZM_AMO_CNT_FAR_OFFSET);
      uint32_t pending = h.apb_read(BZM_AMO_CNT_FAR_PENDING_OFFSET);
      uint64_t measured = h.far.outstanding_sum - from;
      std::printf("%s: CNT_FAR %u (expected %" PRIu64 " to %" PRIu64 "), CNT_FAR_PENDING %u (expected %" PRIu64 ")%s\n", name,
                  far, far_low, far_high, pending, measured, cleared != kNotSeen ? ", counted from the clear" : "");
      if (far < far_low || far > far_high)
        TB_ERROR("%s: CNT_FAR reads %u, expected %" PRIu64 " to %" PRIu64, name, far, far_low, far_high);
      if (pending != measured)
        TB_ERROR("%s: CNT_FAR_PENDING reads %u, expected %" PRIu64 ", the cycles after each AW handshake up to its last "
                 "response%s", name, pending, measured, cleared != kNotSeen ? " from the clear's access phase on" : "");

      // each phase starts from cleared counters with nothing outstanding
      h.apb_write(BZM_AMO_CNT_CTRL_OFFSET, BZM_AMO_CNT_CTRL_CLEAR_MASK);
      h.run(2);
      pending_base = h.far.outstanding_sum;
      issued_base = h.far.aw_count;
    }
  if (h.far.latency_sum != h.far.outstanding_sum)
    TB_ERROR("testbench: %" PRIu64 " cycles summed per transaction, %" PRIu64 " per cycle", h.far.latency_sum,
             h.far.outstanding_sum);
  std::printf("%d reads in mid-traffic, the latest counted cycle shown up to %d cycles before the read's setup\n", mid_reads,
              worst_lag);
  h.tick_hook = nullptr;
  h.far.hold(false);
  h.wait_idle();
  h.check_words_final(0);
}

// RANDOM ERRORS
// Local and far atomics of every kind and semantics on six places (write-back at DIE and DEVICE,
// write-through at DIE and DEVICE, uncached at DIE, streaming at SYSTEM), mixed with plain READs
// and WRITEs of bytes beside the atomic lanes, DROPs and fences. The first line of each place
// fails: the slice answers its fetches, passed READs and DROPs with error at random, and memory
// its AXI atomics with SLVERR or DECERR. The scoreboard checks every answer; the error counters
// must match the errors injected.
AMO_TEST(amo_rand_errors) {
  setup(h);
  PortTrace trace(h);
  const int own = h.board.own_id;
  struct Place {
    int policy;
    int scope;
  };
  const Place places[] = {{kPolicyWriteBack, 0},   {kPolicyWriteBack, 1}, {kPolicyWriteThrough, 0},
                          {kPolicyWriteThrough, 1}, {kPolicyUncached, 0}, {kPolicyStreaming, 2}};
  std::vector<Mix> mixes;
  for (const Place& place : places) {
    Mix mix;
    mix.base = kRegionBase[place.policy] + 0xD000 + uint64_t(mixes.size()) * 0x200;
    mix.chunks = 4;
    mix.scope = place.scope;
    mix.plain = 0.15;
    mix.max_outstanding = 4;
    mix.release = 0.1;
    mix.acquire = 0.1;
    for (int chunk = 0; chunk < 2; ++chunk) {
      uint64_t line = (mix.base + uint64_t(chunk) * 64) >> 7;
      h.slice.config.error_lines.insert(line);
      h.far.config.error_lines.insert(line);
      h.board.error_lines.insert(line);
    }
    mixes.push_back(mix);
  }
  h.slice.config.read_error = 0.25;
  h.slice.config.read_error_data = 0x99;
  h.slice.config.drop_error = 0.3;
  h.far.config.error_rate = 0.25;
  h.far.config.latency_min = 20;
  h.far.config.latency_max = 120;

  uint64_t drops = 0, fences = 0;
  h.generator = [&](AmoRequest& req) {
    if (h.outstanding() >= 4) return false;
    const Mix& mix = mixes[size_t(h.rng.range(0, int(mixes.size()) - 1))];
    if (h.rng.chance(0.06)) {
      int id = free_id(h);
      if (id < 0) return false;
      bool drop = h.rng.chance(0.5);
      if (drop) {
        req = plain(kReqDrop, mix.base + uint64_t(h.rng.range(0, mix.chunks - 1)) * 64, ~0ull, 0, id, h.alloc_tag(id));
        ++drops;
      } else {
        req = plain(h.rng.chance(0.5) ? kReqAcquire : kReqRelease, 0, 0, h.rng.range(0, 2), id, h.alloc_tag(id));
        ++fences;
      }
      return true;
    }
    return random_atomic(h, mix, req);
  };
  h.generate = true;
  h.run(30000);
  h.wait_idle();
  h.generator = nullptr;
  if (h.hung) return;
  h.slice.config.read_error = 0;
  h.slice.config.drop_error = 0;
  h.far.config.error_rate = 0;

  uint64_t fetch_errors = 0, read_errors = 0, drop_errors = 0, upstream_errors = 0;
  for (auto& item : trace.answered) {
    if (!item.rsp.error) continue;
    if (item.req.id == own && item.req.op == kReqRead) ++fetch_errors;
    if (item.req.id != own && item.req.op == kReqRead) ++read_errors;
    if (item.req.op == kReqDrop) ++drop_errors;
  }
  for (auto& item : trace.upstream) upstream_errors += item.rsp.error;
  uint32_t far_errors = h.apb_read(BZM_AMO_CNT_FAR_ERR_OFFSET), fetch_counted = h.apb_read(BZM_AMO_CNT_FETCH_ERR_OFFSET);
  uint32_t status = h.apb_read(BZM_AMO_ERR_STATUS_OFFSET);
  std::printf("%" PRIu64 " responses, %" PRIu64 " with error: %" PRIu64 " far errors injected, %" PRIu64
              " fetches, %" PRIu64 " passed READs and %" PRIu64 " drops failed by the slice; %" PRIu64 " DROPs and %" PRIu64
              " fences passed\n",
              h.responses, upstream_errors, h.far.errors_injected, fetch_errors, read_errors, drop_errors, drops, fences);
  std::printf("CNT_FAR_ERR %u, CNT_FETCH_ERR %u, ERR_STATUS %02x\n", far_errors, fetch_counted, status);
  if (h.far.errors_injected == 0 || fetch_errors == 0 || read_errors == 0 || drop_errors == 0)
    TB_ERROR("testbench: an error kind was never injected");
  if (far_errors != uint32_t(h.far.errors_injected))
    TB_ERROR("CNT_FAR_ERR reads %u, %" PRIu64 " AXI errors injected", far_errors, h.far.errors_injected);
  if (fetch_counted != uint32_t(fetch_errors)) TB_ERROR("CNT_FETCH_ERR reads %u, %" PRIu64 " fetches failed", fetch_counted, fetch_errors);
  uint32_t expected_status = BZM_AMO_ERR_STATUS_FETCH_ERR_MASK | BZM_AMO_ERR_STATUS_FAR_ERR_MASK;
  if ((status & expected_status) != expected_status) TB_ERROR("ERR_STATUS %02x lacks FETCH_ERR or FAR_ERR", status);
  if (status & BZM_AMO_ERR_STATUS_REL_ERR_MASK) TB_ERROR("ERR_STATUS.REL_ERR set with no write failing");
  if (h.board.errors_checked < 20) TB_ERROR("testbench: only %" PRIu64 " error responses checked", h.board.errors_checked);
  h.check_words_final(0);
}

#include <algorithm>
#include <cinttypes>

#include "amo_steps.h"
#include "amo_tests.h"
#include "bzm_amo_regs.h"

namespace {

// Requests offered at the slice port and answers the unit took there, with their cycles. The
// harness's own hooks stay chained.
class SliceTrace {
 public:
  struct Item {
    AmoRequest req;
    uint64_t cycle = 0;
    bool error = false;
  };
  std::vector<Item> sent;
  std::vector<Item> taken;

  explicit SliceTrace(AmoHarness& h) : h_(h) {
    prior_request_ = h.slice.on_request;
    prior_answer_ = h.slice.on_answer;
    h.slice.on_request = [this](const AmoRequest& req, uint64_t offered) {
      sent.push_back({req, offered, false});
      if (prior_request_) prior_request_(req, offered);
    };
    h.slice.on_answer = [this](const AmoRequest& req, const AmoResponse& rsp, uint64_t offered) {
      taken.push_back({req, h_.cycle, rsp.error});
      if (prior_answer_) prior_answer_(req, rsp, offered);
    };
  }
  ~SliceTrace() {
    h_.slice.on_request = prior_request_;
    h_.slice.on_answer = prior_answer_;
  }

  const Item* find_sent(size_t from, int op, int id, uint64_t addr = ~0ull, int scope = -1) const {
    return find(sent, from, op, id, addr, scope);
  }
  const Item* find_taken(size_t from, int op, int id, uint64_t addr = ~0ull, int scope = -1) const {
    return find(taken, from, op, id, addr, scope);
  }
  int64_t offered(size_t from, int op, int id, uint64_t addr = ~0ull, int scope = -1) const {
    const Item* item = find_sent(from, op, id, addr, scope);
    return item ? int64_t(item->cycle) : kNotSeen;
  }
  size_t count_sent(int op, int id, uint64_t addr) const {
    size_t count = 0;
    for (auto& item : sent) count += item.req.op == op && item.req.id == id && item.req.addr == addr;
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
};

uint64_t slice_value(AmoHarness& h, uint64_t addr, int bytes) {
  uint64_t value = 0;
  for (int b = 0; b < bytes; ++b) value |= uint64_t(h.slice.view(addr + uint64_t(b))) << (8 * b);
  return value;
}

uint64_t data_value(const uint8_t* data, uint64_t addr, int bytes) {
  uint64_t value = 0;
  std::memcpy(&value, data + (addr & 63), size_t(bytes));
  return value;
}

AmoRequest plain(AmoHarness& h, int op, uint64_t addr, uint64_t mask, int scope, int id) {
  AmoRequest req = ::plain(op, addr, mask, scope, id, h.alloc_tag(id));
  for (auto& byte : req.data) byte = uint8_t(h.rng.next());
  h.send(req);
  return req;
}

// The slice and the board both treat the line of `chunk` as failing, and its next fetch fails.
void fail_next_fetch(AmoHarness& h, uint64_t chunk) {
  h.slice.config.error_lines.insert(chunk >> 7);
  h.board.error_lines.insert(chunk >> 7);
  h.slice.config.fetch_errors = 1;
}

// One lane of `type` at `lane`, with the operand and, for CAS, the compare value.
AmoRequest lane_atomic(AmoHarness& h, int op, int amo_op, int type, uint64_t chunk, int lane, uint64_t operand,
                       int id, uint64_t compare = 0, int scope = 0) {
  auto req = atomic(op, amo_op, type, chunk, lane_mask(type, lane), scope, kSemRelaxed, id, h.alloc_tag(id));
  req.set_operand(lane, operand);
  req.set_compare(lane, compare);
  h.send(req);
  return req;
}

}  // namespace

// FAILED FETCH WITH MIXED WAITERS
// Chunk C of a write-back line L is not buffered and its fetch fails once. While the slice holds
// every request, we send: a local atomic of a chunk of another line; then to C an ATOMIC ADD U32
// on lane 0, a REDUCE XOR on the same lane and an ATOMIC CAS U64 on lane 2 in consecutive
// cycles; once C's fetch is at the slice port, an ATOMIC F32 ADD on lane 8, an ATOMIC MAX with
// ACQUIRE semantics on lane 3, a plain READ of C, a plain WRITE of bytes 56 to 63, a REDUCE MIN
// S32 on lane 1 and an ATOMIC EXCH U64 on lane 5; last, two atomics on the other chunk of L. The
// slice then answers C's fetch with error. Every atomic of C has waited on the chunk, so each is
// answered with error and has no effect, after one fetch. The plain requests and the atomics of
// the other chunks are performed, and a later atomic fetches C again.
AMO_TEST(amo_recheck_fetch_error_mix) {
  ready_setup(h);
  SliceTrace trace(h);
  const int own = h.board.own_id;
  const uint64_t chunk = kRegionBase[kPolicyWriteBack] + 0x7800;
  const uint64_t sibling = chunk + 64;
  const uint64_t elsewhere = kRegionBase[kPolicyWriteBack] + 0x7A00;
  fail_next_fetch(h, chunk);

  uint64_t before_lane0 = slice_value(h, chunk, 4), before_lane1 = slice_value(h, chunk + 4, 4);
  uint64_t before_lane2 = slice_value(h, chunk + 16, 8), before_lane5 = slice_value(h, chunk + 40, 8);
  uint64_t before_lane8 = slice_value(h, chunk + 32, 4), before_lane3 = slice_value(h, chunk + 12, 4);
  uint64_t before_sibling = slice_value(h, sibling, 4), before_elsewhere = slice_value(h, elsewhere, 4);

  h.slice.hold(true);
  auto other_line = lane_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, elsewhere, 0, 9, 41);
  std::vector<AmoRequest> failing;
  failing.push_back(lane_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, chunk, 0, 3, 1));
  failing.push_back(lane_atomic(h, kReqReduce, kAmoXor, kTypeU32, chunk, 0, 0xFF, 5));
  failing.push_back(lane_atomic(h, kReqAtomic, kAmoCas, kTypeU64, chunk, 2, ~before_lane2, 9, before_lane2));
  if (!run_until(h, [&] { return trace.offered(0, kReqRead, own, chunk) != kNotSeen; }, 200, "fetch of C")) return;
  int64_t fetch_out = trace.offered(0, kReqRead, own, chunk);
  for (size_t k = 0; k < failing.size(); ++k) {
    int64_t at = accepted(h, failing[k]);
    std::printf("%s %s on C accepted in cycle %" PRId64 ", fetch of C at the slice port in cycle %" PRId64 "\n",
                req_op_name(failing[k].op), amo_op_name(failing[k].amo_op), at, fetch_out);
    if (at == kNotSeen || (k > 0 && at != accepted(h, failing[k - 1]) + 1))
      TB_ERROR("the first three atomics of C were not accepted in consecutive cycles");
  }
  h.run(5);

  failing.push_back(lane_atomic(h, kReqAtomic, kAmoAdd, kTypeF32, chunk, 8, 0x3F800000u, 13));
  auto acquire = atomic(kReqAtomic, kAmoMax, kTypeU32, chunk, lane_mask(kTypeU32, 3), 0, kSemAcquire, 45, h.alloc_tag(45));
  acquire.set_operand(3, 0xFFFFFFFFu);
  h.send(acquire);
  failing.push_back(acquire);
  AmoRequest read = plain(h, kReqRead, chunk, ~0ull, 0, 17);
  AmoRequest write = plain(h, kReqWrite, chunk, 0xFFull << 56, 0, 21);
  failing.push_back(lane_atomic(h, kReqReduce, kAmoMin, kTypeS32, chunk, 1, 0x80000000u, 25));
  failing.push_back(lane_atomic(h, kReqAtomic, kAmoExch, kTypeU64, chunk, 5, 0x0123456789ABCDEFull, 29));
  std::vector<AmoRequest> performed;
  performed.push_back(lane_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, sibling, 0, 7, 33));
  performed.push_back(lane_atomic(h, kReqReduce, kAmoAdd, kTypeU32, sibling, 3, 2, 37));
  h.run(60);
  for (auto& req : failing)
    if (accepted(h, req) == kNotSeen) TB_ERROR("%s id %d not accepted within 60 cycles", req_op_name(req.op), req.id);
  for (auto& req : failing)
    if (h.answers.count(AmoHarness::key(req.id, req.tag)))
      TB_ERROR("%s id %d answered while the fetch of C is held", req_op_name(req.op), req.id);
  if (trace.find_sent(0, kReqRead, 17) || trace.find_sent(0, kReqWrite, 21))
    TB_ERROR("plain request to C passed while C is fetching");

  h.slice.hold(false);
  std::map<int, AmoResponse> rsp;
  for (auto& req : failing) h.wait_response(req.id, req.tag, &rsp[req.id]);
  for (auto& req : performed) h.wait_response(req.id, req.tag, &rsp[req.id]);
  h.wait_response(other_line.id, other_line.tag, &rsp[other_line.id]);
  h.wait_response(read.id, read.tag, &rsp[read.id]);
  h.wait_response(write.id, write.tag, &rsp[write.id]);
  if (h.hung) return;

  const SliceTrace::Item* fetch_answer = trace.find_taken(0, kReqRead, own, chunk);
  if (!fetch_answer || !fetch_answer->error) TB_ERROR("the fetch of C was not answered with error by the slice model");
  for (auto& req : failing) {
    int64_t answered = int64_t(h.answer_cycle[AmoHarness::key(req.id, req.tag)]);
    std::printf("%s %s %s id %d: %s in cycle %" PRId64 "\n", req_op_name(req.op), amo_op_name(req.amo_op),
                amo_type_name(req.amo_type), req.id, rsp[req.id].error ? "error" : "OKAY", answered);
    if (!rsp[req.id].error)
      TB_ERROR("%s %s id %d waited on the failed fetch of C and was answered without error", req_op_name(req.op),
               amo_op_name(req.amo_op), req.id);
  }
  if (rsp[read.id].error) TB_ERROR("plain READ of C answered with error");
  struct Lane {
    uint64_t addr;
    int bytes;
    uint64_t before;
  };
  for (const Lane& lane : {Lane{chunk, 4, before_lane0}, Lane{chunk + 4, 4, before_lane1}, Lane{chunk + 12, 4, before_lane3},
                           Lane{chunk + 16, 8, before_lane2}, Lane{chunk + 32, 4, before_lane8},
                           Lane{chunk + 40, 8, before_lane5}})
    if (data_value(rsp[read.id].data, lane.addr, lane.bytes) != lane.before)
      TB_ERROR("plain READ of C returns %" PRIx64 " at byte %d, %" PRIx64 " before the failed atomics",
               data_value(rsp[read.id].data, lane.addr, lane.bytes), int(lane.addr & 63), lane.before);
  if (rsp[write.id].error) TB_ERROR("plain WRITE of C answered with error");
  for (auto& req : performed)
    if (rsp[req.id].error) TB_ERROR("%s id %d on the other chunk of C's line answered with error", req_op_name(req.op), req.id);
  if (!rsp[33].error && data_value(rsp[33].data, sibling, 4) != before_sibling)
    TB_ERROR("ATOMIC on the other chunk of C's line returned %08" PRIx64 ", expected %08" PRIx64,
             data_value(rsp[33].data, sibling, 4), before_sibling);
  if (rsp[41].error) TB_ERROR("ATOMIC on a chunk of another line answered with error");
  else if (data_value(rsp[41].data, elsewhere, 4) != before_elsewhere)
    TB_ERROR("ATOMIC on a chunk of another line returned %08" PRIx64 ", expected %08" PRIx64,
             data_value(rsp[41].data, elsewhere, 4), before_elsewhere);
  size_t fetches = trace.count_sent(kReqRead, own, chunk);
  std::printf("%zu fetches of C for its %zu atomics\n", fetches, failing.size());
  if (fetches != 1) TB_ERROR("%zu fetches of C for its waiting atomics, expected 1", fetches);

  h.wait_idle();
  uint32_t counted = h.apb_read(BZM_AMO_CNT_FETCH_ERR_OFFSET);
  if (counted != 1) TB_ERROR("CNT_FETCH_ERR reads %u after one failed fetch, expected 1", counted);
  if (!(h.apb_read(BZM_AMO_ERR_STATUS_OFFSET) & BZM_AMO_ERR_STATUS_FETCH_ERR_MASK))
    TB_ERROR("ERR_STATUS.FETCH_ERR not set");

  // a new atomic fetches C again and sees none of the failed ones
  auto again = add_one(h, 1, chunk, 1, 0);
  if (again.error) TB_ERROR("ATOMIC on C after the failed fetch answered with error");
  else if (old_value(again, chunk) != uint32_t(before_lane0))
    TB_ERROR("ATOMIC on C after the failed fetch returned %08x, expected %08" PRIx64, old_value(again, chunk),
             before_lane0);
  if (trace.count_sent(kReqRead, own, chunk) != 2) TB_ERROR("the ATOMIC after the failed fetch did not fetch C again");
  AmoResponse final_read;
  if (!h.read_chunk(17, chunk, &final_read)) return;
  for (const Lane& lane : {Lane{chunk, 4, uint32_t(before_lane0 + 1)}, Lane{chunk + 4, 4, before_lane1},
                           Lane{chunk + 12, 4, before_lane3},
                           Lane{chunk + 16, 8, before_lane2}, Lane{chunk + 32, 4, before_lane8},
                           Lane{chunk + 40, 8, before_lane5}, Lane{chunk + 56, 8, data_value(write.data, chunk + 56, 8)}})
    if (final_read.error || data_value(final_read.data, lane.addr, lane.bytes) != lane.before)
      TB_ERROR("at the end byte %d of C reads %" PRIx64 " (error %d), expected %" PRIx64, int(lane.addr & 63),
               data_value(final_read.data, lane.addr, lane.bytes), int(final_read.error), lane.before);
  h.wait_idle();
  h.check_words_final(0);
}

// FAILED FETCH AROUND THE CYCLE OF ITS ANSWER
// Per round, a fresh chunk whose first fetch fails: an ATOMIC ADD on lane 0 waits for the fetch,
// and a second ATOMIC ADD, on lane 1, is accepted d cycles after the cycle in which the unit
// takes the error answer of the fetch. The first is answered with error. The second is answered
// with error when it waited on the chunk, which it did at d = -8 while the fetch was outstanding.
// Nearer the answer either outcome is allowed, without effect on error and with the old value
// otherwise. Later atomics on both lanes then see exactly the effects answered without error, the
// chunk is fetched exactly twice in all, and CNT_FETCH_ERR counts one per round.
AMO_TEST(amo_recheck_fetch_error_edge) {
  ready_setup(h);
  h.slice.config.rsp_stall = 0;
  SliceTrace trace(h);
  const int own = h.board.own_id;
  const int offsets[] = {-8, -4, -3, -2, -1, 0, 1, 2, 3, 6};
  int rounds = 0;

  for (int d : offsets) {
    uint64_t chunk = kRegionBase[kPolicyWriteBack] + 0x8000 + uint64_t(rounds) * 0x100;
    ++rounds;
    fail_next_fetch(h, chunk);
    uint32_t before0 = uint32_t(slice_value(h, chunk, 4)), before1 = uint32_t(slice_value(h, chunk + 4, 4));
    size_t sent_from = trace.sent.size(), taken_from = trace.taken.size();

    h.slice.hold(true);
    auto first = lane_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, chunk, 0, 3, 2);
    if (!run_until(h, [&] { return trace.offered(sent_from, kReqRead, own, chunk) != kNotSeen; }, 200, "fetch")) return;
    // past the slice model's latency, so the answer comes in the cycle the hold ends
    h.run(uint64_t(h.slice.config.latency_max) + 8);
    AmoRequest late;
    if (d < 0) {
      late = lane_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, chunk, 1, 5, 6);
      h.run(uint64_t(-d));
      h.slice.hold(false);
    } else {
      h.slice.hold(false);
      h.run(uint64_t(d));
      late = lane_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, chunk, 1, 5, 6);
    }
    AmoResponse first_rsp, late_rsp;
    h.wait_response(first.id, first.tag, &first_rsp);
    h.wait_response(late.id, late.tag, &late_rsp);
    if (h.hung) return;

    const SliceTrace::Item* answer = trace.find_taken(taken_from, kReqRead, own, chunk);
    int64_t late_at = accepted(h, late);
    if (!answer || !answer->error) {
      TB_ERROR("d = %d: fetch not answered with error by the slice model", d);
      continue;
    }
    int64_t seen = late_at - int64_t(answer->cycle);
    std::printf("d = %+d (%+d seen): late ATOMIC accepted in cycle %" PRId64 ", error answer of the fetch taken in cycle %" PRIu64
                ", late answered %s\n", d, int(seen), late_at, answer->cycle, late_rsp.error ? "with error" : "OKAY");
    if (seen != d) TB_ERROR("testbench: late ATOMIC accepted %" PRId64 " cycles from the fetch's answer, planned %d", seen, d);
    if (!first_rsp.error) TB_ERROR("d = %d: the ATOMIC that waited for the failed fetch answered without error", d);
    if (d <= -8 && !late_rsp.error)
      TB_ERROR("d = %d: ATOMIC accepted while the fetch was outstanding answered without error", d);
    if (!late_rsp.error && old_value(late_rsp, chunk + 4) != before1)
      TB_ERROR("d = %d: late ATOMIC answered OKAY with %08x, expected %08x", d, old_value(late_rsp, chunk + 4), before1);

    auto check0 = add_one(h, 3, chunk, 0x100, 0);
    auto check1 = add_one(h, 3, chunk + 4, 0x100, 0);
    uint32_t expect1 = before1 + (late_rsp.error ? 0 : 5);
    if (check0.error || old_value(check0, chunk) != before0)
      TB_ERROR("d = %d: lane 0 reads %08x (error %d) after the failed fetch, expected %08x", d, old_value(check0, chunk),
               int(check0.error), before0);
    if (check1.error || old_value(check1, chunk + 4) != expect1)
      TB_ERROR("d = %d: lane 1 reads %08x (error %d), expected %08x", d, old_value(check1, chunk + 4), int(check1.error),
               expect1);
    size_t fetches = 0;
    for (size_t k = sent_from; k < trace.sent.size(); ++k)
      fetches += trace.sent[k].req.op == kReqRead && trace.sent[k].req.id == own && trace.sent[k].req.addr == chunk;
    if (fetches != 2) TB_ERROR("d = %d: %zu fetches of the chunk, expected the failed one and one more", d, fetches);
    h.wait_idle();
  }

  uint32_t counted = h.apb_read(BZM_AMO_CNT_FETCH_ERR_OFFSET);
  std::printf("CNT_FETCH_ERR %u after %d failed fetches\n", counted, rounds);
  if (counted != uint32_t(rounds)) TB_ERROR("CNT_FETCH_ERR reads %u, expected %d", counted, rounds);
  h.wait_idle();
  h.check_words_final(0);
}

// FAILED FETCH WITH A FAR ATOMIC WAITING
// Chunk C of a write-through line is not buffered and its fetch fails once. While the slice holds
// the fetch of a local DIE ATOMIC on lane 0, a DEVICE ATOMIC on lane 2, which is placed far, is
// held because its chunk's entry is fetching. The local atomic is answered with error and has no
// effect. The failed fetch left nothing of C in the buffer, so the far atomic then goes to memory
// as one AXI atomic and is answered with the old value of its lane.
AMO_TEST(amo_recheck_fetch_error_far_waiter) {
  ready_setup(h);
  SliceTrace trace(h);
  const int own = h.board.own_id;
  const uint64_t chunk = kRegionBase[kPolicyWriteThrough] + 0x7C00;
  fail_next_fetch(h, chunk);
  uint32_t before[1] = {uint32_t(slice_value(h, chunk, 4))};
  uint32_t memory_lane2 = uint32_t(h.store.read(chunk + 8, 4));
  uint64_t issued = h.far.aw_count;

  h.slice.hold(true);
  std::vector<AmoRequest> waiting;
  waiting.push_back(lane_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, chunk, 0, 3, 1));
  if (!run_until(h, [&] { return trace.offered(0, kReqRead, own, chunk) != kNotSeen; }, 200, "fetch of C")) return;
  waiting.push_back(lane_atomic(h, kReqAtomic, kAmoAdd, kTypeU32, chunk, 2, 6, 9, 0, 1));
  h.run(60);
  if (h.far.aw_count != issued) TB_ERROR("far ATOMIC issued on AXI while its chunk is fetching");
  if (trace.find_sent(0, kReqDrop, own)) TB_ERROR("drop of C sent while C is fetching");

  h.slice.hold(false);
  AmoResponse local_rsp, far_rsp;
  if (!h.wait_response(waiting[0].id, waiting[0].tag, &local_rsp)) return;
  if (!h.wait_response(waiting[1].id, waiting[1].tag, &far_rsp)) return;
  std::printf("DIE ATOMIC: %s, DEVICE ATOMIC: %s\n", local_rsp.error ? "error" : "OKAY", far_rsp.error ? "error" : "OKAY");
  if (!local_rsp.error) TB_ERROR("local ATOMIC waited on the failed fetch of C and was answered without error");
  if (far_rsp.error) TB_ERROR("far ATOMIC held for the failed fetch of C was answered with error");
  else if (old_value(far_rsp, chunk + 8) != memory_lane2)
    TB_ERROR("far ATOMIC returned %08x, memory held %08x", old_value(far_rsp, chunk + 8), memory_lane2);
  h.wait_idle();
  uint64_t far_issued = h.far.aw_count - issued;
  if (far_issued != 1) TB_ERROR("%" PRIu64 " AXI atomics issued for the far ATOMIC, expected 1", far_issued);
  if (uint32_t(h.store.read(chunk + 8, 4)) != memory_lane2 + 6)
    TB_ERROR("lane 2 reads %08x in memory, expected %08x", uint32_t(h.store.read(chunk + 8, 4)), memory_lane2 + 6);
  if (trace.count_sent(kReqRead, own, chunk) != 1) TB_ERROR("%zu fetches of C, expected 1", trace.count_sent(kReqRead, own, chunk));
  uint32_t counted = h.apb_read(BZM_AMO_CNT_FETCH_ERR_OFFSET);
  if (counted != 1) TB_ERROR("CNT_FETCH_ERR reads %u, expected 1", counted);

  AmoResponse read;
  if (!h.read_chunk(17, chunk, &read)) return;
  if (read.error || old_value(read, chunk) != before[0])
    TB_ERROR("lane 0 reads %08x after the failed atomic, was %08x", old_value(read, chunk), before[0]);
  h.wait_idle();
  h.check_words_final(0);
}

// PLAIN RELEASE AT EACH SCOPE
// With the unit idle and the slice port always ready, requester r sends a READ, then a RELEASE at
// scope S, and s a READ right behind it, in consecutive cycles. At DIE each reaches the slice port
// in the second cycle after its acceptance, in acceptance order. Wider, the unit's own RELEASE at
// S goes first, the passed RELEASE follows it, the READ behind waits for the passed RELEASE, and
// the RELEASE_ACK follows the answer of the own RELEASE. There is nothing dirty, so the unit
// writes nothing.
AMO_TEST(amo_recheck_release_scopes) {
  ready_setup(h);
  SliceTrace trace(h);
  const int r = 44, s = 49;
  const int own = h.board.own_id;
  h.run(20);

  for (int scope = 0; scope < 3; ++scope) {
    h.wait_idle();
    size_t sent_from = trace.sent.size(), taken_from = trace.taken.size();
    uint64_t line = kRegionBase[kPolicyWriteThrough] + 0x9000 + uint64_t(scope) * 0x200;
    AmoRequest ahead = plain(h, kReqRead, line, ~0ull, 0, r);
    AmoRequest rel = plain(h, kReqRelease, 0, 0, scope, r);
    AmoRequest behind = plain(h, kReqRead, line + 0x100, ~0ull, 0, s);
    h.wait_response(ahead.id, ahead.tag);
    h.wait_response(rel.id, rel.tag);
    h.wait_response(behind.id, behind.tag);
    if (h.hung) return;

    int64_t a_ahead = accepted(h, ahead), a_rel = accepted(h, rel), a_behind = accepted(h, behind);
    int64_t p_ahead = trace.offered(sent_from, kReqRead, r, ahead.addr);
    int64_t p_rel = trace.offered(sent_from, kReqRelease, r, ~0ull, scope);
    int64_t p_behind = trace.offered(sent_from, kReqRead, s, behind.addr);
    std::printf("scope %d: READ, RELEASE and READ accepted in cycles %" PRId64 " %" PRId64 " %" PRId64
                ", at the slice port %" PRId64 " %" PRId64 " %" PRId64 "\n",
                scope, a_ahead, a_rel, a_behind, p_ahead, p_rel, p_behind);
    if (p_ahead == kNotSeen || p_rel == kNotSeen || p_behind == kNotSeen) {
      TB_ERROR("scope %d: a request never reached the slice port", scope);
      continue;
    }
    if (a_rel != a_ahead + 1 || a_behind != a_rel + 1)
      TB_ERROR("scope %d: the three requests were not accepted in consecutive cycles", scope);
    if (p_ahead != a_ahead + 2) TB_ERROR("scope %d: READ ahead at the slice port in a+%" PRId64, scope, p_ahead - a_ahead);
    if (p_rel <= p_ahead) TB_ERROR("scope %d: RELEASE at the slice port before the READ ahead of it", scope);
    if (p_behind <= p_rel) TB_ERROR("scope %d: READ behind the RELEASE at the slice port first", scope);
    if (trace.find_sent(sent_from, kReqWrite, own)) TB_ERROR("scope %d: own WRITE with nothing dirty", scope);
    const SliceTrace::Item* own_rel = trace.find_sent(sent_from, kReqRelease, own);
    if (scope == 0) {
      if (p_rel != a_rel + 2)
        TB_ERROR("DIE RELEASE accepted in cycle %" PRId64 " reached the slice port in a+%" PRId64 ", expected a+2",
                 a_rel, p_rel - a_rel);
      if (p_behind != a_behind + 2)
        TB_ERROR("READ behind the DIE RELEASE reached the slice port in a+%" PRId64 ", expected a+2", p_behind - a_behind);
      if (own_rel) TB_ERROR("own RELEASE sent for a DIE RELEASE");
      continue;
    }
    if (!own_rel || own_rel->req.scope != scope) {
      TB_ERROR("scope %d: no own RELEASE at the scope", scope);
      continue;
    }
    const SliceTrace::Item* own_answer = trace.find_taken(taken_from, kReqRelease, own);
    int64_t upstream = int64_t(h.answer_cycle[AmoHarness::key(rel.id, rel.tag)]);
    std::printf("scope %d: own RELEASE in cycle %" PRIu64 ", answered in %" PRId64 ", RELEASE_ACK upstream in %" PRId64
                "\n", scope, own_rel->cycle, own_answer ? int64_t(own_answer->cycle) : kNotSeen, upstream);
    if (int64_t(own_rel->cycle) >= p_rel) TB_ERROR("scope %d: passed RELEASE not after the own RELEASE", scope);
    if (!own_answer || int64_t(own_answer->cycle) >= upstream)
      TB_ERROR("scope %d: RELEASE_ACK upstream not after the answer of the own RELEASE", scope);
  }
  h.wait_idle();
}

// PLAIN DIE RELEASE WITH EARLIER REQUESTS OF ITS REQUESTER
// r has a READ and a WRITE passed and outstanding at the slice, and then has an ATOMIC and a
// REDUCE performed on a chunk valid in the buffer, neither of which is held. None of these is a
// reason for a DIE RELEASE to wait, so each of three RELEASEs of r, up to r's limit of three,
// reaches the slice port in the second cycle after its acceptance.
AMO_TEST(amo_recheck_release_outstanding) {
  ready_setup(h);
  SliceTrace trace(h);
  const int r = 50;
  const uint64_t buffered = kRegionBase[kPolicyWriteBack] + 0x9800;
  auto warm = add_one(h, 51, buffered, 1, 0);
  if (warm.error) TB_ERROR("ATOMIC that buffers the chunk answered with error");
  h.wait_idle();

  size_t sent_from = trace.sent.size();
  h.slice.hold(true);
  plain(h, kReqRead, kRegionBase[kPolicyWriteBack] + 0x9A00, ~0ull, 0, r);
  plain(h, kReqWrite, kRegionBase[kPolicyWriteThrough] + 0x9A00, 0xFF, 0, r);
  if (!run_until(h, [&] { return trace.find_sent(sent_from, kReqWrite, r) != nullptr; }, 100, "WRITE of r")) return;
  h.run(4);

  std::vector<AmoRequest> releases;
  releases.push_back(plain(h, kReqRelease, 0, 0, 0, r));
  h.run(6);
  // an ATOMIC and a REDUCE of r on the buffered chunk right ahead of the next RELEASE each time
  for (int k = 0; k < 2; ++k) {
    lane_atomic(h, k ? kReqReduce : kReqAtomic, kAmoAdd, kTypeU32, buffered, 1 + k, 2, r);
    releases.push_back(plain(h, kReqRelease, 0, 0, 0, r));
    h.run(6);
  }
  h.run(10);
  std::vector<int64_t> passed;
  for (size_t k = sent_from; k < trace.sent.size(); ++k)
    if (trace.sent[k].req.op == kReqRelease && trace.sent[k].req.id == r) passed.push_back(int64_t(trace.sent[k].cycle));
  for (size_t k = 0; k < releases.size(); ++k) {
    int64_t at = accepted(h, releases[k]);
    int64_t port = k < passed.size() ? passed[k] : kNotSeen;
    std::printf("RELEASE %zu of r: accepted in cycle %" PRId64 ", at the slice port in a+%" PRId64 "\n", k + 1, at,
                port == kNotSeen || at == kNotSeen ? kNotSeen : port - at);
    if (at == kNotSeen || port != at + 2)
      TB_ERROR("RELEASE %zu of r accepted in cycle %" PRId64 " reached the slice port in cycle %" PRId64
               ", expected two cycles later", k + 1, at, port);
  }
  h.slice.hold(false);
  h.wait_idle();
  h.check_words_final(0);
}

// RELEASE RIGHT BEHIND A FAR ATOMIC OF ITS REQUESTER
// r sends a far atomic and, in the next cycle, a plain RELEASE, while memory holds the responses.
// The far atomic is outstanding from its acceptance, so the RELEASE reaches the slice port only
// after the last AXI response of the far atomic. Rounds: an ATOMIC with a DIE RELEASE, a REDUCE
// with a DIE RELEASE, an ATOMIC with a DEVICE RELEASE, and a DEVICE ATOMIC of a write-through
// chunk that is dirty in the buffer, so its write and drop come first, with a DIE RELEASE.
AMO_TEST(amo_recheck_release_behind_far) {
  ready_setup(h);
  SliceTrace trace(h);
  std::vector<uint64_t> far_done;
  uint64_t far_seen = h.far.completed;
  h.tick_hook = [&](uint64_t cycle) {
    for (; far_seen < h.far.completed; ++far_seen) far_done.push_back(cycle);
  };
  const int r = 34;
  struct Round {
    int op;
    int policy;
    int atomic_scope;
    int release_scope;
    bool dirty;
  };
  const Round rounds[] = {{kReqAtomic, kPolicyUncached, 0, 0, false},
                          {kReqReduce, kPolicyUncached, 0, 0, false},
                          {kReqAtomic, kPolicyUncached, 0, 1, false},
                          {kReqAtomic, kPolicyWriteThrough, 1, 0, true}};
  int index = 0;
  for (const Round& round : rounds) {
    uint64_t chunk = kRegionBase[round.policy] + 0xD000 + uint64_t(index) * 0x100;
    ++index;
    if (round.dirty) {
      auto local = add_one(h, 35, chunk + 12, 1, 0);
      if (local.error) TB_ERROR("round %d: local ATOMIC answered with error", index);
    }
    h.wait_idle();
    size_t sent_from = trace.sent.size(), done_from = far_done.size();
    uint64_t issued = h.far.aw_count;

    h.far.hold(true);
    auto far = atomic(round.op, kAmoAdd, kTypeU32, chunk, lane_mask(kTypeU32, 1) | lane_mask(kTypeU32, 5),
                      round.atomic_scope, kSemRelaxed, r, h.alloc_tag(r));
    far.set_operand(1, 3);
    far.set_operand(5, 7);
    h.send(far);
    AmoRequest rel = plain(h, kReqRelease, 0, 0, round.release_scope, r);
    // the drop of a written chunk waits for the write's B from memory
    run_until(h, [&] { return h.far.aw_count - issued >= 2; }, 3000, "both AW of the far atomic");
    h.run(100);
    int64_t far_at = accepted(h, far), rel_at = accepted(h, rel);
    if (far_at == kNotSeen || rel_at != far_at + 1)
      TB_ERROR("round %d: far atomic and RELEASE not accepted in consecutive cycles (%" PRId64 ", %" PRId64 ")", index,
               far_at, rel_at);
    if (h.far.aw_count - issued != 2) TB_ERROR("round %d: %" PRIu64 " AW issued, expected 2", index, h.far.aw_count - issued);
    if (trace.find_sent(sent_from, kReqRelease, r))
      TB_ERROR("round %d: RELEASE of r at the slice port while r's far atomic is outstanding", index);

    h.far.hold(false);
    AmoResponse rsp;
    h.wait_response(r, far.tag, &rsp);
    h.wait_response(r, rel.tag);
    if (h.hung) return;
    if (rsp.error) TB_ERROR("round %d: far atomic answered with error", index);
    int64_t last = kNotSeen;
    for (size_t k = done_from; k < far_done.size(); ++k) last = std::max(last, int64_t(far_done[k]));
    int64_t passed = trace.offered(sent_from, kReqRelease, r, ~0ull, round.release_scope);
    std::printf("round %d: last AXI response in cycle %" PRId64 ", RELEASE at the slice port in cycle %" PRId64 "\n",
                index, last, passed);
    if (far_done.size() - done_from != 2) TB_ERROR("round %d: %zu AXI atomics completed, expected 2", index, far_done.size() - done_from);
    if (last == kNotSeen || passed == kNotSeen || passed <= last)
      TB_ERROR("round %d: RELEASE at the slice port in cycle %" PRId64 ", not after the far atomic's last response in cycle %" PRId64,
               index, passed, last);
  }
  h.tick_hook = nullptr;
  h.wait_idle();
  h.check_words_final(0);
}

// BACK-TO-BACK PLAIN REQUESTS
// A stream of plain requests of every op and scope, from several requesters, each to a line that
// no atomic uses, accepted back to back: each reaches the slice port in the second cycle after
// its acceptance, in acceptance order. A third round has the slice port ready in half the cycles,
// and the stream still reaches it in acceptance order.
AMO_TEST(amo_recheck_plain_stream) {
  ready_setup(h);
  SliceTrace trace(h);
  h.run(20);
  struct Step {
    int op;
    int scope;
  };
  const Step steps[] = {{kReqRead, 0},    {kReqWrite, 0},   {kReqRelease, 0}, {kReqRead, 2},    {kReqDrop, 0},
                        {kReqAcquire, 0}, {kReqWrite, 1},   {kReqRelease, 0}, {kReqAcquire, 1}, {kReqRead, 1},
                        {kReqDrop, 0},    {kReqRelease, 0}, {kReqAcquire, 2}, {kReqWrite, 0},   {kReqRead, 0}};
  for (int round = 0; round < 3; ++round) {
    h.wait_idle();
    bool stalled = round == 2;
    h.slice.config.req_ready = stalled ? 0.5 : 1.0;
    size_t sent_from = trace.sent.size();
    std::vector<AmoRequest> reqs;
    int n = 0;
    for (const Step& step : steps) {
      bool fence = step.op == kReqAcquire || step.op == kReqRelease;
      int policy = n % 4;
      uint64_t addr = fence ? 0 : kRegionBase[policy] + 0xA000 + uint64_t(n) * 0x80 + uint64_t(round) * 0x1000;
      reqs.push_back(plain(h, step.op, addr, fence ? 0 : (n % 3 ? ~0ull : 0xF0F0ull), step.scope, 1 + 4 * n + round % 2));
      ++n;
    }
    for (auto& req : reqs) h.wait_response(req.id, req.tag);
    if (h.hung) return;
    int64_t previous_accept = kNotSeen, previous_port = kNotSeen;
    int consecutive = 0;
    for (auto& req : reqs) {
      int64_t at = accepted(h, req);
      int64_t port = trace.offered(sent_from, req.op, req.id, req.op == kReqAcquire || req.op == kReqRelease ? ~0ull : req.addr);
      if (port == kNotSeen || (!stalled && port != at + 2))
        TB_ERROR("round %d: %s at scope %d of id %d accepted in cycle %" PRId64 " reached the slice port in cycle %" PRId64
                 ", expected two cycles later", round, req_op_name(req.op), req.scope, req.id, at, port);
      if (previous_port != kNotSeen && port <= previous_port)
        TB_ERROR("round %d: %s of id %d at the slice port out of acceptance order", round, req_op_name(req.op), req.id);
      consecutive += previous_accept != kNotSeen && at == previous_accept + 1;
      previous_accept = at;
      previous_port = port;
    }
    std::printf("round %d: %zu requests, %d accepted right after the one ahead\n", round, reqs.size(), consecutive);
    if (!stalled && consecutive < int(reqs.size()) - 1) TB_ERROR("round %d: the stream was not accepted back to back", round);
  }
  h.wait_idle();
}

// CNT_FAR_PENDING UNDER BACKPRESSURE
// Far atomics of every kind: an ATOMIC ADD on all 16 lanes, a REDUCE OR on 8 U64 lanes, an ATOMIC
// CAS on 4 U64 lanes, a REDUCE F32 ADD, an ATOMIC INC S32 at DEVICE scope in a write-through
// region and an ATOMIC EXCH with SLVERR forced on one lane: 38 AXI atomics, more than the 32 that
// can be outstanding. First with short memory latency and AW and W each ready in a third of the
// cycles, then with the full latency and W alone stalling. After each phase CNT_FAR counts the
// AXI atomics and CNT_FAR_PENDING equals the sum over them of the cycles from the AW handshake to
// the last response (B, and R where there is one), as seen at the AXI port.
AMO_TEST(amo_recheck_far_pending) {
  setup(h);
  h.response_stall = 0;
  struct Phase {
    int latency_min, latency_max;
    double aw_ready, w_ready;
  };
  const Phase phases[] = {{1, 10, 0.33, 0.33}, {40, 400, 1.0, 0.5}};
  uint64_t far_base = kRegionBase[kPolicyUncached] + 0xB000;
  uint64_t device_base = kRegionBase[kPolicyWriteThrough] + 0xB000;
  int phase_index = 0;
  uint32_t far_before = 0, pending_before = 0;

  for (const Phase& phase : phases) {
    h.far.config.latency_min = phase.latency_min;
    h.far.config.latency_max = phase.latency_max;
    h.far.config.aw_ready = phase.aw_ready;
    h.far.config.w_ready = phase.w_ready;
    uint64_t completed = h.far.completed, latency = h.far.latency_sum, summed = h.far.outstanding_sum;
    uint64_t issued = h.far.aw_count, aw_stalls = h.far.aw_stalls, w_stalls = h.far.w_stalls;
    uint64_t base = far_base + uint64_t(phase_index) * 0x800;
    uint64_t device = device_base + uint64_t(phase_index) * 0x800;
    ++phase_index;

    std::vector<AmoRequest> sent;
    auto add_request = [&](AmoRequest req) {
      req.tag = h.alloc_tag(req.id);
      h.send(req);
      sent.push_back(req);
    };
    auto every = [](int type, int lanes) {
      uint64_t mask = 0;
      for (int lane = 0; lane < lanes; ++lane) mask |= lane_mask(type, lane);
      return mask;
    };
    auto req = atomic(kReqAtomic, kAmoAdd, kTypeU32, base, ~0ull, 0, kSemRelaxed, 1, 0);
    for (int lane = 0; lane < 16; ++lane) req.set_operand(lane, uint64_t(lane + 1));
    add_request(req);
    req = atomic(kReqReduce, kAmoOr, kTypeU64, base + 0x40, ~0ull, 0, kSemRelaxed, 5, 0);
    for (int lane = 0; lane < 8; ++lane) req.set_operand(lane, 1ull << (lane * 7));
    add_request(req);
    req = atomic(kReqAtomic, kAmoCas, kTypeU64, base + 0x80, every(kTypeU64, 4), 0, kSemRelaxed, 9, 0);
    for (int lane = 0; lane < 4; ++lane) {
      uint64_t now = h.store.read(base + 0x80 + uint64_t(lane) * 8, 8);
      req.set_compare(lane, lane < 2 ? now : now ^ 1);
      req.set_operand(lane, 0x1111111111111111ull * uint64_t(lane + 1));
    }
    add_request(req);
    req = atomic(kReqReduce, kAmoAdd, kTypeF32, base + 0xC0, every(kTypeF32, 4), 0, kSemRelaxed, 13, 0);
    for (int lane = 0; lane < 4; ++lane) req.set_operand(lane, 0x3F800000u);
    add_request(req);
    req = atomic(kReqAtomic, kAmoInc, kTypeS32, device, every(kTypeS32, 4), 1, kSemRelaxed, 17, 0);
    for (int lane = 0; lane < 4; ++lane) req.set_operand(lane, 0x7FFFFFFFu);
    add_request(req);
    uint64_t failing = base + 0x100;
    h.board.error_lines.insert(failing >> 7);
    h.far.force_error(failing + 4, kRespSlvErr);
    req = atomic(kReqAtomic, kAmoExch, kTypeU32, failing, every(kTypeU32, 2), 0, kSemRelaxed, 21, 0);
    req.set_operand(0, 0xA5A5A5A5u);
    req.set_operand(1, 0x5A5A5A5Au);
    add_request(req);
    const uint64_t lanes = 16 + 8 + 4 + 4 + 4 + 2;

    for (auto& one_req : sent) {
      AmoResponse rsp;
      if (!h.wait_response(one_req.id, one_req.tag, &rsp)) return;
      bool expect_error = one_req.id == 21;
      if (rsp.error != expect_error)
        TB_ERROR("phase %d: %s %s id %d answered %s", phase_index, req_op_name(one_req.op), amo_op_name(one_req.amo_op),
                 one_req.id, rsp.error ? "with error" : "OKAY");
    }
    h.wait_idle();
    h.run(4);

    uint64_t transactions = h.far.completed - completed;
    uint64_t measured = h.far.latency_sum - latency;
    uint32_t far = h.apb_read(BZM_AMO_CNT_FAR_OFFSET) - far_before;
    uint32_t pending = h.apb_read(BZM_AMO_CNT_FAR_PENDING_OFFSET) - pending_before;
    std::printf("phase %d: %" PRIu64 " AXI atomics, peak %d outstanding, %" PRIu64 " AW and %" PRIu64
                " W cycles stalled, %" PRIu64 " cycles outstanding; CNT_FAR %u, CNT_FAR_PENDING %u\n",
                phase_index, transactions, h.far.max_outstanding, h.far.aw_stalls - aw_stalls, h.far.w_stalls - w_stalls,
                measured, far, pending);
    if (phase.aw_ready < 1.0 && h.far.aw_stalls == aw_stalls) TB_ERROR("phase %d: no AW held back", phase_index);
    if (h.far.w_stalls == w_stalls) TB_ERROR("phase %d: no W held back", phase_index);
    if (h.far.aw_count - issued != lanes || transactions != lanes)
      TB_ERROR("phase %d: %" PRIu64 " AW and %" PRIu64 " completed AXI atomics, expected %" PRIu64, phase_index,
               h.far.aw_count - issued, transactions, lanes);
    if (h.far.outstanding_sum - summed != measured)
      TB_ERROR("testbench: %" PRIu64 " outstanding cycles summed per cycle, %" PRIu64 " per transaction",
               h.far.outstanding_sum - summed, measured);
    if (far != lanes) TB_ERROR("phase %d: CNT_FAR grew by %u, expected %" PRIu64, phase_index, far, lanes);
    if (pending != measured)
      TB_ERROR("phase %d: CNT_FAR_PENDING grew by %u, expected %" PRIu64 " from each AW handshake to its last response",
               phase_index, pending, measured);
    far_before += far;
    pending_before += pending;
  }
  h.check_words_final(0);
}

// APB ACCESSES SET UP IN RESET
// Each access has its setup phase in reset: in the last cycle only, across every reset cycle, or
// with PENABLE already high in reset, and once with a reset of one cycle. The access phase lasts
// cycles 0 and 1 and completes without effect and without an assertion of the RTL. An access
// follows back to back, with its setup phase in cycle 2, and reads the register at its reset
// value; a write and a read back to back then show the register working.
AMO_TEST(amo_recheck_apb_reset) {
  struct Case {
    const char* name;
    bool write;
    uint32_t addr;
    uint32_t data;
    int reset_cycles;
    int select_cycles;
    bool enable_in_reset;
    uint32_t reset_value;  // read back after reset
    uint32_t later;  // written and read back afterwards
  };
  const Case cases[] = {
      {"write of CTRL.ENABLE 0", true, BZM_AMO_CTRL_OFFSET, 0x30, 4, 1, false, BZM_AMO_CTRL_RESET, 0x00},
      {"write of IRQ_ENABLE, PSEL high through reset", true, BZM_AMO_IRQ_ENABLE_OFFSET, 0x1F, 4, 4, false, 0, 0x05},
      {"write of REGION_CTRL, PENABLE high in reset", true, BZM_AMO_REGION_CTRL_OFFSET(5), 0x31, 5, 3, true, 0, 0x21},
      {"write of ERR_STATUS, one reset cycle", true, BZM_AMO_ERR_STATUS_OFFSET, 0x1F, 1, 1, false, 0, ~0u},
      {"read of ID, PENABLE high in reset", false, BZM_AMO_ID_OFFSET, 0, 3, 2, true, BZM_AMO_ID_VALUE, ~0u},
      {"read of AGE_LIMIT, one reset cycle", false, BZM_AMO_AGE_LIMIT_OFFSET, 0, 1, 1, false, BZM_AMO_AGE_LIMIT_RESET, 0x40},
      {"write of ID", true, BZM_AMO_ID_OFFSET, 0x12345678, 4, 2, false, BZM_AMO_ID_VALUE, ~0u},
      {"read of an unmapped offset", false, 0x0FC, 0, 4, 4, true, 0, ~0u},
  };
  for (const Case& c : cases) {
    ResetAccess access;
    access.write = c.write;
    access.addr = c.addr;
    access.data = c.data;
    access.select_cycles = c.select_cycles;
    access.enable_in_reset = c.enable_in_reset;
    int errors_before = h.rtl_errors();
    h.reset_unit(c.reset_cycles, false, &access);
    std::printf("%s: PREADY %d in cycle 0 and %d in cycle 1, ended in cycle %d, PRDATA %08x\n", c.name,
                int(access.ready[0]), int(access.ready[1]), access.ended, access.rdata);
    if (h.rtl_errors() != errors_before) TB_ERROR("%s: the RTL reported an error or a failed assertion", c.name);
    if (access.ready[0]) TB_ERROR("%s: o_pready high in cycle 0", c.name);
    if (!access.ready[1]) TB_ERROR("%s: o_pready low in cycle 1", c.name);
    if (access.ended != 1) TB_ERROR("%s: ended in cycle %d after reset, expected 1", c.name, access.ended);
    if (!c.write && access.rdata != 0) TB_ERROR("%s: returned %08x, expected 0", c.name, access.rdata);

    // back to back from cycle 2
    uint32_t value = h.apb_read(c.addr);
    if (value != c.reset_value) TB_ERROR("%s: register reads %08x after reset, expected %08x", c.name, value, c.reset_value);
    if (c.later != ~0u) {
      h.apb_write(c.addr, c.later);
      uint32_t back = h.apb_read(c.addr);
      if (back != c.later) TB_ERROR("%s: register reads %08x after a write of %08x", c.name, back, c.later);
      h.apb_write(c.addr, c.reset_value);
    }
  }

  // the unit works after the last reset, enabled as CTRL reads
  program_regions(h);
  auto rsp = add_one(h, 3, kRegionBase[kPolicyWriteBack] + 0xC000, 1, 0);
  if (rsp.error) TB_ERROR("ATOMIC after the resets answered with error");
  if (h.apb_read(BZM_AMO_CNT_REFUSED_OFFSET) != 0) TB_ERROR("CNT_REFUSED counts after the resets");
  h.wait_idle();
  h.check_words_final(0);
}

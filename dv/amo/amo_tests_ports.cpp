#include <cinttypes>

#include "amo_steps.h"
#include "amo_tests.h"
#include "bzm_amo_regs.h"

namespace {

uint32_t slice_word(AmoHarness& h, uint64_t addr) {
  uint32_t value = 0;
  for (int b = 0; b < 4; ++b) value |= uint32_t(h.slice.view(addr + uint64_t(b))) << (8 * b);
  return value;
}

size_t own_fetches_of(AmoHarness& h, uint64_t chunk) {
  size_t count = 0;
  for (auto& event : h.slice.events)
    if (!event.answer && event.req.id == h.board.own_id && event.req.op == kReqRead && event.req.addr == chunk) ++count;
  return count;
}

// Four local atomics to one chunk that is not buffered, accepted back to back while the slice
// holds the fetch. The fetch fails: once only, or every time when `every_fetch_fails`.
void fetch_error_waiting(AmoHarness& h, bool every_fetch_fails) {
  setup(h);
  h.response_stall = 0;
  h.slice.keep_events = true;
  uint64_t chunk = kRegionBase[kPolicyWriteBack] + 0x5400;
  h.slice.config.error_lines.insert(chunk >> 7);
  h.board.error_lines.insert(chunk >> 7);
  if (every_fetch_fails)
    h.slice.config.read_error = 1.0;
  else
    h.slice.config.fetch_errors = 1;
  uint32_t before[4];
  for (int lane = 0; lane < 4; ++lane) before[lane] = slice_word(h, chunk + uint64_t(lane) * 4);

  // ATOMIC and REDUCE in turn, ADD on U32, one lane each
  h.slice.hold(true);
  std::vector<AmoRequest> sent;
  for (int lane = 0; lane < 4; ++lane) {
    int id = 1 + lane;
    auto req = atomic(lane % 2 ? kReqReduce : kReqAtomic, kAmoAdd, kTypeU32, chunk, lane_mask(kTypeU32, lane), 0,
                      kSemRelaxed, id, h.alloc_tag(id));
    req.set_operand(lane, uint64_t(lane + 1));
    h.send(req);
    sent.push_back(req);
  }
  h.run(40);
  std::printf("accepted in cycles");
  uint64_t first = 0;
  for (size_t k = 0; k < sent.size(); ++k) {
    auto accepted = h.accept_cycle.find(AmoHarness::key(sent[k].id, sent[k].tag));
    if (accepted == h.accept_cycle.end()) {
      TB_ERROR("atomic id %d not accepted within 40 cycles", sent[k].id);
      return;
    }
    std::printf(" %" PRIu64, accepted->second);
    if (k == 0) first = accepted->second;
    if (accepted->second != first + k) TB_ERROR("the four atomics were not accepted in consecutive cycles");
  }
  std::printf("\n");
  if (own_fetches_of(h, chunk) != 1)
    TB_ERROR("%zu fetches of the chunk offered before its first answer, expected 1", own_fetches_of(h, chunk));

  h.slice.hold(false);
  for (auto& req : sent) {
    AmoResponse rsp;
    if (!h.wait_response(req.id, req.tag, &rsp)) return;
    if (!rsp.error) TB_ERROR("%s id %d on lane %d answered without error after the chunk's fetch failed",
                             req_op_name(req.op), req.id, req.id - 1);
  }
  h.wait_idle();
  size_t fetches = own_fetches_of(h, chunk);
  std::printf("%zu fetches of the chunk for the four atomics\n", fetches);
  if (fetches != 1) TB_ERROR("%zu fetches of the chunk for the four atomics, expected 1", fetches);

  // no effect on the slice's copy
  h.slice.config.read_error = 0;
  h.slice.config.fetch_errors = 0;
  AmoResponse read;
  h.read_chunk(20, chunk, &read);
  for (int lane = 0; lane < 4; ++lane)
    if (old_value(read, chunk + uint64_t(lane) * 4) != before[lane])
      TB_ERROR("lane %d reads %08x after the failed atomics, was %08x", lane, old_value(read, chunk + uint64_t(lane) * 4),
               before[lane]);

  h.run(4);
  uint32_t counted = h.apb_read(BZM_AMO_CNT_FETCH_ERR_OFFSET);
  if (counted != 1) TB_ERROR("CNT_FETCH_ERR reads %u, expected 1", counted);
  if (!(h.apb_read(BZM_AMO_ERR_STATUS_OFFSET) & BZM_AMO_ERR_STATUS_FETCH_ERR_MASK)) TB_ERROR("ERR_STATUS.FETCH_ERR not set");

  // the entry was freed, so the next atomic fetches the chunk again and finds it unchanged
  auto rsp = add_one(h, 1, chunk, 1, 0);
  if (rsp.error) TB_ERROR("atomic after the failed fetch answered with error");
  if (old_value(rsp, chunk) != before[0]) TB_ERROR("atomic after the failed fetch returned %08x, expected %08x",
                                                   old_value(rsp, chunk), before[0]);
  if (own_fetches_of(h, chunk) != fetches + 1) TB_ERROR("the atomic after the failed fetch did not fetch the chunk");
  h.wait_idle();
  h.check_words_final(0);
}

// Fourteen far ATOMICs of one lane, two on each of seven chunks. CNT_FAR_PENDING over CNT_FAR
// is the mean far latency, so each AXI atomic adds exactly the cycles from its AW handshake to
// its last response (B, or R for an ATOMIC, whichever is later). The testbench counts it as
// outstanding in the cycle of its AW handshake and not in the cycle of its last response.
// Lanes that wait inside the unit for their AW are not outstanding.
void far_pending(AmoHarness& h, double aw_ready) {
  setup(h);
  h.response_stall = 0;
  h.far.config.aw_ready = aw_ready;
  h.far.config.w_ready = 1.0;
  uint64_t completed = h.far.completed, latency = h.far.latency_sum, summed = h.far.outstanding_sum;
  uint64_t issued = h.far.aw_count, stalls = h.far.aw_stalls;

  std::vector<AmoRequest> sent;
  for (int k = 0; k < 14; ++k) {
    int id = 1 + k;
    int lane = 2 + k / 7;
    auto req = atomic(kReqAtomic, kAmoAdd, kTypeU32, kRegionBase[kPolicyUncached] + 0x800 + uint64_t(k % 7) * 64,
                      lane_mask(kTypeU32, lane), 0, kSemRelaxed, id, h.alloc_tag(id));
    req.set_operand(lane, 1);
    h.send(req);
    sent.push_back(req);
  }
  for (auto& req : sent) {
    AmoResponse rsp;
    if (!h.wait_response(req.id, req.tag, &rsp)) return;
    if (rsp.error) TB_ERROR("far ATOMIC id %d answered with error", req.id);
  }
  h.wait_idle();
  h.run(4);

  uint64_t transactions = h.far.completed - completed;
  uint64_t measured = h.far.latency_sum - latency;
  std::printf("far: %" PRIu64 " AXI atomics, %" PRIu64 " cycles outstanding in all, %" PRIu64 " AW cycles stalled\n",
              transactions, measured, h.far.aw_stalls - stalls);
  if (aw_ready < 1.0 && h.far.aw_stalls == stalls) TB_ERROR("no AW held back by AWREADY");
  if (aw_ready >= 1.0 && h.far.aw_stalls != stalls) TB_ERROR("AW held back although AWREADY is always high");
  if (h.far.aw_count - issued != 14 || transactions != 14)
    TB_ERROR("%" PRIu64 " AW and %" PRIu64 " completed AXI atomics, expected 14", h.far.aw_count - issued, transactions);
  if (h.far.outstanding_sum - summed != measured)
    TB_ERROR("testbench: %" PRIu64 " outstanding cycles summed per cycle, %" PRIu64 " per transaction",
             h.far.outstanding_sum - summed, measured);
  uint32_t far = h.apb_read(BZM_AMO_CNT_FAR_OFFSET);
  uint32_t pending = h.apb_read(BZM_AMO_CNT_FAR_PENDING_OFFSET);
  std::printf("CNT_FAR %u, CNT_FAR_PENDING %u\n", far, pending);
  if (far != 14) TB_ERROR("CNT_FAR reads %u, expected 14", far);
  if (pending != measured)
    TB_ERROR("CNT_FAR_PENDING reads %u, expected %" PRIu64 " from AW handshake to last response", pending, measured);
  h.check_words_final(0);
}

}  // namespace

// FAILED FETCH
AMO_TEST(amo_fetch_error_waiting) { fetch_error_waiting(h, false); }
AMO_TEST(amo_fetch_error_every) { fetch_error_waiting(h, true); }

// PASS-THROUGH LATENCY OF PLAIN REQUESTS
// With the unit idle and the slice port ready, a plain request at DIE scope accepted in cycle a
// is offered to the slice by cycle a+2. A plain RELEASE at DIE takes only the first release
// step, which an idle unit meets at once.
AMO_TEST(amo_pass_plain_latency) {
  ready_setup(h);
  h.slice.keep_events = true;
  h.run(40);
  const int id = 9;
  for (int op : {kReqRelease, kReqRead, kReqWrite, kReqDrop, kReqAcquire, kReqRelease}) {
    h.wait_idle();
    AmoRequest req;
    req.op = op;
    bool fence = op == kReqAcquire || op == kReqRelease;
    req.addr = fence ? 0 : kRegionBase[kPolicyWriteBack] + 0x5800;
    req.mask = fence ? 0 : ~0ull;
    for (auto& byte : req.data) byte = uint8_t(h.rng.next());
    req.id = id;
    req.tag = h.alloc_tag(id);
    size_t first = h.slice.events.size();
    h.send(req);
    if (!h.wait_response(id, req.tag)) return;
    uint64_t accepted = h.accept_cycle[AmoHarness::key(id, req.tag)];
    uint64_t offered = 0;
    for (size_t k = first; k < h.slice.events.size() && !offered; ++k) {
      const auto& event = h.slice.events[k];
      if (!event.answer && event.req.id == id && event.req.op == op) offered = event.cycle;
    }
    if (!offered) {
      TB_ERROR("%s accepted in cycle %" PRIu64 " never reached the slice port", req_op_name(op), accepted);
      continue;
    }
    std::printf("%s at DIE: accepted in cycle a, at the slice port in cycle a+%" PRIu64 "\n", req_op_name(op),
                offered - accepted);
    if (offered > accepted + 2)
      TB_ERROR("%s at DIE accepted in cycle %" PRIu64 " reached the slice port in cycle a+%" PRIu64 ", expected a+2 at the latest",
               req_op_name(op), accepted, offered - accepted);
  }
  h.wait_idle();
}

// FAR LATENCY COUNTER
AMO_TEST(amo_far_pending_count) { far_pending(h, 1.0); }
AMO_TEST(amo_far_pending_aw_stall) { far_pending(h, 0.25); }

// APB ACCESS SET UP IN RESET
// PSEL high and PENABLE low in the last cycle of reset, then the access phase from cycle 0 until
// PREADY, which is high from cycle 1. The access completes in cycle 1 without effect: a read
// returns 0, and a write leaves its register unchanged.
AMO_TEST(amo_apb_setup_in_reset) {
  auto check = [&](const ResetAccess& access, const char* what) {
    std::printf("%s set up in reset: PREADY %d in cycle 0 and %d in cycle 1, ended in cycle %d, PRDATA %08x, PSLVERR %d\n",
                what, int(access.ready[0]), int(access.ready[1]), access.ended, access.rdata, int(access.slverr));
    if (access.ready[0]) TB_ERROR("%s set up in reset: o_pready high in cycle 0", what);
    if (!access.ready[1]) TB_ERROR("%s set up in reset: o_pready low in cycle 1", what);
    if (access.ended != 1) TB_ERROR("%s set up in reset ended in cycle %d after reset, expected 1", what, access.ended);
  };

  ResetAccess read;
  read.addr = BZM_AMO_ID_OFFSET;
  h.reset_unit(4, false, &read);
  check(read, "read of ID");
  if (read.rdata != 0) TB_ERROR("read of ID set up in reset returned %08x, expected 0", read.rdata);

  ResetAccess write;
  write.write = true;
  write.addr = BZM_AMO_AGE_LIMIT_OFFSET;
  write.data = 0x77;
  h.reset_unit(4, false, &write);
  check(write, "write of AGE_LIMIT");
  uint32_t age = h.apb_read(BZM_AMO_AGE_LIMIT_OFFSET);
  if (age != BZM_AMO_AGE_LIMIT_RESET) TB_ERROR("AGE_LIMIT reads %u after a write set up in reset, expected %u", age,
                                               uint32_t(BZM_AMO_AGE_LIMIT_RESET));
  uint32_t id = h.apb_read(BZM_AMO_ID_OFFSET);
  if (id != BZM_AMO_ID_VALUE) TB_ERROR("ID reads %08x after reset", id);

  // the unit goes on working after both
  program_regions(h);
  auto rsp = add_one(h, 3, kRegionBase[kPolicyWriteBack] + 0x5C00, 1, 0);
  if (rsp.error) TB_ERROR("atomic after the reset answered with error");
  h.wait_idle();
  h.check_words_final(0);
}

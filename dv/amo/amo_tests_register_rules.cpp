#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "amo_steps.h"
#include "amo_tests.h"
#include "bzm_amo_regs.h"

namespace {

constexpr uint32_t kErrAll = BZM_AMO_ERR_STATUS_ALL_MASK;
constexpr uint32_t kRefused = BZM_AMO_ERR_STATUS_REFUSED_MASK;
constexpr uint32_t kFetchErr = BZM_AMO_ERR_STATUS_FETCH_ERR_MASK;
constexpr uint32_t kFarErr = BZM_AMO_ERR_STATUS_FAR_ERR_MASK;
constexpr uint32_t kCtrlFields = BZM_AMO_CTRL_ENABLE_MASK | BZM_AMO_CTRL_DEFAULT_POLICY_MASK;
constexpr uint64_t kFarBase = kRegionBase[kPolicyUncached] + 0x8000;
constexpr uint64_t kLocalBase = kRegionBase[kPolicyWriteBack] + 0x8000;

// REGISTER MAP
struct RegisterInfo {
  uint32_t addr;
  const char* name;
  uint32_t reset;
  uint32_t read_mask;  // bits that may read as 1
  uint32_t write_mask;  // bits a write stores and reads back
};

std::vector<RegisterInfo> register_list() {
  std::vector<RegisterInfo> list = {
      {BZM_AMO_ID_OFFSET, "ID", BZM_AMO_ID_VALUE, ~0u, 0},
      {BZM_AMO_CTRL_OFFSET, "CTRL", BZM_AMO_CTRL_RESET, kCtrlFields | BZM_AMO_CTRL_FLUSH_BUSY_MASK, kCtrlFields},
      {BZM_AMO_AGE_LIMIT_OFFSET, "AGE_LIMIT", BZM_AMO_AGE_LIMIT_RESET, BZM_AMO_AGE_LIMIT_CYCLES_MASK, BZM_AMO_AGE_LIMIT_CYCLES_MASK},
      {BZM_AMO_ERR_STATUS_OFFSET, "ERR_STATUS", 0, kErrAll, 0},
      {BZM_AMO_IRQ_ENABLE_OFFSET, "IRQ_ENABLE", 0, kErrAll, kErrAll},
      {BZM_AMO_CNT_CTRL_OFFSET, "CNT_CTRL", 0, 0, 0},
      {BZM_AMO_CNT_LOCAL_OFFSET, "CNT_LOCAL", 0, ~0u, 0},
      {BZM_AMO_CNT_FAR_OFFSET, "CNT_FAR", 0, ~0u, 0},
      {BZM_AMO_CNT_REDUCE_OFFSET, "CNT_REDUCE", 0, ~0u, 0},
      {BZM_AMO_CNT_BUF_HIT_OFFSET, "CNT_BUF_HIT", 0, ~0u, 0},
      {BZM_AMO_CNT_BUF_MISS_OFFSET, "CNT_BUF_MISS", 0, ~0u, 0},
      {BZM_AMO_CNT_HOLD_OFFSET, "CNT_HOLD", 0, ~0u, 0},
      {BZM_AMO_CNT_FAR_PENDING_OFFSET, "CNT_FAR_PENDING", 0, ~0u, 0},
      {BZM_AMO_CNT_FAR_ERR_OFFSET, "CNT_FAR_ERR", 0, ~0u, 0},
      {BZM_AMO_CNT_REL_ERR_OFFSET, "CNT_REL_ERR", 0, ~0u, 0},
      {BZM_AMO_CNT_FETCH_ERR_OFFSET, "CNT_FETCH_ERR", 0, ~0u, 0},
      {BZM_AMO_CNT_REFUSED_OFFSET, "CNT_REFUSED", 0, ~0u, 0},
  };
  static char names[5 * kAmoRegions][24];
  int n = 0;
  for (int r = 0; r < kAmoRegions; ++r) {
    const struct {
      uint32_t addr;
      const char* name;
      uint32_t mask;
    } fields[] = {{BZM_AMO_REGION_BASE_LO_OFFSET(r), "REGION_BASE_LO", BZM_AMO_REGION_LO_ADDR_MASK},
                  {BZM_AMO_REGION_BASE_HI_OFFSET(r), "REGION_BASE_HI", BZM_AMO_REGION_HI_ADDR_MASK},
                  {BZM_AMO_REGION_LIMIT_LO_OFFSET(r), "REGION_LIMIT_LO", BZM_AMO_REGION_LO_ADDR_MASK},
                  {BZM_AMO_REGION_LIMIT_HI_OFFSET(r), "REGION_LIMIT_HI", BZM_AMO_REGION_HI_ADDR_MASK},
                  {BZM_AMO_REGION_CTRL_OFFSET(r), "REGION_CTRL", BZM_AMO_REGION_CTRL_ENABLE_MASK | BZM_AMO_REGION_CTRL_POLICY_MASK}};
    for (const auto& field : fields) {
      std::snprintf(names[n], sizeof names[n], "%s(%d)", field.name, r);
      list.push_back({field.addr, names[n++], 0, field.mask, field.mask});
    }
  }
  return list;
}

}  // namespace

// RESET VALUES
// Every register reads its exact reset value after a reset from a random initial state, and
// again after errors were latched, counters counted and every writable field was set to ones.
AMO_TEST(amo_reg_rules_reset_values) {
  const std::vector<RegisterInfo> list = register_list();
  auto check_all = [&](const char* when) {
    for (const RegisterInfo& reg : list) {
      bool slverr = false;
      uint32_t value = h.apb_read(reg.addr, &slverr);
      if (slverr) TB_ERROR("%s: PSLVERR on a read of %s", when, reg.name);
      if (value != reg.reset) TB_ERROR("%s: %s reads %08x, expected %08x", when, reg.name, value, reg.reset);
    }
  };
  h.reset_unit();
  check_all("after the first reset");

  rules_setup(h);
  auto bad = atomic(kReqAtomic, 12, kTypeU32, kLocalBase, 0xF, 0, 0, 3, -1);
  if (!one(h, bad).error) TB_ERROR("malformed atomic answered without error");
  add_one(h, 4, kLocalBase + 0x40, 1, 0);
  add_one(h, 4, kLocalBase + 0x44, 1, 0, kSemRelaxed, kReqReduce);
  h.board.error_lines.insert(kFarBase >> 7);
  h.far.force_error(kFarBase, kRespSlvErr);
  if (!one(h, far_reduce(h, kFarBase, 5)).error) TB_ERROR("far REDUCE with SLVERR answered without error");
  h.wait_idle();
  uint32_t status = h.apb_read(BZM_AMO_ERR_STATUS_OFFSET);
  if ((status & (kRefused | kFarErr)) != (kRefused | kFarErr)) TB_ERROR("ERR_STATUS %08x lacks REFUSED and FAR_ERR", status);
  for (const RegisterInfo& reg : list)
    if (reg.write_mask) h.apb_write(reg.addr, ~0u);
  h.apb_write(BZM_AMO_ERR_STATUS_OFFSET, 0);
  h.run(4);
  h.reset_unit();
  check_all("after the second reset");
}

// BITS OUTSIDE THE FIELDS
// Every mapped register reads 0 outside its fields. A read-write register written with a field
// pattern and ones in every other bit reads the pattern back. Ones outside the fields of
// ERR_STATUS and CNT_CTRL clear nothing, and a write of 1 to CTRL.FLUSH_BUSY sets nothing.
AMO_TEST(amo_reg_rules_unlisted_bits) {
  rules_setup(h);
  Events events(h);
  const std::vector<RegisterInfo> list = register_list();
  for (const RegisterInfo& reg : list) {
    uint32_t value = h.apb_read(reg.addr);
    if (value & ~reg.read_mask) TB_ERROR("%s reads %08x, bits %08x outside its fields", reg.name, value, value & ~reg.read_mask);
    if (!reg.write_mask) continue;
    uint32_t before = value;
    for (uint32_t pattern : {0xA5A5A5A5u, 0x5A5A5A5Au, ~0u}) {
      uint32_t fields = pattern & reg.write_mask;
      // CTRL keeps write-back as the default policy, so that no flush starts
      if (reg.addr == BZM_AMO_CTRL_OFFSET) fields &= BZM_AMO_CTRL_ENABLE_MASK;
      h.apb_write(reg.addr, fields | ~reg.write_mask);
      uint32_t back = h.apb_read(reg.addr);
      if (back != fields) TB_ERROR("%s written %08x reads %08x, expected %08x", reg.name, fields | ~reg.write_mask, back, fields);
    }
    h.apb_write(reg.addr, before);
  }

  h.apb_write(BZM_AMO_CTRL_OFFSET, BZM_AMO_CTRL_RESET | BZM_AMO_CTRL_FLUSH_BUSY_MASK);
  h.run(2);
  uint32_t ctrl = h.apb_read(BZM_AMO_CTRL_OFFSET);
  if (ctrl != BZM_AMO_CTRL_RESET) TB_ERROR("CTRL reads %08x after a write of 1 to FLUSH_BUSY, expected %08x", ctrl, BZM_AMO_CTRL_RESET);

  auto bad = atomic(kReqAtomic, 12, kTypeU32, kLocalBase, 0xF, 0, 0, 3, -1);
  if (!one(h, bad).error) TB_ERROR("malformed atomic answered without error");
  add_one(h, 4, kLocalBase, 1, 0);
  h.wait_idle();
  h.run(2);
  uint32_t local = h.apb_read(BZM_AMO_CNT_LOCAL_OFFSET), refused = h.apb_read(BZM_AMO_CNT_REFUSED_OFFSET);
  if (local != 1 || refused != 1) TB_ERROR("CNT_LOCAL %u and CNT_REFUSED %u, expected 1 and 1", local, refused);

  h.apb_write(BZM_AMO_ERR_STATUS_OFFSET, ~kErrAll);
  uint32_t status = h.apb_read(BZM_AMO_ERR_STATUS_OFFSET);
  if (status != kRefused) TB_ERROR("ERR_STATUS reads %08x after a write of ones outside its bits, expected %08x", status, kRefused);
  h.apb_write(BZM_AMO_CNT_CTRL_OFFSET, ~BZM_AMO_CNT_CTRL_CLEAR_MASK);
  h.run(2);
  if (h.apb_read(BZM_AMO_CNT_LOCAL_OFFSET) != local || h.apb_read(BZM_AMO_CNT_REFUSED_OFFSET) != refused)
    TB_ERROR("a CNT_CTRL write of ones outside bit 0 changed the counters");
  h.apb_write(BZM_AMO_CNT_CTRL_OFFSET, 0);
  h.run(2);
  if (h.apb_read(BZM_AMO_CNT_LOCAL_OFFSET) != local) TB_ERROR("a CNT_CTRL write of 0 changed CNT_LOCAL");
  if (h.apb_read(BZM_AMO_CNT_CTRL_OFFSET) != 0) TB_ERROR("CNT_CTRL does not read 0");
  h.apb_write(BZM_AMO_ERR_STATUS_OFFSET, kRefused);
  h.apb_write(BZM_AMO_CNT_CTRL_OFFSET, BZM_AMO_CNT_CTRL_CLEAR_MASK);
  h.run(2);
  if (h.apb_read(BZM_AMO_ERR_STATUS_OFFSET) != 0 || h.apb_read(BZM_AMO_CNT_LOCAL_OFFSET) != 0 ||
      h.apb_read(BZM_AMO_CNT_REFUSED_OFFSET) != 0)
    TB_ERROR("writes of 1 to ERR_STATUS.REFUSED and CNT_CTRL[0] did not clear");
  h.wait_idle();
  h.check_words_final(0);
}

// FAR COUNTERS AT THE CYCLE OF THE EVENT
// CNT_FAR_PENDING counts every cycle after the AW handshake of an AXI atomic up to its last
// response, so reads with their setup phase in t+1, t+2 and t+3 after the AW in t, during the
// wait and after the B must return exactly the cycles up to two before the setup. The
// specification gives no port cycle for the events of CNT_FAR ("issued") and CNT_FAR_ERR, so
// CNT_FAR must have counted the atomic by a read set up two cycles after its AW, and CNT_FAR_ERR
// must not count before the B with the error and must have counted it by a read set up two
// cycles after the request's answer. The cycles found are printed.
AMO_TEST(amo_reg_rules_counter_read) {
  rules_setup(h);
  Events events(h);
  events.clear_now();
  char when[112];
  uint64_t addr = kFarBase + 0x400;
  for (uint64_t offset = 1; offset <= 3 && !h.hung; ++offset) {
    for (int failing = 0; failing <= 1 && !h.hung; ++failing) {
      addr += 0x40;
      if (failing) {
        h.board.error_lines.insert(addr >> 7);
        h.far.force_error(addr, kRespSlvErr);
      }
      AmoRequest req = far_reduce(h, addr, 5);
      size_t seen_aw = events.aw.size(), seen_done = events.done.size();
      h.send(req);
      if (!run_until(h, [&] { return events.aw.size() > seen_aw; }, 500, "the AW of a far REDUCE")) return;
      uint64_t t = events.aw.back();
      events.tick_to(t + offset);
      uint32_t far = h.apb_read(BZM_AMO_CNT_FAR_OFFSET);
      uint64_t with = events.count(events.aw, t + 2);
      if (offset >= 2 && far != with)
        TB_ERROR("CNT_FAR read with setup at t+%" PRIu64 " after the AW @%" PRIu64 ": %u, expected %" PRIu64, offset, t, far, with);
      if (offset == 1)
        TB_INFO("CNT_FAR read with setup at t+1 after the AW @%" PRIu64 " %s the atomic", t, far == with ? "includes" : "does not include");
      events.tick_to(t + 6 + offset);
      std::snprintf(when, sizeof when, "AW @%" PRIu64 ", outstanding, setup at t+%" PRIu64, t, 6 + offset);
      events.check(BZM_AMO_CNT_FAR_PENDING_OFFSET, "CNT_FAR_PENDING", events.pending(h.cycle), when);
      if (!run_until(h, [&] { return events.done.size() > seen_done; }, 500, "the B of a far REDUCE")) return;
      uint64_t b = events.done.back();
      events.tick_to(b + offset);
      std::snprintf(when, sizeof when, "%s B @%" PRIu64 ", setup at t+%" PRIu64, failing ? "SLVERR" : "OKAY", b, offset);
      events.check(BZM_AMO_CNT_FAR_PENDING_OFFSET, "CNT_FAR_PENDING", events.pending(h.cycle), when);
      if (offset == 1) {
        // error count: none before the B, then polled until it is counted
        uint64_t first = kNever;
        for (uint64_t setup = h.cycle; setup < b + 40 && first == kNever && !h.hung; setup = h.cycle) {
          uint32_t errors = h.apb_read(BZM_AMO_CNT_FAR_ERR_OFFSET);
          if (setup == b + 1 && errors != 0) TB_ERROR("CNT_FAR_ERR counts the error with setup in the cycle after its B @%" PRIu64, b);
          if (errors > 1 || (!failing && errors)) TB_ERROR("CNT_FAR_ERR reads %u after %d failing AXI atomics", errors, failing);
          if (errors == 1) first = setup;
        }
        AmoResponse rsp;
        h.wait_response(5, req.tag, &rsp);
        uint64_t answer = h.answer_cycle[AmoHarness::key(5, req.tag)];
        if (failing && (first == kNever || first > answer + 2))
          TB_ERROR("CNT_FAR_ERR had not counted the error by a read set up at @%" PRIu64 ", two cycles after the answer", answer + 2);
        if (failing && first != kNever)
          TB_INFO("CNT_FAR_ERR first counts the error with setup @%" PRIu64 ": B @%" PRIu64 ", error answer @%" PRIu64, first, b, answer);
      }
      AmoResponse rsp;
      h.wait_response(5, req.tag, &rsp);
      if (rsp.error != bool(failing)) TB_ERROR("far REDUCE answered %s", rsp.error ? "with error" : "OKAY");
      h.wait_idle();
      events.clear_now();
    }
  }
  TB_INFO("%d counter reads checked", events.checks);
  h.check_words_final(0);
}

// FAR COUNTER CLEAR
// A clear with its access phase in A drops the events before A. It is placed in t-1, t and t+1
// of an AW handshake in t, around the B of an AtomicStore and within its outstanding cycles, and
// CNT_FAR_PENDING must then hold exactly the outstanding cycles from A on. A read set up in A+1
// returns 0 in every counter. The specification says only that events before the access phase
// are dropped, so the cycle A itself is taken as counted, as at the slice.
AMO_TEST(amo_reg_rules_counter_clear) {
  rules_setup(h);
  Events events(h);
  char when[112];
  uint64_t addr = kFarBase + 0x1000;
  int64_t aw_offset = -1, done_offset = -1;
  struct Round {
    const char* anchor;
    int shift;
  };
  const Round rounds[] = {{"calibrate", 0}, {"AW", -1}, {"AW", 0}, {"AW", 1}, {"B", -1}, {"B", 0},
                          {"B", 1},         {"mid", 0}};
  for (const Round& round : rounds) {
    if (h.hung) return;
    addr += 0x40;
    h.board.error_lines.insert(addr >> 7);
    h.far.force_error(addr, kRespSlvErr);
    AmoRequest req = far_reduce(h, addr, 6);
    events.clear_now();
    uint64_t offer = h.cycle + 4;
    events.send_at(offer, req);
    uint64_t access = kNever;
    std::string anchor = round.anchor;
    if (anchor != "calibrate") {
      int64_t base = anchor == "AW" ? aw_offset : anchor == "B" ? done_offset : (aw_offset + done_offset) / 2;
      access = uint64_t(int64_t(offer) + base + round.shift);
      if (!events.clear_at(access)) return;
      events.check(BZM_AMO_CNT_FAR_OFFSET, "CNT_FAR", 0, "setup in the cycle after the clear's access phase");
      events.check(BZM_AMO_CNT_FAR_PENDING_OFFSET, "CNT_FAR_PENDING", events.pending(h.cycle), "setup two cycles after the clear's access phase");
    }
    AmoResponse rsp;
    if (!h.wait_response(6, req.tag, &rsp)) return;
    if (!rsp.error) TB_ERROR("far REDUCE with SLVERR answered without error");
    h.wait_idle();
    int64_t aw = int64_t(events.aw.back()) - int64_t(offer), done = int64_t(events.done.back()) - int64_t(offer);
    if (anchor == "calibrate") {
      aw_offset = aw;
      done_offset = done;
      TB_INFO("AW %lld and B %lld cycles after the offer", (long long)aw, (long long)done);
      continue;
    }
    // the memory model delays each B by 0 to 6 cycles, so only the AW repeats exactly
    if (aw != aw_offset) {
      TB_ERROR("testbench: AW at offer+%lld, the first round +%lld", (long long)aw, (long long)aw_offset);
      return;
    }
    std::snprintf(when, sizeof when, "AW @%" PRIu64 ", B @%" PRIu64 ", clear access @%" PRIu64, events.aw.back(), events.done.back(),
                  access);
    events.check(BZM_AMO_CNT_FAR_PENDING_OFFSET, "CNT_FAR_PENDING", events.pending(h.cycle), when);
    uint32_t far = h.apb_read(BZM_AMO_CNT_FAR_OFFSET), errors = h.apb_read(BZM_AMO_CNT_FAR_ERR_OFFSET);
    if (far > 1 || errors > 1) TB_ERROR("%s: CNT_FAR %u and CNT_FAR_ERR %u after one failing AXI atomic", when, far, errors);
    uint64_t answer = h.answer_cycle[AmoHarness::key(6, req.tag)];
    if (access <= offer && far != 1) TB_ERROR("%s: CNT_FAR dropped an atomic offered after the clear", when);
    if (access > events.aw.back() && far != 0) TB_ERROR("%s: CNT_FAR kept an AW from before the clear", when);
    if (access <= events.done.back() && errors != 1) TB_ERROR("%s: CNT_FAR_ERR dropped an error B after the clear", when);
    if (access > answer && errors != 0) TB_ERROR("%s: CNT_FAR_ERR kept an error answered before the clear", when);
    TB_INFO("%s: CNT_FAR %u, CNT_FAR_ERR %u", when, far, errors);
  }
  TB_INFO("%d counter reads checked", events.checks);
  h.check_words_final(0);
}

namespace {

// A stimulus offered at a cycle chosen by the test, whose counter event follows the offer by a
// fixed number of cycles.
struct Stimulus {
  const char* counter;
  uint32_t addr;
  std::function<void(uint64_t offer)> start;
  std::function<void()> finish;
};

// Finds the event's cycle by the read rule, as the first setup phase offer + k whose read includes
// it, then places clears with the access phase in that cycle and the next. The first must keep the
// event and the second drop it. Returns the event's offset from the offer, or -1.
int64_t event_offset(AmoHarness& h, Events& events, const Stimulus& stimulus, int64_t max_k) {
  char when[112];
  int64_t found = -1;
  for (int64_t k = 1; k <= max_k && !h.hung; ++k) {
    events.clear_now();
    h.run(2);
    uint64_t offer = h.cycle + 6;
    stimulus.start(offer);
    if (!events.tick_to(offer + uint64_t(k))) return -1;
    uint32_t value = h.apb_read(stimulus.addr);
    stimulus.finish();
    h.wait_idle();
    uint32_t total = h.apb_read(stimulus.addr);
    if (total != 1) {
      TB_ERROR("%s counts %u events of one stimulus, expected 1", stimulus.counter, total);
      return -1;
    }
    if (k == 1 && value != 0) {
      TB_ERROR("%s counts an event with setup at offer+1, from before the request was offered", stimulus.counter);
      return -1;
    }
    if (found < 0 && value == 1) found = k;
    if (found >= 0 && value == 0) {
      TB_ERROR("%s: a read with setup at offer+%lld misses the event that a read at offer+%lld included, so its cycle is not repeatable",
               stimulus.counter, (long long)k, (long long)found);
      return -1;
    }
    if (found >= 0 && k >= found + 2) break;
  }
  if (found < 0) {
    TB_ERROR("%s: no read up to setup offer+%lld includes the event", stimulus.counter, (long long)max_k);
    return -1;
  }
  int64_t event = found - 2;
  TB_INFO("%s: event %lld cycles after the offer, from the read rule", stimulus.counter, (long long)event);
  for (int64_t shift = 0; shift <= 1 && !h.hung; ++shift) {
    events.clear_now();
    h.run(2);
    uint64_t offer = h.cycle + 6;
    stimulus.start(offer);
    uint64_t access = uint64_t(int64_t(offer) + event + shift);
    if (!events.clear_at(access)) return -1;
    stimulus.finish();
    h.wait_idle();
    std::snprintf(when, sizeof when, "event @offer+%lld, clear access @offer+%lld", (long long)event, (long long)(event + shift));
    events.check(stimulus.addr, stimulus.counter, shift == 0 ? 1 : 0, when);
  }
  return event;
}

}  // namespace

// COUNTERS WITH EVENTS INSIDE THE UNIT
// CNT_REFUSED, CNT_FAR, CNT_BUF_MISS, CNT_BUF_HIT, CNT_LOCAL, CNT_REDUCE and CNT_FETCH_ERR count events
// the ports do not show exactly. Each stimulus is repeated on an idle unit, the cycle of its
// event is found by the read rule, and the clear rule must agree at that cycle. The event must
// follow the offer and come no later than the request's answer.
AMO_TEST(amo_reg_rules_counter_internal) {
  rules_setup(h);
  Events events(h);
  uint64_t next_chunk = kLocalBase + 0x2000;
  int tag = 0, id = 7;
  uint64_t offered = 0;
  int64_t event = -1;
  auto answer_bound = [&](const char* counter) {
    uint64_t answer = h.answer_cycle[AmoHarness::key(id, tag)];
    if (event >= 0 && offered + uint64_t(event) > answer)
      TB_ERROR("%s event @%" PRIu64 " after the answer @%" PRIu64, counter, offered + uint64_t(event), answer);
  };
  auto finish = [&]() { h.wait_response(id, tag); };

  // refused at decode
  Stimulus refused{"CNT_REFUSED", BZM_AMO_CNT_REFUSED_OFFSET, nullptr, finish};
  refused.start = [&](uint64_t offer) {
    auto req = atomic(kReqAtomic, 12, kTypeU32, next_chunk, 0xF, 0, 0, id, h.alloc_tag(id));
    tag = req.tag;
    offered = offer;
    events.send_at(offer, req);
  };
  event = event_offset(h, events, refused, 30);
  answer_bound("CNT_REFUSED");
  h.apb_write(BZM_AMO_ERR_STATUS_OFFSET, kErrAll);

  // an AXI atomic, whose event must come no later than its AW handshake
  uint64_t far_addr = kFarBase + 0x2000;
  Stimulus far{"CNT_FAR", BZM_AMO_CNT_FAR_OFFSET, nullptr, finish};
  far.start = [&](uint64_t offer) {
    far_addr += 0x40;
    AmoRequest req = far_reduce(h, far_addr, id);
    tag = req.tag;
    offered = offer;
    events.send_at(offer, req);
  };
  event = event_offset(h, events, far, 30);
  answer_bound("CNT_FAR");
  if (event >= 0 && !events.aw.empty()) {
    TB_INFO("CNT_FAR: AW handshake %" PRIu64 " cycles after the offer", events.aw.back() - offered);
    if (offered + uint64_t(event) > events.aw.back())
      TB_ERROR("CNT_FAR event @%" PRIu64 " after the AW handshake @%" PRIu64, offered + uint64_t(event), events.aw.back());
  }

  // a local atomic that allocates, and then one that finds its chunk
  // a fresh chunk misses, and the last one hits on another word
  auto local_start = [&](uint64_t offer, bool fresh, int op) {
    if (fresh) next_chunk += 0x40;
    uint64_t addr = next_chunk + (fresh ? 0 : 4 * uint64_t(1 + h.rng.range(0, 14)));
    auto req = atomic(op, kAmoAdd, kTypeU32, addr, lane_mask(kTypeU32, int((addr & 63) / 4)), 0, kSemRelaxed, id, h.alloc_tag(id));
    req.set_operand(int((addr & 63) / 4), 1);
    tag = req.tag;
    offered = offer;
    events.send_at(offer, req);
  };
  Stimulus miss{"CNT_BUF_MISS", BZM_AMO_CNT_BUF_MISS_OFFSET, [&](uint64_t offer) { local_start(offer, true, kReqAtomic); }, finish};
  event = event_offset(h, events, miss, 40);
  answer_bound("CNT_BUF_MISS");
  Stimulus local{"CNT_LOCAL", BZM_AMO_CNT_LOCAL_OFFSET, [&](uint64_t offer) { local_start(offer, true, kReqAtomic); }, finish};
  event = event_offset(h, events, local, 40);
  answer_bound("CNT_LOCAL");
  Stimulus hit{"CNT_BUF_HIT", BZM_AMO_CNT_BUF_HIT_OFFSET, [&](uint64_t offer) { local_start(offer, false, kReqAtomic); }, finish};
  event = event_offset(h, events, hit, 30);
  answer_bound("CNT_BUF_HIT");
  Stimulus reduce{"CNT_REDUCE", BZM_AMO_CNT_REDUCE_OFFSET, [&](uint64_t offer) { local_start(offer, false, kReqReduce); }, finish};
  event = event_offset(h, events, reduce, 30);
  answer_bound("CNT_REDUCE");

  // a fetch answered with error
  Stimulus fetch{"CNT_FETCH_ERR", BZM_AMO_CNT_FETCH_ERR_OFFSET, nullptr, finish};
  fetch.start = [&](uint64_t offer) {
    next_chunk = (next_chunk + 0x80) & ~0x7Full;
    h.slice.config.error_lines.insert(next_chunk >> 7);
    h.board.error_lines.insert(next_chunk >> 7);
    h.slice.config.fetch_errors = 1;
    local_start(offer, false, kReqAtomic);
  };
  event = event_offset(h, events, fetch, 40);
  answer_bound("CNT_FETCH_ERR");
  h.slice.config.fetch_errors = 0;
  h.apb_write(BZM_AMO_ERR_STATUS_OFFSET, kErrAll);
  TB_INFO("%d counter reads checked", events.checks);
  h.wait_idle();
  h.check_words_final(0);
}

// ERR_STATUS WRITE ONE TO CLEAR
// REFUSED, FETCH_ERR and FAR_ERR are set by their errors and stay set until a write of 1 to the
// bit; writes of 0 and of ones outside the five bits clear nothing, a write clears only the bits
// written 1, and o_irq follows the bits that IRQ_ENABLE selects. A clear is swept across the
// cycle of a refusal; the specification gives no cycle in which ERR_STATUS takes it, so only a
// refusal well before the access phase must be cleared and one after it must stay.
AMO_TEST(amo_reg_rules_err_status) {
  rules_setup(h);
  Events events(h);
  auto status = [&]() { return h.apb_read(BZM_AMO_ERR_STATUS_OFFSET); };

  auto bad = atomic(kReqAtomic, 12, kTypeU32, kLocalBase, 0xF, 0, 0, 3, -1);
  if (!one(h, bad).error) TB_ERROR("malformed atomic answered without error");
  uint64_t far_addr = kFarBase + 0x3000;
  h.board.error_lines.insert(far_addr >> 7);
  h.far.force_error(far_addr, kRespDecErr);
  if (!one(h, far_reduce(h, far_addr, 5)).error) TB_ERROR("far REDUCE with DECERR answered without error");
  uint64_t fetch_addr = kLocalBase + 0x3000;
  h.slice.config.error_lines.insert(fetch_addr >> 7);
  h.board.error_lines.insert(fetch_addr >> 7);
  h.slice.config.fetch_errors = 1;
  if (!add_one(h, 4, fetch_addr, 1, 0).error) TB_ERROR("atomic on a failing fetch answered without error");
  h.slice.config.fetch_errors = 0;
  h.wait_idle();
  h.run(2);

  uint32_t all = kRefused | kFetchErr | kFarErr;
  if (status() != all) TB_ERROR("ERR_STATUS %08x after a refusal, a fetch error and a far error, expected %08x", status(), all);
  h.apb_write(BZM_AMO_IRQ_ENABLE_OFFSET, kFetchErr);
  h.run(1);
  if (!h.irq()) TB_ERROR("o_irq low with FETCH_ERR set and enabled");
  h.apb_write(BZM_AMO_ERR_STATUS_OFFSET, 0);
  h.apb_write(BZM_AMO_ERR_STATUS_OFFSET, ~kErrAll);
  if (status() != all) TB_ERROR("ERR_STATUS %08x after writes of 0 and of ones outside its bits", status());
  h.apb_write(BZM_AMO_ERR_STATUS_OFFSET, kRefused | kFarErr);
  if (status() != kFetchErr) TB_ERROR("ERR_STATUS %08x after a write of 1 to REFUSED and FAR_ERR, expected %08x", status(), kFetchErr);
  if (!h.irq()) TB_ERROR("o_irq low with FETCH_ERR set and enabled");
  h.apb_write(BZM_AMO_ERR_STATUS_OFFSET, kFetchErr);
  h.run(1);
  if (status() != 0) TB_ERROR("ERR_STATUS %08x after a write of 1 to FETCH_ERR", status());
  if (h.irq()) TB_ERROR("o_irq high with ERR_STATUS clear");
  h.apb_write(BZM_AMO_IRQ_ENABLE_OFFSET, 0);

  // a clear swept across a refusal
  int edge = 0;
  bool edge_seen = false;
  for (int shift = -8; shift <= 6 && !h.hung; ++shift) {
    h.apb_write(BZM_AMO_ERR_STATUS_OFFSET, kErrAll);
    auto req = atomic(kReqAtomic, 12, kTypeU32, kLocalBase, 0xF, 0, 0, 3, h.alloc_tag(3));
    uint64_t offer = h.cycle + 12;
    events.send_at(offer, req);
    uint64_t access = uint64_t(int64_t(offer) + shift);
    if (!events.write_at(access, BZM_AMO_ERR_STATUS_OFFSET, kRefused)) return;
    h.wait_response(3, req.tag);
    h.run(2);
    bool set = status() & kRefused;
    uint64_t answer = h.answer_cycle[AmoHarness::key(3, req.tag)];
    if (access < offer && !set)
      TB_ERROR("REFUSED clear after a clear with access @%" PRIu64 " before the offer @%" PRIu64 " of the refused request", access,
               offer);
    if (access > answer + 1 && set)
      TB_ERROR("REFUSED set after a clear with access @%" PRIu64 " after the refusal's answer @%" PRIu64, access, answer);
    if (!set && !edge_seen) {
      edge = shift;
      edge_seen = true;
    }
  }
  if (edge_seen) TB_INFO("REFUSED first cleared by a clear with access at offer%+d of the refused request", edge);
  h.wait_idle();
  h.check_words_final(0);
}

// APB ACCESSES SET UP IN RESET
// Writes with their setup phase in reset to the region registers, AGE_LIMIT, IRQ_ENABLE, CNT_CTRL
// and ERR_STATUS, and reads of a counter and ERR_STATUS after they counted and latched, complete
// in cycle 1 without effect: a read returns 0 and every register keeps its reset value.
AMO_TEST(amo_reg_rules_apb_reset) {
  struct Case {
    const char* name;
    bool write;
    uint32_t addr;
    uint32_t data;
    uint32_t reset;
  };
  const Case cases[] = {
      {"write of REGION_BASE_LO(2)", true, BZM_AMO_REGION_BASE_LO_OFFSET(2), 0xFFFFF000u, 0},
      {"write of REGION_BASE_HI(7)", true, BZM_AMO_REGION_BASE_HI_OFFSET(7), 0xFFFFu, 0},
      {"write of REGION_LIMIT_LO(0)", true, BZM_AMO_REGION_LIMIT_LO_OFFSET(0), 0x12345000u, 0},
      {"write of REGION_LIMIT_HI(4)", true, BZM_AMO_REGION_LIMIT_HI_OFFSET(4), 0x00AAu, 0},
      {"write of AGE_LIMIT", true, BZM_AMO_AGE_LIMIT_OFFSET, 3, BZM_AMO_AGE_LIMIT_RESET},
      {"write of IRQ_ENABLE", true, BZM_AMO_IRQ_ENABLE_OFFSET, kErrAll, 0},
      {"write of CNT_CTRL", true, BZM_AMO_CNT_CTRL_OFFSET, 1, 0},
      {"read of CNT_LOCAL", false, BZM_AMO_CNT_LOCAL_OFFSET, 0, 0},
      {"read of ERR_STATUS", false, BZM_AMO_ERR_STATUS_OFFSET, 0, 0},
  };
  const std::vector<RegisterInfo> list = register_list();
  for (const Case& c : cases) {
    setup(h);
    // counts and an error for the reads to find, were the reset not to clear them
    auto bad = atomic(kReqAtomic, 12, kTypeU32, kLocalBase, 0xF, 0, 0, 3, -1);
    one(h, bad);
    add_one(h, 4, kLocalBase + 0x80, 1, 0);
    h.wait_idle();
    ResetAccess access;
    access.write = c.write;
    access.addr = c.addr;
    access.data = c.data;
    int errors_before = h.rtl_errors();
    h.reset_unit(4, false, &access);
    if (h.rtl_errors() != errors_before) TB_ERROR("%s: the RTL reported an error or a failed assertion", c.name);
    if (access.ended != 1) TB_ERROR("%s set up in reset ended in cycle %d after reset, expected 1", c.name, access.ended);
    if (!c.write && access.rdata != 0) TB_ERROR("%s set up in reset returned %08x, expected 0", c.name, access.rdata);
    for (const RegisterInfo& reg : list) {
      uint32_t value = h.apb_read(reg.addr);
      if (value != reg.reset) TB_ERROR("%s set up in reset: %s reads %08x, expected %08x", c.name, reg.name, value, reg.reset);
    }
    uint32_t value = h.apb_read(c.addr);
    if (value != c.reset) TB_ERROR("%s set up in reset: the register reads %08x, expected %08x", c.name, value, c.reset);
  }
  setup(h);
  if (add_one(h, 4, kLocalBase + 0xC0, 1, 0).error) TB_ERROR("atomic after the resets answered with error");
  h.wait_idle();
  h.check_words_final(0);
}

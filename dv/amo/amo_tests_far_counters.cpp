#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "amo_steps.h"
#include "amo_tests.h"
#include "bzm_amo_regs.h"

namespace {

constexpr uint64_t kCounterBase = kRegionBase[kPolicyUncached] + 0xE000;
constexpr int kCounterId = 12;
constexpr uint64_t kOfferLead = 8;  // cycles from the start of a round to its offer

// EVENT CYCLES AT THE AXI PORT
std::vector<uint64_t> issue_cycles(const FarMem& far, size_t first = 0) {
  std::vector<uint64_t> cycles;
  for (size_t k = first; k < far.port_log.size(); ++k)
    if (far.port_log[k].aw_valid != kNever) cycles.push_back(far.port_log[k].aw_valid);
  return cycles;
}

std::vector<uint64_t> error_cycles(const FarMem& far, size_t first = 0) {
  std::vector<uint64_t> cycles;
  for (size_t k = first; k < far.port_log.size(); ++k)
    if (far.port_log[k].first_error() != kNever) cycles.push_back(far.port_log[k].first_error());
  std::sort(cycles.begin(), cycles.end());
  return cycles;
}

std::string port_cycles(const FarMem& far, size_t first, uint64_t offer) {
  std::string text;
  auto at = [&](uint64_t cycle) { return cycle == kNever ? std::string("-") : "+" + std::to_string(cycle - offer); };
  static const char* resp[] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  for (size_t k = first; k < far.port_log.size(); ++k) {
    const FarCycles& port = far.port_log[k];
    text += " [lane @" + std::to_string(port.addr & 63) + " AWVALID " + at(port.aw_valid) + " AW " + at(port.aw) + " B " +
            at(port.b) + " " + resp[port.bresp & 3];
    if (port.r != kNever) text += std::string(" R ") + at(port.r) + " " + resp[port.rresp & 3];
    text += "]";
  }
  return text;
}

void set_response_delays(AmoHarness& h, int b_delay, int r_delay) {
  h.far.config.b_delay_min = h.far.config.b_delay_max = b_delay;
  h.far.config.r_delay_min = h.far.config.r_delay_max = r_delay;
}

// A far ATOMIC ADD of 1 on the U32 lanes that `lanes` selects, a bit per lane, not yet sent
AmoRequest far_add(AmoHarness& h, uint64_t chunk, uint32_t lanes) {
  uint64_t mask = 0;
  for (int lane = 0; lane < 16; ++lane)
    if ((lanes >> lane) & 1) mask |= lane_mask(kTypeU32, lane);
  auto req = atomic(kReqAtomic, kAmoAdd, kTypeU32, chunk, mask, 0, kSemRelaxed, kCounterId, h.alloc_tag(kCounterId));
  for (int lane = 0; lane < 16; ++lane) req.set_operand(lane, 1);
  return req;
}

// ONE ROUND
// The request is offered in `offer`, the counters are cleared with the access phase in `access`
// unless it is kNever, and the round ends with the unit idle.
bool run_round(AmoHarness& h, Events& events, const AmoRequest& req, bool error, uint64_t offer, uint64_t access) {
  events.send_at(offer, req);
  if (access != kNever && !events.clear_at(access)) return false;
  if (h.cycle < offer && !events.tick_to(offer)) return false;
  AmoResponse rsp;
  if (!h.wait_response(req.id, req.tag, &rsp)) return false;
  if (rsp.error != error)
    TB_ERROR("%s id %d tag %d answered %s, expected %s", req_op_name(req.op), req.id, req.tag, rsp.error ? "with error" : "OKAY",
             error ? "error" : "OKAY");
  return h.wait_idle();
}

void check_counters(AmoHarness& h, Events& events, const char* when) {
  events.check(BZM_AMO_CNT_FAR_OFFSET, "CNT_FAR", events.count(issue_cycles(h.far), h.cycle), when);
  events.check(BZM_AMO_CNT_FAR_ERR_OFFSET, "CNT_FAR_ERR", events.count(error_cycles(h.far), h.cycle), when);
}

std::vector<int64_t> relative(const std::vector<uint64_t>& cycles, uint64_t offer) {
  std::vector<int64_t> offsets;
  for (uint64_t cycle : cycles) offsets.push_back(int64_t(cycle) - int64_t(offer));
  return offsets;
}

std::string offsets_text(const std::vector<int64_t>& offsets) {
  std::string text;
  for (int64_t offset : offsets) text += (text.empty() ? "+" : ", +") + std::to_string(offset);
  return text;
}

// SWEEPS
struct Sweep {
  std::string name;
  std::function<AmoRequest()> make;  // the request of a new round
  bool error = false;  // it is answered with error
  std::function<std::vector<uint64_t>(size_t first)> marks;  // event cycles of the round's AXI atomics
};

// Runs one round after a clear to find the event cycles from the offer. Empty when the round failed.
std::vector<int64_t> calibrate(AmoHarness& h, Events& events, const Sweep& sweep) {
  events.clear_now();
  AmoRequest req = sweep.make();
  uint64_t offer = h.cycle + kOfferLead;
  size_t first = h.far.port_log.size();
  if (!run_round(h, events, req, sweep.error, offer, kNever)) return {};
  std::vector<int64_t> offsets = relative(sweep.marks(first), offer);
  std::printf("%s: events at offer %s;%s\n", sweep.name.c_str(), offsets_text(offsets).c_str(),
              port_cycles(h.far, first, offer).c_str());
  if (offsets.empty()) TB_ERROR("%s: the calibration round shows no event", sweep.name.c_str());
  check_counters(h, events, (sweep.name + ", no clear after the offer").c_str());
  return offsets;
}

// The timing of every round must repeat the calibration, or the clear or read was not placed
// where the sweep says.
void check_repeat(const Sweep& sweep, const std::vector<int64_t>& found, const std::vector<int64_t>& expected) {
  if (found != expected)
    TB_ERROR("testbench: %s: events at offer %s, the calibration round had %s", sweep.name.c_str(), offsets_text(found).c_str(),
             offsets_text(expected).c_str());
}

// The clear's access phase runs from `before` cycles before the first event to `after` cycles
// after the last.
void sweep_clear(AmoHarness& h, Events& events, const Sweep& sweep, int before, int after) {
  std::vector<int64_t> base = calibrate(h, events, sweep);
  if (base.empty() || h.hung) return;
  for (int64_t shift = base.front() - before; shift <= base.back() + after && !h.hung; ++shift) {
    AmoRequest req = sweep.make();
    uint64_t offer = h.cycle + kOfferLead;
    uint64_t access = uint64_t(int64_t(offer) + shift);
    size_t first = h.far.port_log.size();
    if (!run_round(h, events, req, sweep.error, offer, access)) return;
    std::vector<int64_t> found = relative(sweep.marks(first), offer);
    check_repeat(sweep, found, base);
    char when[160];
    std::snprintf(when, sizeof when, "%s, clear access at offer+%lld, first event%+lld", sweep.name.c_str(),
                  (long long)shift, (long long)(shift - base.front()));
    std::printf("%s: expected CNT_FAR %" PRIu64 ", CNT_FAR_ERR %" PRIu64 "\n", when,
                events.count(issue_cycles(h.far), h.cycle), events.count(error_cycles(h.far), h.cycle));
    check_counters(h, events, when);
  }
}

// Reads `addr` once per round with the access phase from `before` cycles before the event to
// `after` cycles after it, then again once the unit is idle.
void sweep_read(AmoHarness& h, Events& events, const Sweep& sweep, uint32_t addr, const char* counter,
                const std::function<std::vector<uint64_t>()>& counted, int before, int after) {
  std::vector<int64_t> base = calibrate(h, events, sweep);
  if (base.empty() || h.hung) return;
  for (int64_t shift = base.front() - before; shift <= base.front() + after && !h.hung; ++shift) {
    events.clear_now();
    AmoRequest req = sweep.make();
    uint64_t offer = h.cycle + kOfferLead;
    size_t first = h.far.port_log.size();
    events.send_at(offer, req);
    uint64_t setup = uint64_t(int64_t(offer) + shift - 1);
    if (!events.tick_to(setup)) return;
    char when[160];
    std::snprintf(when, sizeof when, "%s, read access at offer+%lld, event%+lld", sweep.name.c_str(), (long long)shift,
                  (long long)(shift - base.front()));
    uint64_t expected = events.count(counted(), setup);
    std::printf("%s: expected %s %" PRIu64 "\n", when, counter, expected);
    events.check(addr, counter, expected, when);
    AmoResponse rsp;
    if (!h.wait_response(req.id, req.tag, &rsp) || !h.wait_idle()) return;
    if (rsp.error != sweep.error) TB_ERROR("%s: answered %s", when, rsp.error ? "with error" : "OKAY");
    check_repeat(sweep, relative(sweep.marks(first), offer), base);
    check_counters(h, events, when);
  }
}

}  // namespace

// CNT_FAR AGAINST A CLEAR
// A one-lane far REDUCE whose AW waits k = 0, 1 and 5 cycles for AWREADY. A calibration round
// finds the first AWVALID cycle v from the offer, and later rounds place the clear's access
// phase A from v-2 to v+3. CNT_FAR counts the AXI atomic in its first AWVALID cycle, whatever
// AWREADY does, and the clear drops only events before A, so CNT_FAR reads 1 for A <= v and 0 for
// A > v.
AMO_TEST(amo_far_count_clear) {
  rules_setup(h);
  Events events(h);
  uint64_t chunk = kCounterBase;
  for (int wait : {0, 1, 5}) {
    h.far.config.aw_wait = wait;
    Sweep sweep;
    sweep.name = "REDUCE, AWREADY low for " + std::to_string(wait) + " cycles";
    sweep.make = [&] {
      chunk += 0x40;
      return far_reduce(h, chunk, kCounterId);
    };
    sweep.marks = [&](size_t first) { return issue_cycles(h.far, first); };
    sweep_clear(h, events, sweep, 2, 3);
  }
  h.far.config.aw_wait = -1;
  h.wait_idle();
  h.check_words_final(0);
}

// CNT_FAR_ERR AGAINST A CLEAR, ONE LANE
// A one-lane far ATOMIC, so its AXI atomic has an R and a B, four cycles apart in either order
// or in one cycle. Cases: R with SLVERR and B OKAY, R OKAY and B with DECERR, and both failing.
// The clear's access phase A runs from e-2 to e+3 around the first response with an error, in
// cycle e. The AXI atomic counts once, in e, so CNT_FAR_ERR reads 1 for A <= e and 0 for A > e,
// also when the second response fails after A.
AMO_TEST(amo_far_error_clear_r) {
  rules_setup(h);
  Events events(h);
  uint64_t chunk = kCounterBase;
  struct Case {
    const char* name;
    int bresp, rresp;
    int b_delay, r_delay;
  };
  const Case cases[] = {
      {"R SLVERR, then B OKAY", kRespOkay, kRespSlvErr, 4, 0},
      {"B OKAY, then R SLVERR", kRespOkay, kRespSlvErr, 0, 4},
      {"B DECERR, then R OKAY", kRespDecErr, kRespOkay, 0, 4},
      {"R OKAY, then B DECERR", kRespDecErr, kRespOkay, 4, 0},
      {"R SLVERR, then B DECERR", kRespDecErr, kRespSlvErr, 4, 0},
      {"B DECERR, then R SLVERR", kRespDecErr, kRespSlvErr, 0, 4},
      {"B and R SLVERR in one cycle", kRespSlvErr, kRespSlvErr, 2, 2},
  };
  for (const Case& c : cases) {
    if (h.hung) return;
    set_response_delays(h, c.b_delay, c.r_delay);
    Sweep sweep;
    sweep.name = std::string("ATOMIC, ") + c.name;
    sweep.error = true;
    sweep.make = [&] {
      chunk += 0x40;
      h.board.error_lines.insert(chunk >> 7);
      h.far.force_responses(chunk, c.bresp, c.rresp);
      return far_add(h, chunk, 0x1);
    };
    sweep.marks = [&](size_t first) { return error_cycles(h.far, first); };
    sweep_clear(h, events, sweep, 2, 3);
  }
  h.wait_idle();
  h.check_words_final(0);
}

// CNT_FAR_ERR AGAINST A CLEAR, SEVERAL LANES
// A far ATOMIC on lanes 0 to 5 is six AXI atomics of one ID. AWREADY waits three cycles on each,
// so their responses come four cycles apart, each R two cycles after its B. Lane 1 has B SLVERR,
// lane 2 R DECERR and lane 4 both SLVERR; the others are OKAY. The clear's access phase A runs
// from two cycles before the first error response to three after the last, and CNT_FAR_ERR must
// then read the number of failing AXI atomics whose first error response came in A or later.
AMO_TEST(amo_far_error_clear_lanes) {
  rules_setup(h);
  Events events(h);
  h.far.config.aw_wait = 3;
  set_response_delays(h, 0, 2);
  uint64_t chunk = kCounterBase;
  Sweep sweep;
  sweep.name = "ATOMIC on six lanes, errors on lanes 1, 2 and 4";
  sweep.error = true;
  sweep.make = [&] {
    chunk += 0x40;
    h.board.error_lines.insert(chunk >> 7);
    h.far.force_responses(chunk + 4, kRespSlvErr, kRespOkay);
    h.far.force_responses(chunk + 8, kRespOkay, kRespDecErr);
    h.far.force_responses(chunk + 16, kRespSlvErr, kRespSlvErr);
    return far_add(h, chunk, 0x3F);
  };
  sweep.marks = [&](size_t first) { return error_cycles(h.far, first); };
  sweep_clear(h, events, sweep, 2, 3);
  h.far.config.aw_wait = -1;
  h.wait_idle();
  h.check_words_final(0);
}

// FAR COUNTER READS AT THE EVENT
// One read per round, after a clear well before the offer, with its access phase from two cycles
// before the event to ten after it. A read set up in cycle s shows the events up to s-2, so the
// counter reads 1 from the read set up two cycles after the event on. Events: the first AWVALID
// cycle of a far REDUCE with AWREADY at once and after five cycles (CNT_FAR), and the first error
// response of a far ATOMIC, an R with SLVERR four cycles before an OKAY B, or a B with DECERR four
// cycles before an OKAY R (CNT_FAR_ERR).
AMO_TEST(amo_far_counter_read) {
  rules_setup(h);
  Events events(h);
  uint64_t chunk = kCounterBase;
  auto issued = [&] { return issue_cycles(h.far); };
  auto failed = [&] { return error_cycles(h.far); };

  // CNT_FAR
  for (int wait : {0, 5}) {
    if (h.hung) return;
    h.far.config.aw_wait = wait;
    Sweep sweep;
    sweep.name = "REDUCE, AWREADY low for " + std::to_string(wait) + " cycles";
    sweep.make = [&] {
      chunk += 0x40;
      return far_reduce(h, chunk, kCounterId);
    };
    sweep.marks = [&](size_t first) { return issue_cycles(h.far, first); };
    sweep_read(h, events, sweep, BZM_AMO_CNT_FAR_OFFSET, "CNT_FAR", issued, 2, 10);
  }
  h.far.config.aw_wait = -1;

  // CNT_FAR_ERR
  struct Case {
    const char* name;
    int bresp, rresp;
    int b_delay, r_delay;
  };
  const Case cases[] = {{"R SLVERR, then B OKAY", kRespOkay, kRespSlvErr, 4, 0},
                        {"B DECERR, then R OKAY", kRespDecErr, kRespOkay, 0, 4}};
  for (const Case& c : cases) {
    if (h.hung) return;
    set_response_delays(h, c.b_delay, c.r_delay);
    Sweep sweep;
    sweep.name = std::string("ATOMIC, ") + c.name;
    sweep.error = true;
    sweep.make = [&] {
      chunk += 0x40;
      h.board.error_lines.insert(chunk >> 7);
      h.far.force_responses(chunk, c.bresp, c.rresp);
      return far_add(h, chunk, 0x1);
    };
    sweep.marks = [&](size_t first) { return error_cycles(h.far, first); };
    sweep_read(h, events, sweep, BZM_AMO_CNT_FAR_ERR_OFFSET, "CNT_FAR_ERR", failed, 2, 10);
  }
  h.wait_idle();
  h.check_words_final(0);
}

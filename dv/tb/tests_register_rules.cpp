#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint32_t kErrAll = BZM_ERR_STATUS_ALL_MASK;
constexpr uint32_t kCtrlFields = BZM_CTRL_MERGE_MODE_MASK | BZM_CTRL_DEFAULT_POLICY_MASK;

// REGISTER MAP
struct RegisterInfo {
  uint32_t addr;
  const char* name;
  uint32_t reset;  // whole register after reset
  uint32_t read_mask;  // bits that may read as 1
  uint32_t write_mask;  // bits a write stores and reads back, 0 when the register stores none
};

std::vector<RegisterInfo> register_list() {
  std::vector<RegisterInfo> list = {
      {kRegId, "ID", kIdValue, ~0u, 0},
      {kRegCtrl, "CTRL", 0, kCtrlFields | kCtrlCleanBusy, kCtrlFields},
      {kRegFairPeriod, "FAIR_PERIOD", kFairPeriodReset, BZM_FAIR_PERIOD_CYCLES_MASK, BZM_FAIR_PERIOD_CYCLES_MASK},
      {kRegErrStatus, "ERR_STATUS", 0, kErrAll, 0},
      {kRegIrqEnable, "IRQ_ENABLE", 0, kErrAll, kErrAll},
      {kRegFwtCtrl, "FWT_CTRL", 0, BZM_FWT_CTRL_LINES_MASK, 0},
      {kRegCntCtrl, "CNT_CTRL", 0, 0, 0},
      {kRegCntMerge, "CNT_MERGE", 0, ~0u, 0},
      {kRegCntAcqStall, "CNT_ACQ_STALL", 0, ~0u, 0},
      {kRegCntRdBytesLo, "CNT_RD_BYTES_LO", 0, ~0u, 0},
      {kRegCntRdBytesHi, "CNT_RD_BYTES_HI", 0, ~0u, 0},
      {kRegCntWrBytesLo, "CNT_WR_BYTES_LO", 0, ~0u, 0},
      {kRegCntWrBytesHi, "CNT_WR_BYTES_HI", 0, ~0u, 0},
      {kRegCntRdErr, "CNT_RD_ERR", 0, ~0u, 0},
      {kRegCntWrErr, "CNT_WR_ERR", 0, ~0u, 0},
      {kRegCntPoisonDrop, "CNT_POISON_DROP", 0, ~0u, 0},
  };
  static char names[kGroups + 5 * kRegions][24];
  int n = 0;
  for (int g = 0; g < kGroups; ++g) {
    std::snprintf(names[n], sizeof names[n], "CNT_ALLOC(%d)", g);
    list.push_back({reg_cnt_alloc(g), names[n++], 0, ~0u, 0});
  }
  const struct {
    uint32_t offset;
    const char* name;
    uint32_t mask;
  } fields[] = {{kRegRegionBaseLo, "REGION_BASE_LO", BZM_REGION_BASE_LO_ADDR_MASK},
                {kRegRegionBaseHi, "REGION_BASE_HI", BZM_REGION_BASE_HI_ADDR_MASK},
                {kRegRegionLimitLo, "REGION_LIMIT_LO", BZM_REGION_LIMIT_LO_ADDR_MASK},
                {kRegRegionLimitHi, "REGION_LIMIT_HI", BZM_REGION_LIMIT_HI_ADDR_MASK},
                {kRegRegionCtrl, "REGION_CTRL", BZM_REGION_CTRL_ENABLE_MASK | BZM_REGION_CTRL_POLICY_MASK}};
  for (int r = 0; r < kRegions; ++r)
    for (const auto& field : fields) {
      std::snprintf(names[n], sizeof names[n], "%s(%d)", field.name, r);
      list.push_back({region_reg(r, field.offset), names[n++], 0, field.mask, field.mask});
    }
  return list;
}

// PORT EVENTS AND SCHEDULED ACTIONS
// Records the cycle of every R beat, W beat and B error at the AXI port, runs actions in the
// cycle they are scheduled for, and gives the counter values the Registers section allows.
class Events {
 public:
  explicit Events(Harness& h) : h_(h), r_(h.mem->r_beats), w_(h.mem->w_beats), b_(h.mem->b_errors) {
    h.tick_hook = [this](uint64_t cycle) { sample(cycle); };
  }
  ~Events() { h_.tick_hook = nullptr; }

  std::vector<uint64_t> r_beats, w_beats, b_errors;

  // An action for cycle c runs after the edge that ends c-1, so a request sent then is offered
  // in cycle c+1 and a B released then can be offered in cycle c+1.
  void at(uint64_t cycle, std::function<void()> action) {
    if (cycle <= h_.cycle) TB_ERROR("testbench: action for cycle %llu scheduled in cycle %llu", (unsigned long long)cycle,
                                    (unsigned long long)h_.cycle);
    actions_.emplace(cycle, std::move(action));
  }

  // Sends `req` so that it is offered in cycle `offer`.
  void send_at(uint64_t offer, const Request& req) {
    at(offer - 1, [this, req] { h_.send(req); });
  }

  // Counter clear with its access phase in `access`, or an error when that cycle has passed.
  bool clear_at(uint64_t access) {
    if (!write_at(access, kRegCntCtrl, BZM_CNT_CTRL_CLEAR_MASK)) return false;
    cleared_ = access;
    return true;
  }
  void clear_now() { clear_at(h_.cycle + 1); }

  bool write_at(uint64_t access, uint32_t addr, uint32_t data) {
    if (!tick_to(access - 1)) return false;
    h_.apb_write(addr, data);
    return true;
  }

  bool tick_to(uint64_t cycle) {
    if (h_.cycle > cycle) {
      TB_ERROR("testbench: cycle %llu already passed (now %llu)", (unsigned long long)cycle, (unsigned long long)h_.cycle);
      return false;
    }
    while (h_.cycle < cycle && !h_.stop()) h_.tick();
    return !h_.stop();
  }

  uint64_t cleared() const { return cleared_; }

  // events from the last clear's access phase up to the second cycle before `setup`
  uint64_t count(const std::vector<uint64_t>& events, uint64_t setup) const {
    uint64_t n = 0;
    for (uint64_t cycle : events) n += cycle >= cleared_ && cycle + 2 <= setup;
    return n;
  }

  // cycles a+1 to r of every acquire, from the clear on, up to the second cycle before `setup`
  uint64_t acquire_stall(uint64_t setup) const {
    uint64_t n = 0;
    for (const auto& entry : h_.accept_cycle) {
      if (!acquires_.count(entry.first)) continue;
      auto answer = h_.answer_cycle.find(entry.first);
      uint64_t last = setup - 2;
      if (answer != h_.answer_cycle.end() && answer->second >= entry.second) last = std::min(last, answer->second);
      uint64_t first = std::max(entry.second + 1, cleared_);
      if (last >= first) n += last - first + 1;
    }
    return n;
  }
  void note_acquire(int id, int tag) { acquires_[Harness::key(id, tag)] = true; }

  // Reads `addr` now and compares it with `expected`.
  bool check(uint32_t addr, const char* name, uint64_t expected, const char* when) {
    uint64_t setup = h_.cycle;
    uint32_t value = h_.apb_read(addr);
    ++checks;
    if (value == uint32_t(expected)) return true;
    TB_ERROR("%s read with setup @%llu (%s): %u, expected %llu", name, (unsigned long long)setup, when, value,
             (unsigned long long)expected);
    return false;
  }
  int checks = 0;

 private:
  void sample(uint64_t cycle) {
    if (h_.mem->r_beats != r_) r_beats.push_back(cycle);
    if (h_.mem->w_beats != w_) w_beats.push_back(cycle);
    if (h_.mem->b_errors != b_) b_errors.push_back(cycle);
    r_ = h_.mem->r_beats;
    w_ = h_.mem->w_beats;
    b_ = h_.mem->b_errors;
    // the due actions are taken out before they run, so one may schedule another
    auto range = actions_.equal_range(cycle + 1);
    std::vector<std::function<void()>> due;
    for (auto it = range.first; it != range.second; ++it) due.push_back(it->second);
    actions_.erase(range.first, range.second);
    for (auto& action : due) action();
  }
  Harness& h_;
  uint64_t r_, w_, b_;
  uint64_t cleared_ = 0;
  std::multimap<uint64_t, std::function<void()>> actions_;
  std::map<int, bool> acquires_;
};

void rules_setup(Harness& h) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  fast_slave(h);
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 20;
}

Request request(Harness& h, int op, int scope, uint64_t addr, uint64_t mask, int id) {
  Request req = make_request(op, scope, addr, mask, id, h.alloc_tag(id));
  fill_random(h, req);
  return req;
}

// A write-through write of `line` whose B memory holds and answers with `resp`. The write's B
// latency has passed on return, so a release alone decides when the B comes.
void held_failing_write(Harness& h, uint64_t line, int resp, int id) {
  h.model.track_line(line, false);
  h.mem->force_write_error(line, resp);
  h.mem->hold_write_line(line);
  expect_error(transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, id), false, "write-through write");
  for (uint64_t start = h.cycle; h.mem->writes_in_flight() == 0 && h.cycle - start < 200 && !h.stop();) h.tick();
  h.run(40);
}

// Cycles from a release_write_line run as an action in cycle c to the B handshake, found once.
uint64_t b_lag(Harness& h, Events& events, uint64_t& next_line) {
  uint64_t line = next_line++;
  held_failing_write(h, line, kRespSlvErr, 4);
  size_t seen = events.b_errors.size();
  uint64_t release = h.cycle + 2;
  events.at(release, [&h, line] { h.mem->release_write_line(line); });
  for (uint64_t start = h.cycle; events.b_errors.size() == seen; h.tick())
    if (h.stop() || h.cycle - start > 200) {
      TB_ERROR("no B error within 200 cycles of its release");
      return kNever;
    }
  uint64_t lag = events.b_errors.back() - release;
  TB_INFO("B handshake %llu cycles after the release action", (unsigned long long)lag);
  h.drain();
  h.apb_write(kRegFwtCtrl, BZM_FWT_CTRL_CLEAR_MASK);
  h.apb_write(kRegErrStatus, kErrAll);
  return lag;
}

}  // namespace

// RESET VALUES
// Every register reads its exact reset value after a reset from a random initial state, and
// again after every writable field was set to ones, errors were latched, a failed-write line
// was entered and every counter had counted.
BZM_TEST(reg_rules_reset_values) {
  const std::vector<RegisterInfo> list = register_list();
  auto check_all = [&](const char* when) {
    for (const RegisterInfo& reg : list) {
      bool slverr = false;
      uint32_t value = h.apb_read(reg.addr, &slverr);
      if (slverr) TB_ERROR("%s: PSLVERR on a read of %s", when, reg.name);
      if (value != reg.reset) TB_ERROR("%s: %s reads %08x, expected %08x", when, reg.name, value, reg.reset);
    }
  };
  h.reset_slice();
  check_all("after the first reset");

  rules_setup(h);
  Events events(h);
  for (const RegisterInfo& reg : list)
    if (reg.write_mask && reg.addr != kRegCtrl) h.apb_write(reg.addr, ~0u);
  h.apb_write(kRegCtrl, kCtrlFields);
  h.model.track_line(line_of(kWtBase) + 40, false);
  h.mem->force_write_error(line_of(kWtBase) + 40, kRespSlvErr);
  h.mem->force_read_error(line_of(kWbBase) + 40, kRespSlvErr);
  h.model.track_line(line_of(kWbBase) + 40, false);
  // DEFAULT_POLICY is now UC and every region holds only the last page, so both lines are uncached
  transact(h, kOpWrite, kScopeDie, line_addr(line_of(kWtBase) + 40), ~0ull, 4);
  transact(h, kOpRead, kScopeDie, line_addr(line_of(kWbBase) + 40), ~0ull, 8);
  h.drain();
  h.run(4);
  uint32_t status = h.apb_read(kRegErrStatus);
  uint32_t fwt = h.apb_read(kRegFwtCtrl);
  uint32_t wr_bytes = h.apb_read(kRegCntWrBytesLo);
  if ((status & (kErrRd | kErrWr)) != (kErrRd | kErrWr) || fwt != 1 || wr_bytes == 0)
    TB_ERROR("before the second reset: ERR_STATUS %08x, FWT_CTRL %u, CNT_WR_BYTES_LO %u; expected RD_ERR and WR_ERR, 1 line, some bytes",
             status, fwt, wr_bytes);
  h.reset_slice();
  check_all("after the second reset");
}

// BITS OUTSIDE THE FIELDS
// Every mapped register reads 0 outside its fields. A read-write register written with a field
// pattern and ones in every other bit reads the pattern back. Writes of ones outside the fields
// of ERR_STATUS, FWT_CTRL and CNT_CTRL clear nothing, and one to CTRL.CLEAN_BUSY sets nothing.
BZM_TEST(reg_rules_unlisted_bits) {
  rules_setup(h);
  Events events(h);
  const std::vector<RegisterInfo> list = register_list();
  for (const RegisterInfo& reg : list) {
    uint32_t value = h.apb_read(reg.addr);
    if (value & ~reg.read_mask) TB_ERROR("%s reads %08x, bits %08x outside its fields", reg.name, value, value & ~reg.read_mask);
    if (!reg.write_mask) continue;
    for (uint32_t pattern : {0xA5A5A5A5u, 0x5A5A5A5Au, ~0u}) {
      uint32_t fields = pattern & reg.write_mask;
      // CTRL keeps write-back as the default policy, so that no clean walk starts
      if (reg.addr == kRegCtrl) fields &= BZM_CTRL_MERGE_MODE_MASK;
      h.apb_write(reg.addr, fields | ~reg.write_mask);
      uint32_t back = h.apb_read(reg.addr);
      if (back != fields)
        TB_ERROR("%s written %08x reads %08x, expected %08x", reg.name, fields | ~reg.write_mask, back, fields);
    }
    h.apb_write(reg.addr, reg.reset);
  }
  standard_setup(h);
  rules_setup(h);

  // CLEAN_BUSY is read-only
  h.apb_write(kRegCtrl, kCtrlCleanBusy | ~(kCtrlFields | kCtrlCleanBusy));
  h.run(2);
  uint32_t ctrl = h.apb_read(kRegCtrl);
  if (ctrl != 0) TB_ERROR("CTRL reads %08x after a write of ones outside MERGE_MODE and DEFAULT_POLICY, expected 0", ctrl);

  // a latched error, a failed-write line and counted events
  uint64_t line = line_of(kWtBase) + 60;
  h.model.track_line(line, false);
  h.mem->force_write_error(line, kRespSlvErr);
  transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 4);
  h.drain();
  h.run(4);
  uint32_t bytes = h.apb_read(kRegCntWrBytesLo);
  uint32_t errors = h.apb_read(kRegCntWrErr);
  if (!(h.apb_read(kRegErrStatus) & kErrWr) || h.apb_read(kRegFwtCtrl) != 1 || bytes == 0 || errors != 1) {
    TB_ERROR("the failing write did not set WR_ERR, one failed-write line and the write counters");
    return;
  }

  h.apb_write(kRegErrStatus, ~kErrAll);
  uint32_t status = h.apb_read(kRegErrStatus);
  if (status != kErrWr) TB_ERROR("ERR_STATUS reads %08x after a write of ones outside its bits, expected %08x", status, kErrWr);
  h.apb_write(kRegFwtCtrl, ~BZM_FWT_CTRL_CLEAR_MASK);
  h.run(2);
  uint32_t fwt = h.apb_read(kRegFwtCtrl);
  if (fwt != 1) TB_ERROR("FWT_CTRL reads %u after a write of ones outside bit 0, expected 1", fwt);
  h.apb_write(kRegCntCtrl, ~BZM_CNT_CTRL_CLEAR_MASK);
  h.run(2);
  if (h.apb_read(kRegCntWrBytesLo) != bytes || h.apb_read(kRegCntWrErr) != errors)
    TB_ERROR("a CNT_CTRL write of ones outside bit 0 changed the counters");
  if (h.apb_read(kRegCntCtrl) != 0) TB_ERROR("CNT_CTRL does not read 0");

  // the listed bits still act
  h.apb_write(kRegErrStatus, kErrWr);
  h.apb_write(kRegFwtCtrl, BZM_FWT_CTRL_CLEAR_MASK);
  h.apb_write(kRegCntCtrl, BZM_CNT_CTRL_CLEAR_MASK);
  h.run(2);
  if (h.apb_read(kRegErrStatus) != 0 || h.apb_read(kRegFwtCtrl) != 0 || h.apb_read(kRegCntWrErr) != 0)
    TB_ERROR("writes of 1 to ERR_STATUS.WR_ERR, FWT_CTRL[0] and CNT_CTRL[0] did not clear");
  h.drain();
}

// COUNTERS AT THE CYCLE OF THE EVENT
// For every counter whose event is seen at the ports, a read with its setup phase in t+1 after
// the event in t must not include it, and reads with the setup in t+2 and t+3 must. The events
// are an R beat, a W beat, a B with SLVERR or DECERR, the answer of an acquire and the cycle
// after the acceptance of a waiting one.
BZM_TEST(reg_rules_counter_read) {
  rules_setup(h);
  Events events(h);
  events.clear_now();
  char when[112];
  uint64_t next_line = line_of(kWtBase) + 100;

  // a beat of a read (requester 5) or of a write-through write (requester 6)
  for (uint64_t offset = 1; offset <= 3 && !h.stop(); ++offset) {
    for (int write = 0; write <= 1; ++write) {
      uint64_t line = line_of(write ? kWtBase : kWbBase) + 200 + offset * 2 + uint64_t(write);
      h.model.track_line(line, false);
      const std::vector<uint64_t>& beats = write ? events.w_beats : events.r_beats;
      size_t seen = beats.size();
      int id = write ? 6 : 5;
      int tag = post(h, write ? kOpWrite : kOpRead, kScopeDie, line_addr(line), ~0ull, id);
      for (uint64_t start = h.cycle; beats.size() == seen && !h.stop(); h.tick())
        if (h.cycle - start > 500) {
          TB_ERROR("no %s beat within 500 cycles", write ? "W" : "R");
          return;
        }
      uint64_t t = beats[seen];
      events.tick_to(t + offset);
      std::snprintf(when, sizeof when, "first %s beat @%llu, setup at t+%llu", write ? "W" : "R", (unsigned long long)t,
                    (unsigned long long)offset);
      uint32_t lo = write ? kRegCntWrBytesLo : kRegCntRdBytesLo;
      uint64_t expected = 32 * events.count(beats, h.cycle);
      uint64_t before = 32 * events.count(beats, t + 1);
      events.check(lo, write ? "CNT_WR_BYTES_LO" : "CNT_RD_BYTES_LO", expected, when);
      if ((offset == 1) != (expected == before)) TB_ERROR("testbench: the expected count does not follow the offset");
      events.check(lo + 4, write ? "CNT_WR_BYTES_HI" : "CNT_RD_BYTES_HI", 0, "after a read of the low half");
      result(h, id, tag);
      h.drain();
    }
  }

  // B errors
  for (int resp : {kRespSlvErr, kRespDecErr}) {
    for (uint64_t offset = 1; offset <= 3 && !h.stop(); ++offset) {
      uint64_t line = next_line++;
      held_failing_write(h, line, resp, 4);
      size_t seen = events.b_errors.size();
      h.mem->release_write_line(line);
      for (uint64_t start = h.cycle; events.b_errors.size() == seen && !h.stop(); h.tick())
        if (h.cycle - start > 200) {
          TB_ERROR("no B error within 200 cycles of its release");
          return;
        }
      uint64_t t = events.b_errors.back();
      events.tick_to(t + offset);
      std::snprintf(when, sizeof when, "%s B @%llu, setup at t+%llu", resp == kRespSlvErr ? "SLVERR" : "DECERR",
                    (unsigned long long)t, (unsigned long long)offset);
      events.check(kRegCntWrErr, "CNT_WR_ERR", events.count(events.b_errors, h.cycle), when);
      h.drain();
      h.apb_write(kRegFwtCtrl, BZM_FWT_CTRL_CLEAR_MASK);
    }
  }

  // acquires: one with an empty wait, read after its answer, and one waiting on a held fill,
  // read after its acceptance
  for (uint64_t offset = 1; offset <= 3 && !h.stop(); ++offset) {
    Request acquire = request(h, kOpAcquire, kScopeDevice, 0, 0, 13);
    events.note_acquire(13, acquire.tag);
    h.send(acquire);
    if (!wait_answered(h, 13, acquire.tag, 200)) {
      TB_ERROR("acquire with an empty wait unanswered after 200 cycles");
      return;
    }
    uint64_t a = h.accept_cycle[Harness::key(13, acquire.tag)], r = h.answer_cycle[Harness::key(13, acquire.tag)];
    events.tick_to(r + offset);
    std::snprintf(when, sizeof when, "acquire accepted @%llu answered @%llu, setup at r+%llu", (unsigned long long)a,
                  (unsigned long long)r, (unsigned long long)offset);
    events.check(kRegCntAcqStall, "CNT_ACQ_STALL", events.acquire_stall(h.cycle), when);
    h.drain();

    uint64_t line = line_of(kWbBase) + 300 + offset;
    int read = 0, waiting = 0;
    if (!acquire_behind_held_fill(h, line, read, waiting)) return;
    events.note_acquire(13, waiting);
    a = h.accept_cycle[Harness::key(13, waiting)];
    events.tick_to(a + offset);
    std::snprintf(when, sizeof when, "waiting acquire accepted @%llu, setup at a+%llu", (unsigned long long)a,
                  (unsigned long long)offset);
    events.check(kRegCntAcqStall, "CNT_ACQ_STALL", events.acquire_stall(h.cycle), when);
    h.mem->release_line(line);
    result(h, 9, read);
    result(h, 13, waiting);
    h.drain();
  }
  TB_INFO("%d counter reads checked", events.checks);
}

// COUNTER CLEAR
// A CNT_CTRL clear with its access phase in A drops the events before A and counts those from A
// on. The access phase is put in t-1, t and t+1 of a B error in t, of the first and the last R
// and W beats of a burst, and of an acquire's answer. A read set up in A+1 returns 0 and a read
// after the events returns those from A on. A write of 0 to CNT_CTRL clears nothing.
BZM_TEST(reg_rules_counter_clear) {
  rules_setup(h);
  Events events(h);
  events.clear_now();
  char when[112];
  uint64_t next_line = line_of(kWtBase) + 400;
  uint64_t lag = b_lag(h, events, next_line);
  if (lag == kNever) return;

  // B error in t, clear with access in t + shift
  for (int shift = -1; shift <= 1 && !h.stop(); ++shift) {
    uint64_t line = next_line++;
    held_failing_write(h, line, kRespSlvErr, 4);
    uint64_t t = h.cycle + 10;
    events.at(t - lag, [&h, line] { h.mem->release_write_line(line); });
    uint64_t access = uint64_t(int64_t(t) - shift);
    if (!events.clear_at(access)) return;
    events.check(kRegCntWrErr, "CNT_WR_ERR", 0, "setup in the cycle after the clear's access phase");
    h.run(4);
    if (events.b_errors.empty() || events.b_errors.back() != t) {
      TB_ERROR("testbench: the B error came @%llu, not @%llu", (unsigned long long)(events.b_errors.empty() ? 0 : events.b_errors.back()),
               (unsigned long long)t);
      return;
    }
    std::snprintf(when, sizeof when, "B error @%llu, clear access @%llu", (unsigned long long)t, (unsigned long long)access);
    events.check(kRegCntWrErr, "CNT_WR_ERR", access <= t ? 1 : 0, when);
    h.drain();
    h.apb_write(kRegFwtCtrl, BZM_FWT_CTRL_CLEAR_MASK);
  }

  // R and W beats: a round finds the beats of a burst, the next ones clear around them
  for (int write = 0; write <= 1 && !h.stop(); ++write) {
    const std::vector<uint64_t>& beats = write ? events.w_beats : events.r_beats;
    uint32_t lo = write ? kRegCntWrBytesLo : kRegCntRdBytesLo;
    const char* name = write ? "CNT_WR_BYTES_LO" : "CNT_RD_BYTES_LO";
    int64_t first_offset = -1, last_offset = -1;
    for (int round = 0; round < 7 && !h.stop(); ++round) {
      uint64_t line = line_of(write ? kWtBase : kWbBase) + 500 + uint64_t(round) + (write ? 0 : 40);
      h.model.track_line(line, false);
      Request req = request(h, write ? kOpWrite : kOpRead, kScopeDie, line_addr(line), ~0ull, write ? 6 : 5);
      uint64_t offer = h.cycle + 4;
      events.send_at(offer, req);
      size_t seen = beats.size();
      uint64_t access = kNever;
      if (round > 0) {
        // rounds 1 to 3 around the first beat, 4 to 6 around the last
        int64_t anchor = round <= 3 ? first_offset : last_offset;
        access = uint64_t(int64_t(offer) + anchor + (round - 1) % 3 - 1);
        if (!events.clear_at(access)) return;
        events.check(lo, name, 0, "setup in the cycle after the clear's access phase");
      }
      if (!wait_answered(h, req.id, req.tag, 1000)) {
        TB_ERROR("%s unanswered", write ? "write" : "read");
        return;
      }
      h.drain();
      if (beats.size() <= seen) {
        TB_ERROR("no %s beats", write ? "W" : "R");
        return;
      }
      int64_t first = int64_t(beats[seen]) - int64_t(offer), last = int64_t(beats.back()) - int64_t(offer);
      if (round == 0) {
        first_offset = first;
        last_offset = last;
        TB_INFO("%s beats %lld to %lld cycles after the offer", write ? "W" : "R", (long long)first, (long long)last);
        continue;
      }
      if (first != first_offset || last != last_offset) {
        TB_ERROR("testbench: beats moved to offsets %lld to %lld, expected %lld to %lld", (long long)first, (long long)last,
                 (long long)first_offset, (long long)last_offset);
        return;
      }
      std::snprintf(when, sizeof when, "beats @%llu to @%llu, clear access @%llu", (unsigned long long)beats[seen],
                    (unsigned long long)beats.back(), (unsigned long long)access);
      events.check(lo, name, 32 * events.count(beats, h.cycle), when);
    }
  }

  // acquire answer in r, clear access in r-1, r and r+1; the first pass finds r
  int64_t answer_offset = -1;
  for (int pass = 0; pass < 4 && !h.stop(); ++pass) {
    uint64_t line = line_of(kWbBase) + 600 + uint64_t(pass);
    h.model.track_line(line, false);
    h.mem->hold_line(line);
    Request read = request(h, kOpRead, kScopeDevice, line_addr(line), ~0ull, 9);
    Request waiting = request(h, kOpAcquire, kScopeDevice, 0, 0, 13);
    events.note_acquire(13, waiting.tag);
    uint64_t offer = h.cycle + 4;
    events.send_at(offer, read);
    events.send_at(offer + 30, waiting);
    events.at(offer + 60, [&h, line] { h.mem->release_line(line); });
    uint64_t access = kNever;
    if (pass > 0) {
      access = uint64_t(int64_t(offer) + answer_offset + pass - 2);
      if (!events.clear_at(access)) return;
    }
    if (!wait_answered(h, 13, waiting.tag, 1000)) {
      TB_ERROR("acquire unanswered 1000 cycles after its fill was released");
      return;
    }
    uint64_t a = h.accept_cycle[Harness::key(13, waiting.tag)], r = h.answer_cycle[Harness::key(13, waiting.tag)];
    result(h, 9, read.tag);
    h.drain();
    if (a != offer + 30 || r <= offer + 60) {
      TB_ERROR("testbench: the acquire was accepted @%llu and answered @%llu, expected @%llu and after @%llu",
               (unsigned long long)a, (unsigned long long)r, (unsigned long long)(offer + 30), (unsigned long long)(offer + 60));
      return;
    }
    if (pass == 0) {
      answer_offset = int64_t(r - offer);
      continue;
    }
    if (int64_t(r - offer) != answer_offset) {
      TB_ERROR("testbench: the acquire was answered at offer+%llu, the first pass at offer+%lld", (unsigned long long)(r - offer),
               (long long)answer_offset);
      return;
    }
    std::snprintf(when, sizeof when, "acquire accepted @%llu answered @%llu, clear access @%llu", (unsigned long long)a,
                  (unsigned long long)r, (unsigned long long)access);
    uint64_t expected = events.acquire_stall(h.cycle);
    if (expected != (access <= r ? r - access + 1 : 0)) TB_ERROR("testbench: acquire stall expectation");
    events.check(kRegCntAcqStall, "CNT_ACQ_STALL", expected, when);
  }

  // a write of 0 clears nothing
  h.model.track_line(line_of(kWbBase) + 690, false);
  transact(h, kOpRead, kScopeDie, line_addr(line_of(kWbBase) + 690), ~0ull, 5);
  h.drain();
  uint32_t before = h.apb_read(kRegCntRdBytesLo);
  h.apb_write(kRegCntCtrl, 0);
  h.run(2);
  uint32_t after = h.apb_read(kRegCntRdBytesLo);
  if (before == 0 || after != before) TB_ERROR("CNT_RD_BYTES_LO %u before a CNT_CTRL write of 0 and %u after it", before, after);
  TB_INFO("%d counter reads checked", events.checks);
}

namespace {

// A stimulus offered at a cycle chosen by the test, with the counter's event a fixed number of
// cycles after the offer. `start` sends it for offer cycle `offer`; `finish` waits for its
// answers and checks its own outcome.
struct Stimulus {
  const char* counter;
  uint32_t addr;
  std::function<void(uint64_t offer)> start;
  std::function<void()> finish;
};

// Finds the event's cycle by the read rule: the first setup phase offer + k whose read includes it
// puts the event in offer + k - 2. Each round starts `lead` cycles ahead of its offer. Clears with the access phase in that cycle and the next then
// must keep and drop the event. Returns the event's offset from the offer, or -1.
int64_t event_offset(Harness& h, Events& events, const Stimulus& stimulus, int64_t max_k, uint64_t lead = 6) {
  char when[112];
  int64_t found = -1;
  for (int64_t k = 1; k <= max_k && !h.stop(); ++k) {
    events.clear_now();
    h.run(2);
    uint64_t offer = h.cycle + lead;
    stimulus.start(offer);
    if (!events.tick_to(offer + uint64_t(k))) return -1;
    uint32_t value = h.apb_read(stimulus.addr);
    stimulus.finish();
    h.drain();
    h.run(2);
    uint32_t total = h.apb_read(stimulus.addr);
    if (total != 1) {
      TB_ERROR("%s counts %u events of one stimulus, expected 1", stimulus.counter, total);
      return -1;
    }
    if (value > 1) TB_ERROR("%s read %u while one event was possible", stimulus.counter, value);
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

  // the clear rule at the same cycle
  for (int64_t shift = 0; shift <= 1 && !h.stop(); ++shift) {
    events.clear_now();
    h.run(2);
    uint64_t offer = h.cycle + lead;
    stimulus.start(offer);
    uint64_t access = uint64_t(int64_t(offer) + event + shift);
    if (!events.clear_at(access)) return -1;
    stimulus.finish();
    h.drain();
    h.run(2);
    std::snprintf(when, sizeof when, "event @offer+%lld, clear access @offer+%lld", (long long)event, (long long)(event + shift));
    events.check(stimulus.addr, stimulus.counter, shift == 0 ? 1 : 0, when);
  }
  return event;
}

}  // namespace

// COUNTERS WITH EVENTS INSIDE THE SLICE
// CNT_MERGE, CNT_ALLOC(g), CNT_RD_ERR and CNT_POISON_DROP count events that the ports do not
// show. Each stimulus is repeated with fixed memory latency and the cycle of its event found by
// the read rule; the clear rule must then agree at that cycle, and the cycle must lie after the
// offer, no later than the answer and, for a fill error, no earlier than the last R beat. One
// read miss of each group then counts in its own CNT_ALLOC(g) alone.
BZM_TEST(reg_rules_counter_internal) {
  rules_setup(h);
  Events events(h);
  uint64_t next_line = line_of(kWbBase) + 700;
  uint64_t last_answer = 0, last_offer = 0, last_r = 0;

  // allocation: a DIE read miss of group 5
  Stimulus alloc;
  int alloc_tag = 0;
  alloc.counter = "CNT_ALLOC(5)";
  alloc.addr = reg_cnt_alloc(5);
  alloc.start = [&](uint64_t offer) {
    uint64_t line = next_line++;
    h.model.track_line(line, false);
    Request req = request(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 20);
    alloc_tag = req.tag;
    last_offer = offer;
    events.send_at(offer, req);
  };
  alloc.finish = [&]() {
    result(h, 20, alloc_tag);
    last_answer = h.answer_cycle[Harness::key(20, alloc_tag)];
  };
  int64_t event = event_offset(h, events, alloc, 40);
  if (event >= 0 && uint64_t(int64_t(last_offer) + event) > h.mem->last_ar_cycle)
    TB_ERROR("CNT_ALLOC(5) event @offer+%lld comes after the AR of its entry", (long long)event);

  // every group counts its own allocations and no other group's
  events.clear_now();
  for (int group = 0; group < kGroups && !h.stop(); ++group) {
    uint64_t line = next_line++;
    h.model.track_line(line, false);
    expect_error(transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 4 * group + 2), false, "read miss");
  }
  h.drain();
  for (int group = 0; group < kGroups; ++group) {
    uint32_t count = h.apb_read(reg_cnt_alloc(group));
    if (count != 1) TB_ERROR("CNT_ALLOC(%d) reads %u after one read miss of each group, expected 1", group, count);
  }

  // merge: a second read of the line while the first one's fill is held
  Stimulus merge;
  int first_tag = 0, second_tag = 0;
  uint64_t merge_line = 0;
  merge.counter = "CNT_MERGE";
  merge.addr = kRegCntMerge;
  merge.start = [&](uint64_t offer) {
    merge_line = next_line++;
    h.model.track_line(merge_line, false);
    h.mem->hold_line(merge_line);
    Request first = request(h, kOpRead, kScopeDie, line_addr(merge_line), ~0ull, 20);
    Request second = request(h, kOpRead, kScopeDie, line_addr(merge_line), ~0ull, 33);
    first_tag = first.tag;
    second_tag = second.tag;
    // the allocation goes well ahead, so only the merge falls near the reads
    h.send(first);
    events.send_at(offer, second);
    uint64_t line = merge_line;
    events.at(offer + 40, [&h, line] { h.mem->release_line(line); });
  };
  merge.finish = [&]() {
    result(h, 20, first_tag);
    result(h, 33, second_tag);
  };
  event = event_offset(h, events, merge, 40);

  // fill error: the event follows the last R beat
  Stimulus fill_error;
  int error_tag = 0;
  fill_error.counter = "CNT_RD_ERR";
  fill_error.addr = kRegCntRdErr;
  fill_error.start = [&](uint64_t offer) {
    uint64_t line = next_line++;
    h.model.track_line(line, false);
    h.mem->force_read_error(line, kRespSlvErr);
    Request req = request(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 5);
    error_tag = req.tag;
    last_offer = offer;
    events.send_at(offer, req);
  };
  fill_error.finish = [&]() {
    expect_error(result(h, 5, error_tag), true, "read whose fill has SLVERR");
    last_answer = h.answer_cycle[Harness::key(5, error_tag)];
    last_r = events.r_beats.empty() ? 0 : events.r_beats.back();
  };
  event = event_offset(h, events, fill_error, 80);
  if (event >= 0) {
    uint64_t at = uint64_t(int64_t(last_offer) + event);
    if (at < last_r) TB_ERROR("CNT_RD_ERR event @%llu before the last R beat @%llu", (unsigned long long)at, (unsigned long long)last_r);
    if (at > last_answer) TB_ERROR("CNT_RD_ERR event @%llu after the error answer @%llu", (unsigned long long)at, (unsigned long long)last_answer);
  }
  h.apb_write(kRegErrStatus, kErrAll);

  // poison drop: a DROP of a line whose poisoned sectors are dirty, set up before the offer
  Stimulus poison;
  int drop_tag = 0;
  poison.counter = "CNT_POISON_DROP";
  poison.addr = kRegCntPoisonDrop;
  poison.start = [&](uint64_t offer) {
    uint64_t line = next_line++;
    h.model.track_line(line, false);
    h.mem->force_read_error(line, kRespSlvErr);
    expect_error(transact(h, kOpWrite, kScopeDie, line_addr(line), 0xFF, 2), true, "partial write whose fill failed");
    h.drain();
    Request drop = request(h, kOpDrop, kScopeDie, line_addr(line), ~0ull, 2);
    drop_tag = drop.tag;
    last_offer = offer;
    events.send_at(offer, drop);
  };
  poison.finish = [&]() {
    expect_error(result(h, 2, drop_tag), false, "drop of a poisoned dirty sector");
    last_answer = h.answer_cycle[Harness::key(2, drop_tag)];
  };
  event = event_offset(h, events, poison, 40, 600);
  if (event >= 0 && uint64_t(int64_t(last_offer) + event) > last_answer)
    TB_ERROR("CNT_POISON_DROP event @offer+%lld after the drop's answer @%llu", (long long)event, (unsigned long long)last_answer);
  TB_INFO("%d counter reads checked", events.checks);
}

// ERR_STATUS WRITE ONE TO CLEAR
// WR_ERR takes a B error in the cycle after the B. A write of 1 to WR_ERR with its access phase
// in A is met by a B error in A-3 to A+1: a B in A-1 or later leaves WR_ERR set, one in A-2 or
// earlier is cleared. A write clears only the bits written 1, and ones outside the four bits and
// zeros clear nothing. RD_ERR, POISON_DROP and FWT_FULL are each set and cleared.
BZM_TEST(reg_rules_err_status) {
  rules_setup(h);
  Events events(h);
  uint64_t next_line = line_of(kWtBase) + 800;
  uint64_t lag = b_lag(h, events, next_line);
  if (lag == kNever) return;

  for (int shift = -3; shift <= 1 && !h.stop(); ++shift) {
    h.apb_write(kRegErrStatus, kErrWr);
    if (h.apb_read(kRegErrStatus) & kErrWr) TB_ERROR("WR_ERR set with no B error pending");
    uint64_t line = next_line++;
    held_failing_write(h, line, kRespSlvErr, 4);
    uint64_t access = h.cycle + 12;
    uint64_t t = uint64_t(int64_t(access) + shift);
    events.at(t - lag, [&h, line] { h.mem->release_write_line(line); });
    if (!events.write_at(access, kRegErrStatus, kErrWr)) return;
    h.run(4);
    if (events.b_errors.empty() || events.b_errors.back() != t) {
      TB_ERROR("testbench: the B error came @%llu, not @%llu", (unsigned long long)(events.b_errors.empty() ? 0 : events.b_errors.back()),
               (unsigned long long)t);
      return;
    }
    bool set = h.apb_read(kRegErrStatus) & kErrWr;
    bool expected = shift >= -1;
    if (set != expected)
      TB_ERROR("WR_ERR %s after a write of 1 with access @%llu and a B error @%llu (A%+d), expected %s", set ? "set" : "clear",
               (unsigned long long)access, (unsigned long long)t, shift, expected ? "set" : "clear");
    h.drain();
    h.apb_write(kRegFwtCtrl, BZM_FWT_CTRL_CLEAR_MASK);
  }

  // RD_ERR with WR_ERR, and each bit cleared alone
  h.apb_write(kRegErrStatus, kErrAll);
  uint64_t line = next_line++;
  h.model.track_line(line, false);
  h.mem->force_write_error(line, kRespDecErr);
  transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 4);
  uint64_t read_line = line_of(kWbBase) + 800;
  h.model.track_line(read_line, false);
  h.mem->force_read_error(read_line, kRespSlvErr);
  expect_error(transact(h, kOpRead, kScopeDie, line_addr(read_line), ~0ull, 5), true, "read whose fill has SLVERR");
  h.drain();
  h.apb_write(kRegIrqEnable, kErrRd);
  uint32_t status = h.apb_read(kRegErrStatus);
  if (status != (kErrRd | kErrWr)) TB_ERROR("ERR_STATUS %08x after a fill error and a B error, expected %08x", status, kErrRd | kErrWr);
  h.apb_write(kRegErrStatus, 0);
  h.apb_write(kRegErrStatus, ~kErrAll);
  status = h.apb_read(kRegErrStatus);
  if (status != (kErrRd | kErrWr)) TB_ERROR("ERR_STATUS %08x after writes of 0 and of ones outside its bits", status);
  h.apb_write(kRegErrStatus, kErrWr);
  status = h.apb_read(kRegErrStatus);
  if (status != kErrRd) TB_ERROR("ERR_STATUS %08x after a write of 1 to WR_ERR alone, expected %08x", status, kErrRd);
  h.apb_write(kRegErrStatus, kErrRd);
  status = h.apb_read(kRegErrStatus);
  if (status != 0) TB_ERROR("ERR_STATUS %08x after a write of 1 to RD_ERR", status);
  h.apb_write(kRegFwtCtrl, BZM_FWT_CTRL_CLEAR_MASK);

  // POISON_DROP
  uint64_t poisoned = line_of(kWbBase) + 820;
  h.model.track_line(poisoned, false);
  h.mem->force_read_error(poisoned, kRespSlvErr);
  expect_error(transact(h, kOpWrite, kScopeDie, line_addr(poisoned), 0xFF, 2), true, "partial write whose fill failed");
  h.apb_write(kRegErrStatus, kErrAll);
  expect_error(transact(h, kOpDrop, kScopeDie, line_addr(poisoned), ~0ull, 2), false, "drop of a poisoned dirty sector");
  h.drain();
  status = h.apb_read(kRegErrStatus);
  if (status != kErrPoisonDrop) TB_ERROR("ERR_STATUS %08x after a drop of a poisoned dirty sector, expected %08x", status, kErrPoisonDrop);
  h.apb_write(kRegErrStatus, kErrAll & ~kErrPoisonDrop);
  if (h.apb_read(kRegErrStatus) != kErrPoisonDrop) TB_ERROR("POISON_DROP cleared by a write of 0 to it");
  h.apb_write(kRegErrStatus, kErrPoisonDrop);
  if (h.apb_read(kRegErrStatus) != 0) TB_ERROR("POISON_DROP not cleared by a write of 1");

  // FWT_FULL: the seventeenth failed line finds the table full
  std::vector<uint64_t> failed;
  for (int k = 0; k <= kFwtEntries && !h.stop(); ++k) {
    uint64_t fail = next_line++;
    h.model.track_line(fail, false);
    h.mem->force_write_error(fail, kRespSlvErr);
    transact(h, kOpWrite, kScopeDie, line_addr(fail), ~0ull, 4);
    h.drain();
    h.run(2);
    uint32_t count = h.apb_read(kRegFwtCtrl);
    status = h.apb_read(kRegErrStatus);
    uint32_t lines = uint32_t(std::min(k + 1, kFwtEntries));
    bool full = k == kFwtEntries;
    if (count != lines) TB_ERROR("FWT_CTRL reads %u after %d failed writes, expected %u", count, k + 1, lines);
    if (bool(status & kErrFwtFull) != full)
      TB_ERROR("FWT_FULL %s after %d failed lines", full ? "clear" : "set", k + 1);
  }
  h.apb_write(kRegErrStatus, kErrFwtFull);
  status = h.apb_read(kRegErrStatus);
  if (status != kErrWr) TB_ERROR("ERR_STATUS %08x after a write of 1 to FWT_FULL, expected WR_ERR alone", status);
  if (h.apb_read(kRegFwtCtrl) != uint32_t(kFwtEntries)) TB_ERROR("a write of 1 to FWT_FULL changed the failed-write table");
  h.apb_write(kRegFwtCtrl, BZM_FWT_CTRL_CLEAR_MASK);
  h.apb_write(kRegErrStatus, kErrAll);
  h.apb_write(kRegIrqEnable, 0);
  h.drain();
}

// FAILED-WRITE TABLE CLEAR
// A FWT_CTRL clear with its access phase in A empties the table at the end of A+1. A read set up
// in A+1 returns the old count and one set up in A+2 or A+3 the emptied table's. Read misses of
// a cleared line accepted in A-2 and A-1 are answered with error and no AXI read, and those
// accepted in A and A+1 go downstream. The line of a B error in A-1 is cleared with the table,
// and the lines of B errors in A and A+1 enter it after the clear.
BZM_TEST(reg_rules_fwt_clear) {
  rules_setup(h);
  Events events(h);
  char when[112];
  uint64_t next_line = line_of(kWtBase) + 1000;
  uint64_t lag = b_lag(h, events, next_line);
  if (lag == kNever) return;

  auto fail_lines = [&](int count) {
    std::vector<uint64_t> lines;
    for (int k = 0; k < count && !h.stop(); ++k) {
      uint64_t line = next_line++;
      h.model.track_line(line, false);
      h.mem->force_write_error(line, kRespSlvErr);
      transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 4);
      lines.push_back(line);
    }
    h.drain();
    return lines;
  };

  // count read from A+1 to A+3
  for (uint64_t offset = 1; offset <= 3 && !h.stop(); ++offset) {
    fail_lines(2);
    h.run(2);
    events.check(kRegFwtCtrl, "FWT_CTRL", 2, "two failed lines");
    uint64_t access = h.cycle + 1;
    h.apb_write(kRegFwtCtrl, BZM_FWT_CTRL_CLEAR_MASK);
    events.tick_to(access + offset);
    std::snprintf(when, sizeof when, "clear access @%llu, setup at A+%llu", (unsigned long long)access, (unsigned long long)offset);
    events.check(kRegFwtCtrl, "FWT_CTRL", offset == 1 ? 2 : 0, when);
    events.check(kRegFwtCtrl, "FWT_CTRL", 0, "a later read");
  }

  // read misses accepted around the access phase
  for (int shift = -2; shift <= 1 && !h.stop(); ++shift) {
    std::vector<uint64_t> lines = fail_lines(1);
    if (lines.empty()) return;
    uint64_t line = lines[0];
    uint64_t ars = h.mem->ar_per_line[line];
    uint64_t access = h.cycle + 8;
    Request read = request(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 8);
    events.send_at(uint64_t(int64_t(access) + shift), read);
    if (!events.write_at(access, kRegFwtCtrl, BZM_FWT_CTRL_CLEAR_MASK)) return;
    Response rsp = result(h, 8, read.tag);
    uint64_t accepted = h.accept_cycle[Harness::key(8, read.tag)];
    if (int64_t(accepted) - int64_t(access) != shift) {
      TB_ERROR("testbench: the read was accepted @%llu, not at A%+d", (unsigned long long)accepted, shift);
      return;
    }
    bool downstream = uint64_t(h.mem->ar_per_line[line]) != ars;
    bool cleared = shift >= -1;
    std::snprintf(when, sizeof when, "read miss of a failed line accepted at A%+d", shift);
    if (rsp.error == cleared || downstream != cleared)
      TB_ERROR("%s: answered %s%s, expected %s", when, rsp.error ? "with error" : "OKAY",
               downstream ? " after an AXI read" : " without an AXI read",
               cleared ? "OKAY after an AXI read" : "with error and no AXI read");
    h.drain();
  }

  // B errors around the access phase
  for (int shift = -1; shift <= 1 && !h.stop(); ++shift) {
    uint64_t line = next_line++;
    held_failing_write(h, line, kRespDecErr, 4);
    uint64_t access = h.cycle + 12;
    uint64_t t = uint64_t(int64_t(access) + shift);
    events.at(t - lag, [&h, line] { h.mem->release_write_line(line); });
    if (!events.write_at(access, kRegFwtCtrl, BZM_FWT_CTRL_CLEAR_MASK)) return;
    h.run(4);
    if (events.b_errors.empty() || events.b_errors.back() != t) {
      TB_ERROR("testbench: the B error came @%llu, not @%llu", (unsigned long long)(events.b_errors.empty() ? 0 : events.b_errors.back()),
               (unsigned long long)t);
      return;
    }
    bool kept = shift >= 0;
    std::snprintf(when, sizeof when, "B error at A%+d of a clear", shift);
    events.check(kRegFwtCtrl, "FWT_CTRL", kept ? 1 : 0, when);
    uint64_t ars = h.mem->ar_per_line[line];
    h.drain();
    Response rsp = transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 8);
    bool downstream = uint64_t(h.mem->ar_per_line[line]) != ars;
    if (rsp.error != kept || downstream == kept)
      TB_ERROR("%s: a later read miss of its line answered %s%s", when, rsp.error ? "with error" : "OKAY",
               downstream ? " after an AXI read" : " without an AXI read");
    h.drain();
    h.apb_write(kRegFwtCtrl, BZM_FWT_CTRL_CLEAR_MASK);
    h.run(2);
  }
  TB_INFO("%d register reads checked", events.checks);
}

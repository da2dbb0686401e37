#include "amo_steps.h"

#include <algorithm>
#include <cinttypes>

#include "bzm_amo_regs.h"

bool far_placed(int policy, int scope) {
  if (policy == kPolicyUncached) return true;
  return policy != kPolicyWriteBack && scope != 0;
}

void setup(AmoHarness& h) {
  h.reset_unit();
  program_regions(h);
}

void ready_setup(AmoHarness& h) {
  setup(h);
  h.response_stall = 0;
  h.slice.config.req_ready = 1.0;
}

void rules_setup(AmoHarness& h) {
  ready_setup(h);
  h.slice.config.fixed = true;
  h.far.config.latency_min = 20;
  h.far.config.latency_max = 20;
  h.far.config.aw_ready = 1.0;
  h.far.config.w_ready = 1.0;
}

void program_regions(AmoHarness& h) {
  for (int policy = 0; policy < 4; ++policy)
    h.program_region(policy, kRegionBase[policy], kRegionBase[policy] + kRegionSize - 4096, policy);
}

void figure(const char* name, double value, const char* relation, double target, bool met) {
  std::printf("AMO %s: %.3f (target %s %.3f) %s\n", name, value, relation, target, met ? "met" : "MISSED");
  if (!met) TB_ERROR("%s of %.3f misses its target of %s %.3f", name, value, relation, target);
}

int free_id(AmoHarness& h) {
  for (int tries = 0; tries < 64; ++tries) {
    int id = h.rng.range(0, kRequesterIds - 1);
    if (h.alloc_tag(id) >= 0) return id;
  }
  return -1;
}

uint64_t lane_mask(int type, int lane) { return (type_bytes(type) == 4 ? 0xFull : 0xFFull) << (lane * type_bytes(type)); }

AmoRequest plain(int op, uint64_t addr, uint64_t mask, int scope, int id, int tag) {
  AmoRequest req;
  req.op = op;
  req.addr = addr & ~63ull;
  req.mask = mask;
  req.scope = scope;
  req.id = id;
  req.tag = tag;
  return req;
}

AmoRequest atomic(int op, int amo_op, int type, uint64_t addr, uint64_t mask, int scope, int sem, int id, int tag) {
  AmoRequest req = plain(op, addr, mask, scope, id, tag);
  req.amo_op = amo_op;
  req.amo_type = type;
  req.sem = sem;
  return req;
}

// Sends one request and waits for its answer.
AmoResponse one(AmoHarness& h, AmoRequest req) {
  if (req.tag < 0) req.tag = h.alloc_tag(req.id);
  h.send(req);
  AmoResponse rsp;
  h.wait_response(req.id, req.tag, &rsp);
  return rsp;
}

AmoResponse add_one(AmoHarness& h, int id, uint64_t addr, uint64_t operand, int scope, int sem, int op) {
  auto req = atomic(op, kAmoAdd, kTypeU32, addr, lane_mask(kTypeU32, int((addr & 63) / 4)), scope, sem, id, -1);
  req.set_operand(int((addr & 63) / 4), operand);
  return one(h, req);
}

AmoRequest far_reduce(AmoHarness& h, uint64_t addr, int id) {
  auto req = atomic(kReqReduce, kAmoAdd, kTypeU32, addr, lane_mask(kTypeU32, int((addr & 63) / 4)), 0, kSemRelaxed, id,
                    h.alloc_tag(id));
  req.set_operand(int((addr & 63) / 4), 1);
  return req;
}

uint32_t old_value(const AmoResponse& rsp, uint64_t addr) {
  uint32_t value;
  std::memcpy(&value, rsp.data + (addr & 63), 4);
  return value;
}

static uint64_t small_operand(Rng& rng, int type) {
  switch (rng.range(0, 5)) {
    case 0: return type_bytes(type) == 4 ? 0xFFFFFFFFull : ~0ull;  // -1
    case 1: return uint64_t(rng.next());
    default: return uint64_t(rng.range(0, 3));
  }
}

// Even chunks hold 32-bit words and odd chunks 64-bit words, so no word changes width. Lanes
// 0 to 7 of a chunk (bytes 0 to 31 of a 32-bit chunk) carry atomics; plain writes use the rest
// of a 32-bit chunk.
bool random_atomic(AmoHarness& h, const Mix& mix, AmoRequest& req) {
  if (h.outstanding() >= mix.max_outstanding) return false;
  int id = free_id(h);
  if (id < 0) return false;
  int chunk = h.rng.range(0, mix.chunks - 1);
  if (!mix.wide_types) chunk &= ~1;
  uint64_t addr = mix.base + uint64_t(chunk) * 64;
  bool wide = chunk & 1;

  if (!wide && h.rng.chance(mix.plain)) {
    req = AmoRequest();
    req.op = h.rng.chance(0.5) ? kReqRead : kReqWrite;
    req.addr = addr;
    req.mask = uint64_t(h.rng.next()) & 0xFFFFFFFF00000000ull;
    if (req.mask == 0) req.mask = 1ull << 40;
    for (auto& byte : req.data) byte = uint8_t(h.rng.next());
    req.id = id;
    req.tag = h.alloc_tag(id);
    return true;
  }

  static const int narrow[] = {kTypeU32, kTypeS32, kTypeF32};
  static const int broad[] = {kTypeU64, kTypeS64};
  int type = wide ? broad[h.rng.range(0, 1)] : narrow[h.rng.range(0, 2)];
  int amo_op = type == kTypeF32 ? kAmoAdd : h.rng.range(0, kAmoOps - 1);
  bool reduce = amo_op != kAmoExch && amo_op != kAmoCas && h.rng.chance(mix.reduce);
  int sem = kSemRelaxed;
  if (h.rng.chance(mix.release)) sem = kSemRelease;
  if (h.rng.chance(mix.acquire)) sem = sem == kSemRelease ? kSemAcqRel : kSemAcquire;
  int lanes = wide ? 4 : 8;
  uint64_t mask = 0;
  if (h.rng.chance(0.4)) {
    mask = lane_mask(type, h.rng.range(0, lanes - 1));
  } else {
    for (int lane = 0; lane < lanes; ++lane)
      if (h.rng.chance(0.5)) mask |= lane_mask(type, lane);
    if (mask == 0) mask = lane_mask(type, 0);
  }
  req = atomic(reduce ? kReqReduce : kReqAtomic, amo_op, type, addr, mask, mix.scope, sem, id, h.alloc_tag(id));
  for (int lane = 0; lane < lanes; ++lane) {
    uint64_t operand = small_operand(h.rng, type);
    if (type == kTypeF32) operand = h.rng.chance(0.5) ? 0x3F800000u : 0xC0000000u;  // 1.0 or -2.0
    req.set_operand(lane, operand);
    req.set_compare(lane, uint64_t(h.rng.range(0, 3)));
  }
  return true;
}

void random_run(AmoHarness& h, const Mix& mix, uint64_t cycles) {
  h.generator = [&h, mix](AmoRequest& req) { return random_atomic(h, mix, req); };
  h.generate = true;
  h.run(cycles);
  h.wait_idle();
  h.far.config.remote_rate = 0;
  h.check_words_final(0);
}


int64_t accepted(AmoHarness& h, const AmoRequest& req) {
  auto it = h.accept_cycle.find(AmoHarness::key(req.id, req.tag));
  return it == h.accept_cycle.end() ? kNotSeen : int64_t(it->second);
}

bool run_until(AmoHarness& h, const std::function<bool()>& done, uint64_t limit, const char* what) {
  for (uint64_t k = 0; k < limit && !h.hung; ++k) {
    if (done()) return true;
    h.tick();
  }
  if (done()) return true;
  TB_ERROR("%s not seen within %" PRIu64 " cycles", what, limit);
  return false;
}

// FAR EVENTS AND SCHEDULED ACTIONS
Events::Events(AmoHarness& h) : h_(h), aw_(h.far.aw_count), done_(h.far.completed) {
  h.tick_hook = [this](uint64_t cycle) { sample(cycle); };
}

Events::~Events() { h_.tick_hook = nullptr; }

void Events::at(uint64_t cycle, std::function<void()> action) {
  if (cycle <= h_.cycle) TB_ERROR("testbench: action for cycle %" PRIu64 " scheduled in cycle %" PRIu64, cycle, h_.cycle);
  actions_.emplace(cycle, std::move(action));
}

void Events::send_at(uint64_t offer, const AmoRequest& req) {
  at(offer - 1, [this, req] { h_.send(req); });
}

bool Events::tick_to(uint64_t cycle) {
  if (h_.cycle > cycle) {
    TB_ERROR("testbench: cycle %" PRIu64 " already passed (now %" PRIu64 ")", cycle, h_.cycle);
    return false;
  }
  while (h_.cycle < cycle && !h_.hung) h_.tick();
  return !h_.hung;
}

bool Events::write_at(uint64_t access, uint32_t addr, uint32_t data) {
  if (!tick_to(access - 1)) return false;
  h_.apb_write(addr, data);
  return true;
}

bool Events::clear_at(uint64_t access) {
  if (!write_at(access, BZM_AMO_CNT_CTRL_OFFSET, BZM_AMO_CNT_CTRL_CLEAR_MASK)) return false;
  cleared_ = access;
  return true;
}

uint64_t Events::count(const std::vector<uint64_t>& events, uint64_t setup) const {
  uint64_t n = 0;
  for (uint64_t cycle : events) n += cycle >= cleared_ && cycle + 2 <= setup;
  return n;
}

// Each AXI atomic counts in the cycles after its AW up to its last response. Those are the
// cycles c with aw < c <= done, so the sum is taken as cycles after each AW less cycles after
// each completion.
uint64_t Events::pending(uint64_t setup) const {
  int64_t n = 0;
  auto after = [&](uint64_t from) {
    uint64_t first = std::max(from + 1, cleared_);
    return setup >= 2 && setup - 2 >= first ? int64_t(setup - 2 - first + 1) : int64_t(0);
  };
  for (uint64_t cycle : aw) n += after(cycle);
  for (uint64_t cycle : done) n -= after(cycle);
  return uint64_t(n);
}

bool Events::check(uint32_t addr, const char* name, uint64_t expected, const char* when) {
  uint64_t setup = h_.cycle;
  uint32_t value = h_.apb_read(addr);
  ++checks;
  if (value == uint32_t(expected)) return true;
  TB_ERROR("%s read with setup @%" PRIu64 " (%s): %u, expected %" PRIu64, name, setup, when, value, expected);
  return false;
}

void Events::sample(uint64_t cycle) {
  for (; aw_ < h_.far.aw_count; ++aw_) aw.push_back(cycle);
  for (; done_ < h_.far.completed; ++done_) done.push_back(cycle);
  auto range = actions_.equal_range(cycle + 1);
  std::vector<std::function<void()>> due;
  for (auto it = range.first; it != range.second; ++it) due.push_back(it->second);
  actions_.erase(range.first, range.second);
  for (auto& action : due) action();
}

#include "amo_harness.h"

#include <algorithm>
#include <cinttypes>
#include <random>

#ifdef AMO_WITH_SLICE
#include "Vbzm_amo_slice_tb.h"
#include "regs.h"
#else
#include "Vbzm_amo_top.h"
#endif
#include "bzm_amo_regs.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

AmoHarness::AmoHarness(const AmoOptions& opts, int argc, char** argv)
    : options(opts), rng(opts.seed * 0x2545F4914F6CDD1Dull + 11), far(rng, store), slice(rng, store), slice_mem(rng, store) {
  store.set_seed(opts.seed);
  context_ = new VerilatedContext;

  // RANDOM INITIAL STATE
  // As for the slice, every register and memory bit starts random from a printed seed.
  bool drawn = options.init_seed == 0;
  if (drawn) options.init_seed = std::random_device{}() % kAmoInitSeedMax + 1;
  std::vector<std::string> args(argv, argv + argc);
  args.push_back("+verilator+rand+reset+2");
  args.push_back("+verilator+seed+" + std::to_string(options.init_seed));
  std::vector<const char*> raw;
  for (auto& arg : args) raw.push_back(arg.c_str());
  context_->commandArgs(int(raw.size()), raw.data());
  if (context_->randReset() != 2 || uint64_t(context_->randSeed()) != options.init_seed)
    TB_ERROR("initial state not random: rand reset %d, seed %d", context_->randReset(), context_->randSeed());
  std::printf("initial state: random, seed %" PRIu64 " (%s; replay with +init_seed=%" PRIu64 ")\n", options.init_seed,
              drawn ? "drawn" : "given", options.init_seed);
  top_ = new AmoTop(context_);

  // models
  board.initial_byte = [this](uint64_t addr) { return kWithSlice ? store.peek(addr) : slice.view(addr); };
  board.memory_byte = [this](uint64_t addr) { return store.peek(addr); };
  slice.policy_of = [this](uint64_t addr) { return policy_of(addr); };
  far.on_remote = [this](uint64_t addr, int type, uint64_t operand, uint64_t when) {
    board.on_remote(addr, kAmoAdd, type, operand, when);
  };
  far.on_perform = [this](const FarRecord& record) {
    if ((record.addr & ~7ull) == (board.trace_word & ~7ull))
      TB_INFO("far: id %d addr %" PRIx64 " atop %02x user %02x operand 0x%" PRIx64 " old 0x%" PRIx64 " new 0x%" PRIx64
              " resp %d", record.id, record.addr, record.atop, record.user, record.operand, record.old, record.value,
              record.resp);
    // no die copy may be older than memory when a far atomic is performed
    if (!slice.drop_answered(record.addr >> 6))
      TB_ERROR("far atomic on %" PRIx64 " without an answered drop of its chunk since the unit's last fetch or write",
               record.addr);
  };
  slice.on_request = [this](const AmoRequest& req, uint64_t when) {
    if (req.id == board.own_id) return;
    // A held request can be passed after later ones of its requester, so the request is found by
    // its contents; it keeps everything but its tag.
    auto& queue = pass_queue_[req.id];
    auto same = [&](const Passed& passed) {
      const AmoRequest& up = passed.req;
      return up.op == req.op && up.scope == req.scope && (up.addr & ((1ull << 48) - 64)) == req.addr &&
             up.mask == req.mask && (req.op != kReqWrite || std::memcmp(up.data, req.data, 64) == 0);
    };
    auto it = std::find_if(queue.begin(), queue.end(), same);
    // the release and acquire parts of atomics reach the slice under their requester's id
    if (it == queue.end() && (req.op == kReqAcquire || req.op == kReqRelease)) return;
    if (it == queue.end()) {
      TB_ERROR("slice port: request of id %d op %d addr %" PRIx64 " mask %016" PRIx64
               " matches no request the unit accepted from that id",
               req.id, req.op, req.addr, req.mask);
      return;
    }
    pass_tag_[key(req.id, req.tag)] = it->req.tag;
    uint64_t added = when - it->accept;
    pass_request_worst = std::max(pass_request_worst, added);
    ++pass_requests;
    queue.erase(it);
  };
  slice.on_answer = [this](const AmoRequest& req, const AmoResponse& rsp, uint64_t offered) {
    if (req.id == board.own_id) return;
    auto it = pass_tag_.find(key(req.id, req.tag));
    if (it == pass_tag_.end()) return;
    pass_offer_[key(req.id, it->second)] = offered;
    if (!kWithSlice && req.op == kReqRead) pass_data_[key(req.id, it->second)] = rsp;
    pass_tag_.erase(it);
  };

  top_->i_clk = 0;
  top_->i_rst_n = 0;
  drive_apb(false, false, false, false, 0, 0);
  top_->i_rsp_ready = 0;
  drive_request(current_, false);
  far.drive_reset(*top_);
#ifdef AMO_WITH_SLICE
  drive_apb(true, false, false, false, 0, 0);
  slice_mem.drive_reset(*top_);
#else
  slice.drive_reset(*top_);
#endif
  top_->eval();
}

AmoHarness::~AmoHarness() {
  top_->final();
#if VM_COVERAGE
  if (!options.coverage_file.empty()) context_->coveragep()->write(options.coverage_file.c_str());
#endif
  delete top_;
  delete context_;
}

bool AmoHarness::failed() const { return hung || Log::get().errors() > 0; }

int AmoHarness::rtl_errors() const { return context_->errorCount(); }

// REQUEST PORT
void AmoHarness::drive_request(const AmoRequest& req, bool valid) {
  top_->i_req_valid = valid;
  top_->i_req_op = uint8_t(req.op & 7);
  top_->i_req_scope = uint8_t(req.scope & 3);
  top_->i_req_addr = req.addr & ((1ull << 48) - 1);
  top_->i_req_mask = req.mask;
  bus_set(top_->i_req_data, req.data, 64);
  bus_set(top_->i_req_cmp, req.compare, 64);
  top_->i_req_amo_op = uint8_t(req.amo_op & 15);
  top_->i_req_amo_type = uint8_t(req.amo_type & 7);
  top_->i_req_sem = uint8_t(req.sem & 3);
  top_->i_req_id = uint8_t(req.id);
  top_->i_req_tag = uint8_t(req.tag);
}

int AmoHarness::alloc_tag(int id) {
  if (tags_[id].all()) return -1;
  int start = rng.range(0, 255);
  for (int i = 0; i < 256; ++i) {
    int tag = (start + i) & 255;
    if (!tags_[id].test(size_t(tag))) return tag;
  }
  return -1;
}

void AmoHarness::send(const AmoRequest& req) {
  tags_[req.id].set(size_t(req.tag));
  answers.erase(key(req.id, req.tag));
  directed_.push_back(req);
}

// CLOCK
void AmoHarness::tick() {
  top_->i_clk = 0;
  top_->eval();
  Log::get().set_cycle(cycle);
  observe();
  top_->i_clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle;
  drive();
  if (tick_hook && !in_reset_) tick_hook(cycle - 1);

  if (!in_reset_) {
    bool busy = req_valid_ || board.pending_count() > 0;
    if (!busy) last_progress_ = cycle;
    if (busy && cycle - last_progress_ > watchdog_cycles && !hung) {
      TB_ERROR("watchdog: no request accepted and no response for %" PRIu64 " cycles (%zu outstanding)",
               watchdog_cycles, board.pending_count());
      hung = true;
    }
    if (cycle > options.cycles && !hung) {
      TB_ERROR("cycle budget of %" PRIu64 " exceeded", options.cycles);
      hung = true;
    }
  }
  if (Log::get().stopped() || (options.stop_on_error && Log::get().errors() > 0)) hung = true;
}

void AmoHarness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !hung; ++i) tick();
}

void AmoHarness::observe() {
  if (in_reset_) {
    if (top_->o_req_ready) TB_ERROR("o_req_ready high in reset");
    if (top_->o_rsp_valid) TB_ERROR("o_rsp_valid high in reset");
#ifndef AMO_WITH_SLICE
    if (top_->o_dn_req_valid || top_->o_dn_rsp_ready) TB_ERROR("slice port active in reset");
#endif
    if (top_->o_awvalid || top_->o_wvalid || top_->o_bready || top_->o_rready) TB_ERROR("AXI active in reset");
    if (top_->o_pready) TB_ERROR("o_pready high in reset");
    return;
  }
  far.observe(*top_, cycle);
#ifdef AMO_WITH_SLICE
  slice_mem.observe(*top_, cycle);
  if (top_->o_mon_req_valid && !mon_req_waiting_) mon_req_offer_ = cycle;
  mon_req_waiting_ = top_->o_mon_req_valid && !top_->o_mon_req_ready;
  if (top_->o_mon_req_valid && top_->o_mon_req_ready) {
    AmoRequest req;
    req.op = int(top_->o_mon_req_op);
    req.scope = int(top_->o_mon_req_scope);
    req.addr = uint64_t(top_->o_mon_req_addr);
    req.mask = uint64_t(top_->o_mon_req_mask);
    bus_bytes(top_->o_mon_req_data, req.data, 64);
    req.id = int(top_->o_mon_req_id);
    req.tag = int(top_->o_mon_req_tag);
    slice.monitor_request(req, mon_req_offer_);
  }
  if (top_->o_mon_rsp_valid && !mon_rsp_waiting_) mon_rsp_offer_ = cycle;
  mon_rsp_waiting_ = top_->o_mon_rsp_valid && !top_->o_mon_rsp_ready;
  if (top_->o_mon_rsp_valid && top_->o_mon_rsp_ready)
    slice.monitor_answer(int(top_->o_mon_rsp_id), int(top_->o_mon_rsp_tag), top_->o_mon_rsp_error, mon_rsp_offer_);
#else
  slice.observe(*top_, cycle);
#endif

  // request accepted
  if (req_valid_ && top_->o_req_ready) {
    board.on_accept(current_, cycle);
    if (accept_hook) accept_hook(current_, cycle);
    accept_cycle[key(current_.id, current_.tag)] = cycle;
    bool passed = current_.op <= kReqDrop && current_.id != board.own_id;
    if (passed) pass_queue_[current_.id].push_back({current_, cycle});
    ++accepted;
    req_valid_ = false;
    last_progress_ = cycle;
  }

  // response
  AmoResponse rsp;
  rsp.op = top_->o_rsp_op;
  rsp.id = top_->o_rsp_id;
  rsp.tag = top_->o_rsp_tag;
  rsp.error = top_->o_rsp_error;
  bus_bytes(top_->o_rsp_data, rsp.data, 64);
  if (rsp_stall_ && (!top_->o_rsp_valid || rsp.op != rsp_last_.op || rsp.id != rsp_last_.id ||
                     rsp.tag != rsp_last_.tag || rsp.error != rsp_last_.error ||
                     std::memcmp(rsp.data, rsp_last_.data, sizeof rsp.data)))
    TB_ERROR("response changed or dropped while o_rsp_valid waited for i_rsp_ready");
  if (top_->o_rsp_valid && !rsp_stall_) {
    auto offer = pass_offer_.find(key(rsp.id, rsp.tag));
    if (offer != pass_offer_.end()) {
      pass_answer_worst = std::max(pass_answer_worst, cycle - offer->second);
      ++pass_answers;
      pass_offer_.erase(offer);
    }
  }
  rsp_stall_ = top_->o_rsp_valid && !rsp_ready_;
  rsp_last_ = rsp;
  if (top_->o_rsp_valid && rsp_ready_) {
    ++responses;
    last_progress_ = cycle;
    bool known = board.pending(rsp.id, rsp.tag);
    // the data of a passed read is the slice's
    auto slice_answer = pass_data_.find(key(rsp.id, rsp.tag));
    if (slice_answer != pass_data_.end()) {
      if (rsp.error != slice_answer->second.error ||
          (!rsp.error && std::memcmp(rsp.data, slice_answer->second.data, sizeof rsp.data) != 0))
        TB_ERROR("read id %d tag %d: the answer differs from the slice's", rsp.id, rsp.tag);
      pass_data_.erase(slice_answer);
    }
    board.on_response(rsp, cycle);
    if (known) {
      tags_[rsp.id].reset(size_t(rsp.tag));
      answers[key(rsp.id, rsp.tag)] = rsp;
      answer_cycle[key(rsp.id, rsp.tag)] = cycle;
    }
    if (response_hook) response_hook(rsp, cycle);
  }

  // APB
  if (apb_active_ && !apb_slice_ && top_->i_penable && top_->o_pready) {
    apb_rdata_ = top_->o_prdata;
    apb_slverr_ = top_->o_pslverr;
  }
#ifdef AMO_WITH_SLICE
  if (apb_active_ && apb_slice_ && top_->i_slice_penable && top_->o_slice_pready) {
    apb_rdata_ = top_->o_slice_prdata;
    apb_slverr_ = top_->o_slice_pslverr;
  }
#endif
}

void AmoHarness::drive() {
  if (in_reset_) return;
  far.drive(*top_, cycle);
#ifdef AMO_WITH_SLICE
  slice_mem.drive(*top_, cycle);
#else
  slice.drive(*top_, cycle);
#endif

  // next request
  if (!req_valid_) {
    if (!directed_.empty()) {
      current_ = directed_.front();
      directed_.pop_front();
      req_valid_ = true;
    } else if (generate && generator) {
      AmoRequest req;
      if (generator(req)) {
        tags_[req.id].set(size_t(req.tag));
        current_ = req;
        req_valid_ = true;
      }
    }
  }
  drive_request(current_, req_valid_);

  rsp_ready_ = !rng.chance(response_stall);
  top_->i_rsp_ready = rsp_ready_;
}

// Reset of the unit together with the slice and the interconnect. Requests in flight are lost,
// and the scoreboard starts again from memory.
bool AmoHarness::reset_unit(int reset_cycles, bool apb_at_start, ResetAccess* access) {
  in_reset_ = true;
  top_->i_rst_n = 0;
  drive_request(current_, false);
  far.drive_reset(*top_);
#ifdef AMO_WITH_SLICE
  slice_mem.drive_reset(*top_);
#else
  slice.drive_reset(*top_);
#endif
  top_->i_rsp_ready = 0;
  // as at the slice, outputs may keep their value until the first edge in reset
  top_->i_clk = 0;
  top_->eval();
  top_->i_clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle;
  for (int i = 0; i < reset_cycles; ++i) {
    int first_select = reset_cycles - std::max(1, std::min(access ? access->select_cycles : 1, reset_cycles));
    if (access && i >= first_select)
      drive_apb(false, true, access->enable_in_reset && i > first_select, access->write, access->addr, access->data);
    tick();
  }
  board.on_reset(cycle);
  far.reset();
  slice.reset();
  slice_mem.reset();
  pass_queue_.clear();
  pass_tag_.clear();
  pass_offer_.clear();
  pass_data_.clear();
  for (auto& tags : tags_) tags.reset();
  req_valid_ = false;
  rsp_stall_ = false;
  for (auto& region : regions) region = AmoRegion();
  default_policy = 0;
  enabled = true;
  board.unit_enabled = true;

  // cycle 0 is the first with reset high; the request port takes a transfer from cycle 1, and
  // an APB access with its setup phase in cycle 0 ends in cycle 1
  top_->i_clk = 0;
  top_->i_rst_n = 1;
  if (apb_at_start) drive_apb(false, true, false, false, BZM_AMO_ID_OFFSET, 0);
  if (access) drive_apb(false, true, true, access->write, access->addr, access->data);
  top_->eval();
  if (access) access->ready[0] = top_->o_pready;
  in_reset_ = false;
  uint64_t released = cycle;
  far.rready_from = released + 1;
  tick();
  rsp_ready_ = true;
  top_->i_rsp_ready = 1;
  if (apb_at_start) drive_apb(false, true, true, false, BZM_AMO_ID_OFFSET, 0);
  top_->i_clk = 0;
  top_->eval();
  if (!top_->o_req_ready) TB_ERROR("o_req_ready low in cycle %" PRIu64 " after reset", cycle - released);
  first_ready_cycle = cycle;
  last_progress_ = cycle;
  if (apb_at_start) {
    if (!top_->o_pready || top_->o_prdata != BZM_AMO_ID_VALUE || top_->o_pslverr)
      TB_ERROR("APB read of ID with its setup in cycle 0: pready %d prdata %08x pslverr %d", int(top_->o_pready),
               uint32_t(top_->o_prdata), int(top_->o_pslverr));
    tick();
    drive_apb(false, false, false, false, 0, 0);
  }

  // access phase held until PREADY, as an APB master does
  if (access) {
    access->ready[1] = top_->o_pready;
    int after = 1;
    while (!top_->o_pready && after < 16) {
      tick();
      top_->i_clk = 0;
      top_->eval();
      ++after;
    }
    access->ended = top_->o_pready ? after : -1;
    access->rdata = top_->o_prdata;
    access->slverr = top_->o_pslverr;
    tick();
    drive_apb(false, false, false, false, 0, 0);
  }
  return !hung;
}

// REGISTERS
void AmoHarness::drive_apb(bool slice_port, bool select, bool enable, bool write, uint32_t addr, uint32_t data) {
  if (!slice_port) {
    top_->i_psel = select;
    top_->i_penable = enable;
    top_->i_pwrite = write;
    top_->i_paddr = uint16_t(addr);
    top_->i_pwdata = data;
    return;
  }
#ifdef AMO_WITH_SLICE
  top_->i_slice_psel = select;
  top_->i_slice_penable = enable;
  top_->i_slice_pwrite = write;
  top_->i_slice_paddr = uint16_t(addr);
  top_->i_slice_pwdata = data;
#endif
}

uint32_t AmoHarness::apb_access(bool slice_port, bool write, uint32_t addr, uint32_t data, bool* slverr) {
  apb_active_ = true;
  apb_slice_ = slice_port;
  drive_apb(slice_port, true, false, write, addr, data);
  tick();
  drive_apb(slice_port, true, true, write, addr, data);
  tick();
  apb_active_ = false;
  drive_apb(slice_port, false, false, false, 0, 0);
  if (slverr) *slverr = apb_slverr_;
  return apb_rdata_;
}

void AmoHarness::program_region(int region, uint64_t base, uint64_t limit, int policy, bool enable) {
  apb_write(BZM_AMO_REGION_BASE_LO_OFFSET(region), uint32_t(base) & BZM_AMO_REGION_LO_ADDR_MASK);
  apb_write(BZM_AMO_REGION_BASE_HI_OFFSET(region), uint32_t(base >> 32) & BZM_AMO_REGION_HI_ADDR_MASK);
  apb_write(BZM_AMO_REGION_LIMIT_LO_OFFSET(region), uint32_t(limit) & BZM_AMO_REGION_LO_ADDR_MASK);
  apb_write(BZM_AMO_REGION_LIMIT_HI_OFFSET(region), uint32_t(limit >> 32) & BZM_AMO_REGION_HI_ADDR_MASK);
  apb_write(BZM_AMO_REGION_CTRL_OFFSET(region), uint32_t(enable) | uint32_t(policy) << BZM_AMO_REGION_CTRL_POLICY_SHIFT);
#ifdef AMO_WITH_SLICE
  // the slice's table is kept equal to the unit's
  slice_apb_write(region_reg(region, kRegRegionBaseLo), uint32_t(base) & 0xFFFFF000u);
  slice_apb_write(region_reg(region, kRegRegionBaseHi), uint32_t(base >> 32) & 0xFFFF);
  slice_apb_write(region_reg(region, kRegRegionLimitLo), uint32_t(limit) & 0xFFFFF000u);
  slice_apb_write(region_reg(region, kRegRegionLimitHi), uint32_t(limit >> 32) & 0xFFFF);
  slice_apb_write(region_reg(region, kRegRegionCtrl), uint32_t(enable) | uint32_t(policy) << 4);
#endif
  regions[region].enable = enable;
  regions[region].policy = policy;
  regions[region].base = base & ~0xFFFull;
  regions[region].limit = limit & ~0xFFFull;
}

void AmoHarness::set_control(bool enable, int policy) {
  apb_write(BZM_AMO_CTRL_OFFSET, uint32_t(enable) | uint32_t(policy) << BZM_AMO_CTRL_DEFAULT_POLICY_SHIFT);
  enabled = enable;
  board.unit_enabled = enable;
  default_policy = policy;
}

bool AmoHarness::irq() const { return top_->o_irq; }

int AmoHarness::policy_of(uint64_t addr) const {
  for (auto& region : regions)
    if (region.enable && addr >= region.base && addr < region.limit + 4096) return region.policy;
  return default_policy;
}

// WAITS
bool AmoHarness::wait_response(int id, int tag, AmoResponse* out, uint64_t limit) {
  uint64_t start = cycle;
  for (;;) {
    if (answers.count(key(id, tag)) && !board.pending(id, tag) && !tags_[id].test(size_t(tag))) {
      if (out) *out = answers[key(id, tag)];
      return true;
    }
    if (hung || cycle - start > limit) {
      if (!hung) TB_ERROR("no response for id %d tag %d within %" PRIu64 " cycles", id, tag, limit);
      hung = true;
      return false;
    }
    tick();
  }
}

bool AmoHarness::wait_idle(uint64_t limit) {
  generate = false;
  uint64_t start = cycle, quiet_since = cycle;
  for (;;) {
    bool below = kWithSlice ? !slice_mem.idle() : !slice.idle();
    bool busy = !directed_.empty() || req_valid_ || board.pending_count() > 0 || far.outstanding > 0 || below;
    if (busy) quiet_since = cycle;
    if (cycle - quiet_since >= 32) return true;
    if (hung) return false;
    if (cycle - start > limit) {
      TB_ERROR("unit not idle within %" PRIu64 " cycles (%zu outstanding, %d far)", limit, board.pending_count(),
               far.outstanding);
      hung = true;
      return false;
    }
    tick();
  }
}

bool AmoHarness::read_chunk(int id, uint64_t addr, AmoResponse* out, int scope) {
  AmoRequest req;
  req.op = kReqRead;
  req.scope = scope;
  req.addr = addr & ~63ull;
  req.mask = ~0ull;
  req.id = id;
  req.tag = alloc_tag(id);
  send(req);
  return wait_response(id, req.tag, out);
}

void AmoHarness::check_words_final(int id, int scope) {
  // An ACQUIRE at a scope wider than DIE makes the slice drop clean copies that memory may have
  // left behind, which the remote agent's writes do.
  if (scope > 0) {
    AmoRequest acquire;
    acquire.op = kReqAcquire;
    acquire.scope = scope;
    acquire.id = id;
    acquire.tag = alloc_tag(id);
    send(acquire);
    if (!wait_response(id, acquire.tag)) return;
  }
  std::set<uint64_t> chunks;
  for (uint64_t addr : board.word_addresses()) chunks.insert(addr & ~63ull);
  for (uint64_t chunk : chunks) {
    AmoResponse rsp;
    if (!read_chunk(id, chunk, &rsp, scope)) return;
    if (rsp.error) {
      TB_ERROR("final read of %" PRIx64 " answered with error", chunk);
      continue;
    }
    for (uint64_t addr : board.word_addresses()) {
      if ((addr & ~63ull) != chunk) continue;
      int bytes = board.word(addr)->bytes();
      uint64_t value = 0;
      std::memcpy(&value, rsp.data + (addr & 63), size_t(bytes));
      board.check_final(addr, bytes, value);
    }
  }
}

#include "harness.h"

#include <algorithm>

#include "Vbzm_top.h"
#include "cover.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

Harness::Harness(const Options& opts, int argc, char** argv)
    : options(opts), rng(opts.seed * 0x2545F4914F6CDD1Dull + 7), model(mem) {
  mem = new AxiMem(rng, model);
  mem->set_seed(opts.seed);
  context_ = new VerilatedContext;

  // RANDOM INITIAL STATE
  // Every register and memory bit starts random, from a seed drawn per run unless +init_seed names
  // one. The options go last, so a +verilator+seed on the command line cannot replace the seed.
  bool drawn = options.init_seed == 0;
  if (drawn) options.init_seed = std::random_device{}() % kInitSeedMax + 1;
  std::vector<std::string> args(argv, argv + argc);
  args.push_back("+verilator+rand+reset+2");
  args.push_back("+verilator+seed+" + std::to_string(options.init_seed));
  std::vector<const char*> raw;
  for (auto& arg : args) raw.push_back(arg.c_str());
  context_->commandArgs(int(raw.size()), raw.data());
  if (context_->randReset() != 2 || uint64_t(context_->randSeed()) != options.init_seed)
    TB_ERROR("initial state not random: rand reset %d, seed %d, expected 2 and %llu", context_->randReset(),
             context_->randSeed(), (unsigned long long)options.init_seed);
  std::printf("initial state: random, seed %llu (%s; replay with +init_seed=%llu)\n",
              (unsigned long long)options.init_seed, drawn ? "drawn" : "given", (unsigned long long)options.init_seed);
  top_ = new Vbzm_top(context_);

  top_->i_clk = 0;
  top_->i_rst_n = 0;
  top_->i_psel = 0;
  top_->i_penable = 0;
  top_->i_pwrite = 0;
  top_->i_paddr = 0;
  top_->i_pwdata = 0;
  top_->i_rsp_ready = 0;
  drive_request(current_, false);
  mem->drive_reset(*top_);

  // Before the first edge o_rsp_data shows register contents, which a fixed start of zeros or ones
  // leaves all clear or all set.
  top_->eval();
  int ones = 0;
  for (int k = 0; k < 16; ++k) ones += __builtin_popcount(top_->o_rsp_data[k]);
  std::printf("initial state: %d of 512 bits of o_rsp_data set before the first edge\n", ones);
  if (ones == 0 || ones == 512) TB_ERROR("o_rsp_data is all %d before the first edge, so the start is not random", ones ? 1 : 0);
}

Harness::~Harness() {
  top_->final();
#if VM_COVERAGE
  if (!options.coverage_file.empty()) context_->coveragep()->write(options.coverage_file.c_str());
#endif
  if (!options.coverage_file.empty()) {
    std::string points = options.coverage_file;
    if (points.size() > 4 && points.compare(points.size() - 4, 4, ".dat") == 0)
      points.resize(points.size() - 4);
    if (!tb_cover_write(points + ".points")) std::printf("ERROR: cannot write %s.points\n", points.c_str());
  }
  delete top_;
  delete context_;
  delete mem;
}

bool Harness::failed() const { return hung || Log::get().errors() > 0; }

// REQUEST PORT HELPERS
void Harness::drive_request(const Request& req, bool valid) {
  top_->i_req_valid = valid;
  top_->i_req_op = uint8_t(req.op & 7);
  top_->i_req_scope = uint8_t(req.scope & 3);
  top_->i_req_addr = req.addr & ((1ull << 48) - 1);
  top_->i_req_mask = req.mask;
  for (int k = 0; k < 16; ++k) {
    uint32_t word;
    std::memcpy(&word, &req.data[k * 4], 4);
    top_->i_req_data[k] = word;
  }
  top_->i_req_id = uint8_t(req.id);
  top_->i_req_tag = uint8_t(req.tag);
}

int Harness::alloc_tag(int id) {
  if (tags_[id].all()) return -1;
  int start = rng.range(0, 255);
  for (int i = 0; i < 256; ++i) {
    int tag = (start + i) & 255;
    if (!tags_[id].test(size_t(tag))) return tag;
  }
  return -1;
}

Request& Harness::send(const Request& req) {
  tags_[req.id].set(size_t(req.tag));
  answers.erase(key(req.id, req.tag));
  accept_cycle.erase(key(req.id, req.tag));
  directed_.push_back(req);
  return directed_.back();
}

// CLOCK
void Harness::tick() {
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
    bool busy = req_valid_ || model.pending_count() > 0;
    if (!busy) last_progress_ = cycle;
    if (busy && cycle - last_progress_ > watchdog_cycles && !hung) {
      TB_ERROR("watchdog: no request accepted and no response for %llu cycles (%zu outstanding)",
               (unsigned long long)watchdog_cycles, model.pending_count());
      hung = true;
    }
    if (cycle > options.cycles && !hung) {
      TB_ERROR("cycle budget of %llu exceeded", (unsigned long long)options.cycles);
      hung = true;
    }
  }
  if ((cycle & 1023) == 0) model.prune(cycle);
  if (Log::get().stopped()) hung = true;
}

void Harness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !hung; ++i) tick();
}

void Harness::observe() {
  if (in_reset_) {
    if (top_->o_req_ready) TB_ERROR("o_req_ready asserted during reset");
    if (top_->o_rsp_valid) TB_ERROR("o_rsp_valid asserted during reset");
    if (top_->o_arvalid || top_->o_awvalid || top_->o_wvalid)
      TB_ERROR("AXI valid asserted during reset");
    return;
  }

  // request accepted
  if (req_valid_ && top_->o_req_ready) {
    bool traced = current_.id == options.trace_id ||
                  ((current_.op == kOpRead || current_.op == kOpWrite || current_.op == kOpDrop) && line_of(current_.addr) == options.trace_line);
    if (traced) traced_[key(current_.id, current_.tag)] = true;
    if (traced)
      TB_INFO("accept id %d tag %d op %d scope %d addr %llx mask %016llx", current_.id, current_.tag,
              current_.op, current_.scope, (unsigned long long)current_.addr,
              (unsigned long long)current_.mask);
    model.on_accept(current_, cycle);
    if (cycle == first_ready_cycle)
      tb_cover(reset_in_traffic_ ? "request_first_cycle_traffic" : "request_first_cycle");
    if (accept_hook) accept_hook(current_, cycle);
    answers.erase(key(current_.id, current_.tag));
    accept_cycle[key(current_.id, current_.tag)] = cycle;
    ++accepted;
    ++outstanding_[current_.id];
    if (current_.op == kOpAcquire) acquire_open_[current_.id] = true;
    req_valid_ = false;
    last_progress_ = cycle;
    last_accept_cycle = cycle;
  }

  // response
  Response rsp;
  rsp.op = top_->o_rsp_op;
  rsp.id = top_->o_rsp_id;
  rsp.tag = top_->o_rsp_tag;
  rsp.error = top_->o_rsp_error;
  for (int k = 0; k < 16; ++k) {
    uint32_t word = top_->o_rsp_data[k];
    std::memcpy(&rsp.data[k * 4], &word, 4);
  }
  if (rsp_stall_ && (!top_->o_rsp_valid || rsp.op != rsp_last_.op || rsp.id != rsp_last_.id ||
                     rsp.tag != rsp_last_.tag || rsp.error != rsp_last_.error ||
                     std::memcmp(rsp.data, rsp_last_.data, sizeof rsp.data)))
    TB_ERROR("response changed or dropped while o_rsp_valid waited for i_rsp_ready");
  rsp_stall_ = top_->o_rsp_valid && !rsp_ready_;
  rsp_last_ = rsp;
  if (top_->o_rsp_valid && rsp_ready_) {
    ++responses;
    last_progress_ = cycle;
    if (traced_.erase(key(rsp.id, rsp.tag)))
      TB_INFO("answer id %d tag %d op %d error %d", rsp.id, rsp.tag, rsp.op, int(rsp.error));
    bool known = model.pending(rsp.id, rsp.tag);
    model.on_response(rsp, cycle);
    if (known) {
      --outstanding_[rsp.id];
      tags_[rsp.id].reset(size_t(rsp.tag));
      if (rsp.op == kRspAcquireAck) acquire_open_[rsp.id] = false;
      answers[key(rsp.id, rsp.tag)] = rsp;
      answer_cycle[key(rsp.id, rsp.tag)] = cycle;
      if (response_hook) response_hook(rsp, cycle);
    }
  }

  mem->observe(*top_, cycle);

  if (apb_hook && top_->i_psel && top_->i_penable && top_->o_pready) {
    ApbAccess access;
    access.write = top_->i_pwrite;
    access.addr = top_->i_paddr;
    access.data = top_->i_pwdata;
    apb_hook(access, cycle);
  }

  // APB access phase
  if (apb_phase_ == 2) {
    if (!top_->o_pready) TB_ERROR("PREADY low in an APB access phase");
    apb_rdata_ = top_->o_prdata;
    apb_slverr_ = top_->o_pslverr;
    if (!apb_write_ && apb_addr_ == kRegErrStatus && !apb_slverr_) {
      bool expected = (apb_rdata_ & model.irq_enable) != 0;
      if (bool(top_->o_irq) != expected)
        TB_ERROR("o_irq %d with ERR_STATUS %x and IRQ_ENABLE %x", int(top_->o_irq), apb_rdata_,
                 model.irq_enable);
    }
    if (apb_write_) {
      cover_config_change(apb_addr_, apb_wdata_);
      model.note_register_write(apb_addr_, apb_wdata_, cycle);
    }
  }
}

void Harness::drive() {
  if (in_reset_) return;

  if (!req_valid_) {
    if (!directed_.empty()) {
      current_ = directed_.front();
      directed_.pop_front();
      req_valid_ = true;
    } else if (generate && generator && !rng.chance(request_idle)) {
      Request req;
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

  mem->drive(*top_, cycle);

  switch (apb_phase_) {
    case 1:
      top_->i_psel = 1;
      top_->i_penable = 0;
      top_->i_pwrite = apb_write_;
      top_->i_paddr = uint16_t(apb_addr_);
      top_->i_pwdata = apb_wdata_;
      break;
    case 2:
    case 3: top_->i_penable = 1; break;
    default:
      top_->i_psel = 0;
      top_->i_penable = 0;
      break;
  }
}

// CONFIGURATION CHANGES UNDER TRAFFIC
// A write counts when it changes the policy of some addresses, or the merge mode, while
// requests are outstanding. Mode 3 acts as conservative.
void Harness::cover_config_change(uint32_t addr, uint32_t data) {
  static const char* policies[] = {"wb", "wt", "stream", "uc"};
  static const char* modes[] = {"scoped", "conservative", "nomerge", "conservative"};
  if (model.pending_count() == 0) return;
  int old_policy = -1, new_policy = -1;
  if (addr == kRegCtrl) {
    int old_mode = model.merge_mode & 3, new_mode = int(data & 3);
    if (std::string(modes[old_mode]) != modes[new_mode])
      tb_cover(std::string("mode_") + modes[old_mode] + "_" + modes[new_mode]);
    old_policy = model.default_policy;
    new_policy = int((data >> 4) & 3);
  } else if (addr >= kRegRegionBase && addr < kRegRegionBase + kRegions * kRegRegionStride &&
             (addr - kRegRegionBase) % kRegRegionStride == kRegRegionCtrl) {
    const RegionModel& region = model.regions[(addr - kRegRegionBase) / kRegRegionStride];
    old_policy = region.enable ? region.policy : model.default_policy;
    new_policy = (data & 1) ? int((data >> 4) & 3) : model.default_policy;
  }
  if (old_policy >= 0 && old_policy != new_policy)
    tb_cover(std::string("policy_") + policies[old_policy] + "_" + policies[new_policy]);
}

// RESET
void Harness::clear_port_state() {
  directed_.clear();
  req_valid_ = false;
  rsp_stall_ = false;
  for (int id = 0; id < kRequesters; ++id) {
    outstanding_[id] = 0;
    acquire_open_[id] = false;
    tags_[id].reset();
  }
  apb_phase_ = 0;
}

// Hold reset, then wait for the tag array walk. The request port must stay not ready for the
// whole walk and become ready after it.
bool Harness::reset_slice(int reset_cycles, const std::vector<Request>& first) {
  bool traffic = model.pending_count() > 0 && (!mem->idle() || top_->o_arvalid || top_->o_awvalid);
  if (traffic) tb_cover("reset_mid_traffic");
  reset_in_traffic_ = traffic;
  if (model.pending_count() == 0 && mem->idle()) tb_cover("reset_idle");
  in_reset_ = true;
  top_->i_rst_n = 0;
  clear_port_state();
  for (const Request& req : first) send(req);
  drive_request(current_, false);
  top_->i_psel = 0;
  top_->i_penable = 0;
  mem->reset();
  mem->drive_reset(*top_);
  // outputs may hold their random start value until the first edge in reset
  top_->i_clk = 0;
  top_->eval();
  top_->i_clk = 1;
  top_->eval();
  ++cycle;
  for (int i = 0; i < reset_cycles; ++i) {
    if (apb_in_reset.valid && i == std::max(0, reset_cycles - apb_in_reset.setup_cycles)) {
      top_->i_psel = 1;
      top_->i_pwrite = apb_in_reset.write;
      top_->i_paddr = uint16_t(apb_in_reset.addr);
      top_->i_pwdata = apb_in_reset.data;
    }
    tick();
  }
  model.reset(cycle);
  in_reset_ = false;
  top_->i_rst_n = 1;
  uint64_t released = cycle;
  mem->drive(*top_, cycle);
  top_->i_rsp_ready = 1;
  rsp_ready_ = true;
  if (apb_in_reset.valid) finish_apb_in_reset();

  // registers answer during the tag walk
  uint32_t id = apb_read(kRegId);
  if (id != kIdValue) TB_ERROR("ID reads %08x in the first cycles after reset", id);
  for (;;) {
    top_->i_clk = 0;
    top_->eval();
    if (top_->o_req_ready) break;
    if (cycle - released > 4 * kInitCycles) {
      TB_ERROR("o_req_ready still low %d cycles after reset", 4 * kInitCycles);
      hung = true;
      return false;
    }
    tick();
  }
  if (cycle - released < kInitCycles)
    TB_ERROR("o_req_ready rose %llu cycles after reset, before the %d-cycle tag clear ended",
             (unsigned long long)(cycle - released), kInitCycles);
  first_ready_cycle = cycle;
  last_progress_ = cycle;
  return true;
}

// The access phase starts in cycle 0. The model is not told of a write, because an access
// whose setup phase fell in reset has no effect.
void Harness::finish_apb_in_reset() {
  apb_write_ = apb_in_reset.write;
  apb_addr_ = apb_in_reset.addr;
  apb_phase_ = 3;
  top_->i_penable = 1;
  int waited = 0;
  for (;;) {
    top_->i_clk = 0;
    top_->eval();
    if (top_->o_pready) break;
    if (waited == 4) {
      TB_ERROR("PREADY still low %d cycles into an access phase held from reset", waited);
      break;
    }
    ++waited;
    tick();
  }
  apb_in_reset.wait_cycles = waited;
  apb_in_reset.rdata = top_->o_prdata;
  apb_in_reset.slverr = top_->o_pslverr;
  tick();
  apb_phase_ = 0;
  top_->i_psel = 0;
  top_->i_penable = 0;
  top_->i_pwrite = 0;
  apb_in_reset.valid = false;
}

// REGISTERS
uint32_t Harness::apb_read(uint32_t addr, bool* slverr) {
  apb_write_ = false;
  apb_addr_ = addr;
  apb_phase_ = 1;
  top_->i_psel = 1;
  top_->i_penable = 0;
  top_->i_pwrite = 0;
  top_->i_paddr = uint16_t(addr);
  tick();
  apb_phase_ = 2;
  top_->i_penable = 1;
  tick();
  apb_phase_ = 0;
  top_->i_psel = 0;
  top_->i_penable = 0;
  if (slverr) *slverr = apb_slverr_;
  return apb_rdata_;
}

void Harness::apb_write(uint32_t addr, uint32_t data, bool* slverr) {
  apb_write_ = true;
  apb_addr_ = addr;
  apb_wdata_ = data;
  apb_phase_ = 1;
  top_->i_psel = 1;
  top_->i_penable = 0;
  top_->i_pwrite = 1;
  top_->i_paddr = uint16_t(addr);
  top_->i_pwdata = data;
  tick();
  apb_phase_ = 2;
  top_->i_penable = 1;
  tick();
  apb_phase_ = 0;
  top_->i_psel = 0;
  top_->i_penable = 0;
  top_->i_pwrite = 0;
  if (slverr) *slverr = apb_slverr_;
}

void Harness::program_region(int region, uint64_t base, uint64_t limit, int policy, bool enable) {
  apb_write(region_reg(region, kRegRegionBaseLo), uint32_t(base) & 0xFFFFF000u);
  apb_write(region_reg(region, kRegRegionBaseHi), uint32_t(base >> 32) & 0xFFFF);
  apb_write(region_reg(region, kRegRegionLimitLo), uint32_t(limit) & 0xFFFFF000u);
  apb_write(region_reg(region, kRegRegionLimitHi), uint32_t(limit >> 32) & 0xFFFF);
  apb_write(region_reg(region, kRegRegionCtrl), uint32_t(enable) | uint32_t(policy) << 4);
}

uint64_t Harness::read_counter64(uint32_t lo_addr) {
  uint64_t lo = apb_read(lo_addr);
  uint64_t hi = apb_read(lo_addr + 4);
  return hi << 32 | lo;
}

// WAITS
bool Harness::wait_response(int id, int tag, Response* out, uint64_t limit) {
  uint64_t start = cycle;
  for (;;) {
    if (answers.count(key(id, tag)) && !model.pending(id, tag) &&
        accept_cycle.count(key(id, tag))) {
      if (out) *out = answers[key(id, tag)];
      return true;
    }
    if (hung || cycle - start > limit) {
      if (!hung) TB_ERROR("no response for id %d tag %d within %llu cycles", id, tag,
                          (unsigned long long)limit);
      hung = true;
      return false;
    }
    tick();
  }
}

// The write buffer may hold an answered write for a while, so the ports must stay quiet for
// a stretch of cycles before the slice counts as idle.
bool Harness::wait_idle(uint64_t limit) {
  uint64_t start = cycle;
  uint64_t quiet_since = cycle;
  for (;;) {
    bool busy = !directed_.empty() || req_valid_ || model.pending_count() > 0 || !mem->idle() ||
                top_->o_arvalid || top_->o_awvalid || top_->o_wvalid;
    if (busy) quiet_since = cycle;
    if (cycle - quiet_since >= 64) break;
    if (hung) return false;
    if (cycle - start > limit) {
      TB_ERROR("slice not idle within %llu cycles (%zu outstanding, %d reads and %d writes on AXI)",
               (unsigned long long)limit, model.pending_count(), mem->reads_in_flight(),
               mem->writes_in_flight());
      hung = true;
      return false;
    }
    tick();
  }
  return true;
}

bool Harness::drain(uint64_t limit) {
  generate = false;
  return wait_idle(limit);
}

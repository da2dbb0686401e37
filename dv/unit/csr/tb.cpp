#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vcsr_harness.h"
#include "Vcsr_harness___024root.h"
#include "bzm_regs.h"
#include "verilated.h"

namespace {

constexpr unsigned REGIONS = BZM_REGIONS;
constexpr unsigned GROUPS = BZM_GROUPS;
constexpr unsigned ADDR_SPACE = 0x1000;
constexpr uint64_t PAGE_MASK = (uint64_t(1) << 36) - 1;
constexpr uint64_t PAGE_LO_MASK = 0xFFFFF;

struct Events {
  bool merge = false;
  bool alloc = false;
  unsigned alloc_group = 0;
  bool acq_accept = false;
  bool acq_answer = false;
  bool rd_beat = false;
  bool wr_beat = false;
  bool rd_error = false;
  bool wr_error = false;
  bool poison_drop = false;
  bool fwt_full = false;
  unsigned fwt_count = 0;  // lines in the failed-write table, a level rather than an event
};

enum class Access { UNMAPPED, RO, RW, W1C, WO };

// Register file written from the register map alone.
struct Model {
  unsigned merge_mode, policy, fair_period, err_status, irq_enable;
  uint32_t merge, acq_stall, rd_err, wr_err, poison, alloc[GROUPS];
  unsigned acq_open;  // acquires open in the cycle before the last counted one
  uint64_t rd_bytes, wr_bytes;
  uint32_t rd_bytes_hi, wr_bytes_hi;
  uint64_t base_stage[REGIONS], limit_stage[REGIONS];
  bool enable[REGIONS];
  unsigned region_policy[REGIONS];
  uint64_t base[REGIONS], limit[REGIONS];
  bool fwt_clear;
  unsigned fwt_count;  // input level in the current cycle
  Events counted;      // events of the last cycle, which the counters take at the next edge

  void reset() {
    merge_mode = 0;
    policy = 0;
    fair_period = BZM_FAIR_PERIOD_RESET;
    err_status = 0;
    irq_enable = 0;
    merge = acq_stall = rd_err = wr_err = poison = 0;
    acq_open = 0;
    for (auto& a : alloc) a = 0;
    rd_bytes = wr_bytes = 0;
    rd_bytes_hi = wr_bytes_hi = 0;
    for (unsigned r = 0; r < REGIONS; r++) {
      base_stage[r] = limit_stage[r] = 0;
      enable[r] = false;
      region_policy[r] = 0;
      base[r] = limit[r] = 0;
    }
    fwt_clear = false;
    fwt_count = 0;
    counted = Events();
  }

  static Access kind(uint32_t a) {
    switch (a) {
      case BZM_ID_OFFSET: return Access::RO;
      case BZM_CTRL_OFFSET: return Access::RW;
      case BZM_FAIR_PERIOD_OFFSET: return Access::RW;
      case BZM_ERR_STATUS_OFFSET: return Access::W1C;
      case BZM_IRQ_ENABLE_OFFSET: return Access::RW;
      case BZM_FWT_CTRL_OFFSET: return Access::RW;
      case BZM_CNT_CTRL_OFFSET: return Access::WO;
      case BZM_CNT_MERGE_OFFSET:
      case BZM_CNT_ACQ_STALL_OFFSET:
      case BZM_CNT_RD_BYTES_LO_OFFSET:
      case BZM_CNT_RD_BYTES_HI_OFFSET:
      case BZM_CNT_WR_BYTES_LO_OFFSET:
      case BZM_CNT_WR_BYTES_HI_OFFSET:
      case BZM_CNT_RD_ERR_OFFSET:
      case BZM_CNT_WR_ERR_OFFSET:
      case BZM_CNT_POISON_DROP_OFFSET: return Access::RO;
      default: break;
    }
    for (unsigned g = 0; g < GROUPS; g++) {
      if (a == BZM_CNT_ALLOC_OFFSET(g)) return Access::RO;
    }
    for (unsigned r = 0; r < REGIONS; r++) {
      if (a == BZM_REGION_BASE_LO_OFFSET(r) || a == BZM_REGION_BASE_HI_OFFSET(r) ||
          a == BZM_REGION_LIMIT_LO_OFFSET(r) || a == BZM_REGION_LIMIT_HI_OFFSET(r) ||
          a == BZM_REGION_CTRL_OFFSET(r)) {
        return Access::RW;
      }
    }
    return Access::UNMAPPED;
  }

  static bool error(uint32_t a, bool write) {
    Access k = kind(a);
    return k == Access::UNMAPPED || (write && k == Access::RO);
  }

  // value of a read; a read of a LO byte counter word snapshots its HI word
  uint32_t read(uint32_t a) {
    switch (a) {
      case BZM_ID_OFFSET: return BZM_ID_VALUE;
      case BZM_CTRL_OFFSET:
        return (merge_mode << BZM_CTRL_MERGE_MODE_SHIFT) | (policy << BZM_CTRL_DEFAULT_POLICY_SHIFT);
      case BZM_FAIR_PERIOD_OFFSET: return fair_period;
      case BZM_ERR_STATUS_OFFSET: return err_status;
      case BZM_IRQ_ENABLE_OFFSET: return irq_enable;
      case BZM_FWT_CTRL_OFFSET: return (fwt_count << BZM_FWT_CTRL_LINES_SHIFT) & BZM_FWT_CTRL_LINES_MASK;
      case BZM_CNT_CTRL_OFFSET: return 0;
      case BZM_CNT_MERGE_OFFSET: return merge;
      case BZM_CNT_ACQ_STALL_OFFSET: return acq_stall;
      case BZM_CNT_RD_BYTES_LO_OFFSET: rd_bytes_hi = uint32_t(rd_bytes >> 32); return uint32_t(rd_bytes);
      case BZM_CNT_RD_BYTES_HI_OFFSET: return rd_bytes_hi;
      case BZM_CNT_WR_BYTES_LO_OFFSET: wr_bytes_hi = uint32_t(wr_bytes >> 32); return uint32_t(wr_bytes);
      case BZM_CNT_WR_BYTES_HI_OFFSET: return wr_bytes_hi;
      case BZM_CNT_RD_ERR_OFFSET: return rd_err;
      case BZM_CNT_WR_ERR_OFFSET: return wr_err;
      case BZM_CNT_POISON_DROP_OFFSET: return poison;
      default: break;
    }
    for (unsigned g = 0; g < GROUPS; g++) {
      if (a == BZM_CNT_ALLOC_OFFSET(g)) return alloc[g];
    }
    for (unsigned r = 0; r < REGIONS; r++) {
      if (a == BZM_REGION_BASE_LO_OFFSET(r)) return uint32_t((base_stage[r] & PAGE_LO_MASK) << 12);
      if (a == BZM_REGION_BASE_HI_OFFSET(r)) return uint32_t(base_stage[r] >> 20);
      if (a == BZM_REGION_LIMIT_LO_OFFSET(r)) return uint32_t((limit_stage[r] & PAGE_LO_MASK) << 12);
      if (a == BZM_REGION_LIMIT_HI_OFFSET(r)) return uint32_t(limit_stage[r] >> 20);
      if (a == BZM_REGION_CTRL_OFFSET(r)) {
        return (enable[r] ? BZM_REGION_CTRL_ENABLE_MASK : 0) |
               (region_policy[r] << BZM_REGION_CTRL_POLICY_SHIFT);
      }
    }
    return 0;
  }

  // One clock edge: an optional APB write in its access phase, and the cycle's events.
  // The B error reaches the register file one cycle after its B, so it is counted at the
  // edge of the cycle it arrives in, and a clear drops it there like the events counted.
  void edge(bool write, uint32_t a, uint32_t d, const Events& ev) {
    uint32_t err_clear = 0;
    bool count_clear = false;
    bool fwt_next = false;

    if (write && !error(a, true)) {
      switch (a) {
        case BZM_CTRL_OFFSET:
          merge_mode = (d & BZM_CTRL_MERGE_MODE_MASK) >> BZM_CTRL_MERGE_MODE_SHIFT;
          policy = (d & BZM_CTRL_DEFAULT_POLICY_MASK) >> BZM_CTRL_DEFAULT_POLICY_SHIFT;
          break;
        case BZM_FAIR_PERIOD_OFFSET: fair_period = d & BZM_FAIR_PERIOD_CYCLES_MASK; break;
        case BZM_ERR_STATUS_OFFSET: err_clear = d & BZM_ERR_STATUS_ALL_MASK; break;
        case BZM_IRQ_ENABLE_OFFSET: irq_enable = d & BZM_ERR_STATUS_ALL_MASK; break;
        case BZM_FWT_CTRL_OFFSET: fwt_next = d & BZM_FWT_CTRL_CLEAR_MASK; break;
        case BZM_CNT_CTRL_OFFSET: count_clear = d & BZM_CNT_CTRL_CLEAR_MASK; break;
        default: break;
      }
      for (unsigned r = 0; r < REGIONS; r++) {
        uint64_t lo = (d & BZM_REGION_BASE_LO_ADDR_MASK) >> BZM_REGION_BASE_LO_ADDR_SHIFT;
        uint64_t hi = (d & BZM_REGION_BASE_HI_ADDR_MASK) >> BZM_REGION_BASE_HI_ADDR_SHIFT;
        if (a == BZM_REGION_BASE_LO_OFFSET(r)) base_stage[r] = (base_stage[r] & ~PAGE_LO_MASK) | lo;
        if (a == BZM_REGION_BASE_HI_OFFSET(r)) base_stage[r] = (base_stage[r] & PAGE_LO_MASK) | (hi << 20);
        if (a == BZM_REGION_LIMIT_LO_OFFSET(r)) limit_stage[r] = (limit_stage[r] & ~PAGE_LO_MASK) | lo;
        if (a == BZM_REGION_LIMIT_HI_OFFSET(r)) limit_stage[r] = (limit_stage[r] & PAGE_LO_MASK) | (hi << 20);
        if (a == BZM_REGION_CTRL_OFFSET(r)) {
          enable[r] = d & BZM_REGION_CTRL_ENABLE_MASK;
          region_policy[r] = (d & BZM_REGION_CTRL_POLICY_MASK) >> BZM_REGION_CTRL_POLICY_SHIFT;
          base[r] = base_stage[r];
          limit[r] = limit_stage[r];
        }
      }
    }

    uint32_t err_set = (ev.rd_error ? BZM_ERR_STATUS_RD_ERR_MASK : 0) |
                       (ev.wr_error ? BZM_ERR_STATUS_WR_ERR_MASK : 0) |
                       (ev.poison_drop ? BZM_ERR_STATUS_POISON_DROP_MASK : 0) |
                       (ev.fwt_full ? BZM_ERR_STATUS_FWT_FULL_MASK : 0);
    err_status = (err_status & ~err_clear) | err_set;

    // A clear also drops the events not yet counted, and the events of its own access
    // phase are counted after it.
    const Events& c = counted;
    if (count_clear) {
      merge = acq_stall = rd_err = wr_err = poison = 0;
      for (auto& a : alloc) a = 0;
      rd_bytes = wr_bytes = 0;
    } else {
      merge += c.merge;
      acq_stall += acq_open;
      rd_bytes += c.rd_beat ? BZM_CNT_BYTES_PER_BEAT : 0;
      wr_bytes += c.wr_beat ? BZM_CNT_BYTES_PER_BEAT : 0;
      rd_err += c.rd_error;
      wr_err += ev.wr_error;
      poison += c.poison_drop;
      if (c.alloc) alloc[c.alloc_group]++;
    }
    // An acquire is open from the cycle after its acceptance to the cycle its acknowledgment
    // is taken, and a clear does not touch that count.
    acq_open = acq_open + c.acq_accept - c.acq_answer;
    counted = ev;
    fwt_clear = fwt_next;
  }
};

std::vector<uint32_t> mapped_addresses() {
  std::vector<uint32_t> list;
  for (uint32_t a = 0; a < ADDR_SPACE; a += 4) {
    if (Model::kind(a) != Access::UNMAPPED) list.push_back(a);
  }
  return list;
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vcsr_harness>(context_.get());
    model_.reset();
  }

  ~Bench() { top_->final(); }

  // EVENT SOURCES
  void quiet() { events_ = [](Events&) {}; }

  void random_events(unsigned percent) {
    events_ = [this, percent](Events& ev) {
      auto hit = [&]() { return unsigned(rng_() % 100) < percent; };
      ev.merge = hit();
      ev.alloc = hit();
      ev.alloc_group = unsigned(rng_() % GROUPS);
      ev.acq_accept = hit() && open_ < 200;
      ev.acq_answer = hit() && open_ > 0;
      ev.rd_beat = hit();
      ev.wr_beat = hit();
      ev.rd_error = unsigned(rng_() % 100) < percent / 8;
      ev.wr_error = unsigned(rng_() % 100) < percent / 8;
      ev.poison_drop = unsigned(rng_() % 100) < percent / 8;
      ev.fwt_full = unsigned(rng_() % 100) < percent / 8;
      ev.fwt_count = unsigned(rng_() % 17);
    };
  }

  void fixed_events(const Events& fixed) {
    events_ = [fixed](Events& ev) { ev = fixed; };
  }

  // answers every open acquire, then waits until the counters have taken the answers
  void close_acquires() {
    events_ = [this](Events& ev) { ev.acq_answer = open_ > 0; };
    while (open_ > 0) idle();
    quiet();
    idle(2);
  }

  // CYCLES
  // Drives one cycle, checks every output against the model, then clocks both.
  void cycle(bool psel, bool penable, bool pwrite, uint32_t paddr, uint32_t pwdata,
             bool reset = false) {
    Events ev;
    if (!reset) events_(ev);
    open_ = reset ? 0 : open_ + ev.acq_accept - ev.acq_answer;
    top_->i_rst_n = !reset;
    top_->i_psel = psel;
    top_->i_penable = penable;
    top_->i_pwrite = pwrite;
    top_->i_paddr = paddr;
    top_->i_pwdata = pwdata;
    top_->i_merge = ev.merge;
    top_->i_alloc = ev.alloc;
    top_->i_alloc_group = ev.alloc_group;
    top_->i_acq_accept = ev.acq_accept;
    top_->i_acq_answer = ev.acq_answer;
    top_->i_rd_beat = ev.rd_beat;
    top_->i_wr_beat = ev.wr_beat;
    top_->i_rd_error = ev.rd_error;
    top_->i_wr_error = ev.wr_error;
    top_->i_poison_drop = ev.poison_drop;
    top_->i_fwt_full = ev.fwt_full;
    top_->i_fwt_count = ev.fwt_count;
    top_->i_clk = 0;
    top_->eval();

    bool access = psel && penable;
    if (out_of_reset_) check_outputs(access, pwrite);
    last_prdata_ = top_->o_prdata;
    last_pslverr_ = top_->o_pslverr;

    last_edge_reset_ = reset;
    if (reset) {
      model_.reset();
      out_of_reset_ = true;
    } else {
      model_.fwt_count = ev.fwt_count;
      if (psel && !penable) {
        expect_err_ = Model::error(paddr, pwrite);
        expect_rdata_ = pwrite ? 0 : model_.read(paddr);
      }
      model_.edge(access && pwrite, paddr, pwdata, ev);
    }

    context_->timeInc(1);
    top_->i_clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycles_++;
  }

  void idle(unsigned n = 1) {
    for (unsigned i = 0; i < n; i++) cycle(false, false, false, 0, 0);
  }

  void reset(unsigned n = 2) {
    for (unsigned i = 0; i < n; i++) cycle(false, false, false, 0, 0, true);
  }

  uint32_t read(uint32_t a, bool* err = nullptr) {
    cycle(true, false, false, a, 0);
    cycle(true, true, false, a, 0);
    if (err) *err = last_pslverr_;
    return last_prdata_;
  }

  bool write(uint32_t a, uint32_t d) {
    cycle(true, false, true, a, d);
    cycle(true, true, true, a, d);
    return last_pslverr_;
  }

  // CHECKS
  void expect(bool ok, const char* what, uint64_t got = 0, uint64_t want = 0) {
    checks_++;
    if (!ok) {
      failures_++;
      if (failures_ <= 20) {
        std::printf("FAIL cycle %lu: %s (got 0x%lx, expected 0x%lx)\n", (unsigned long)cycles_, what,
                    (unsigned long)got, (unsigned long)want);
      }
    }
  }

  void check_outputs(bool access, bool pwrite) {
    const Model& m = model_;
    // PREADY is a flop, low through reset and in the first cycle after it
    expect(top_->o_pready == !last_edge_reset_, "PREADY", top_->o_pready, !last_edge_reset_);
    if (access) {
      expect(top_->o_pslverr == expect_err_, "PSLVERR", top_->o_pslverr, expect_err_);
      if (!pwrite) expect(top_->o_prdata == expect_rdata_, "PRDATA", top_->o_prdata, expect_rdata_);
    } else {
      expect(top_->o_pslverr == 0, "PSLVERR outside an access phase", top_->o_pslverr, 0);
    }
    bool irq = (m.err_status & m.irq_enable) != 0;
    expect(top_->o_irq == irq, "irq", top_->o_irq, irq);
    unsigned mode = m.merge_mode == 3 ? BZM_MERGE_MODE_CONSERVATIVE : m.merge_mode;
    expect(top_->o_merge_mode == mode, "merge mode output", top_->o_merge_mode, mode);
    expect(top_->o_default_policy == m.policy, "default policy output", top_->o_default_policy, m.policy);
    unsigned period = m.fair_period == 0 ? 1 : m.fair_period;
    expect(top_->o_fair_period == period, "fair period output", top_->o_fair_period, period);
    expect(top_->o_fwt_clear == m.fwt_clear, "fwt clear pulse", top_->o_fwt_clear, m.fwt_clear);
    for (unsigned r = 0; r < REGIONS; r++) {
      expect(((top_->o_region_enable >> r) & 1) == m.enable[r], "region enable",
             (top_->o_region_enable >> r) & 1, m.enable[r]);
      expect(top_->o_region_policy[r] == m.region_policy[r], "region policy", top_->o_region_policy[r],
             m.region_policy[r]);
      expect(top_->o_region_base[r] == m.base[r], "region base", top_->o_region_base[r], m.base[r]);
      expect(top_->o_region_limit[r] == m.limit[r], "region limit", top_->o_region_limit[r], m.limit[r]);
    }
  }

  // random APB transfer: mostly mapped addresses, some unmapped or misaligned
  void random_transfer(const std::vector<uint32_t>& mapped) {
    uint32_t a;
    unsigned pick = unsigned(rng_() % 100);
    if (pick < 80) {
      a = mapped[rng_() % mapped.size()];
    } else if (pick < 95) {
      a = uint32_t(rng_() % ADDR_SPACE) & ~3u;
    } else {
      a = uint32_t(rng_() % ADDR_SPACE);
    }
    uint32_t d = uint32_t(rng_());
    // keep clears of counters and W1C writes rarer than other writes
    if ((a == BZM_CNT_CTRL_OFFSET || a == BZM_ERR_STATUS_OFFSET) && rng_() % 4 != 0) d &= ~0xFu;
    if (rng_() % 2) {
      write(a, d);
    } else {
      read(a);
    }
    if (rng_() % 3 == 0) idle(unsigned(rng_() % 4));
  }

  Model& model() { return model_; }
  uint32_t last_prdata() const { return last_prdata_; }
  Vcsr_harness* top() { return top_.get(); }
  std::mt19937_64& rng() { return rng_; }
  uint64_t failures() const { return failures_; }
  uint64_t checks() const { return checks_; }
  uint64_t cycles() const { return cycles_; }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcsr_harness> top_;
  Model model_;
  std::mt19937_64 rng_;
  std::function<void(Events&)> events_ = [](Events&) {};
  unsigned open_ = 0;  // acquires accepted and not answered in the events driven so far
  bool out_of_reset_ = false;  // state before the first reset edge is not defined
  bool last_edge_reset_ = false;
  bool expect_err_ = false;
  uint32_t expect_rdata_ = 0;
  uint32_t last_prdata_ = 0;
  bool last_pslverr_ = false;
  uint64_t failures_ = 0;
  uint64_t checks_ = 0;
  uint64_t cycles_ = 0;
};

// TESTS
void test_encodings(Bench& b) {
  Vcsr_harness* t = b.top();
  const unsigned policy[] = {BZM_POLICY_WB, BZM_POLICY_WT, BZM_POLICY_STREAM, BZM_POLICY_UC};
  const unsigned mode[] = {BZM_MERGE_MODE_SCOPED, BZM_MERGE_MODE_CONSERVATIVE, BZM_MERGE_MODE_NO_MERGE};
  const unsigned scope[] = {BZM_SCOPE_DIE, BZM_SCOPE_DEVICE, BZM_SCOPE_SYSTEM};
  const unsigned op[] = {BZM_OP_READ, BZM_OP_WRITE, BZM_OP_ACQUIRE, BZM_OP_RELEASE};
  const unsigned rsp[] = {BZM_RSP_READ_DATA, BZM_RSP_WRITE_ACK, BZM_RSP_ACQUIRE_ACK, BZM_RSP_RELEASE_ACK};
  b.idle();
  for (int i = 0; i < 4; i++) b.expect(t->o_enc_policy[i] == policy[i], "policy encoding", t->o_enc_policy[i], policy[i]);
  for (int i = 0; i < 3; i++) b.expect(t->o_enc_merge_mode[i] == mode[i], "merge mode encoding", t->o_enc_merge_mode[i], mode[i]);
  for (int i = 0; i < 3; i++) b.expect(t->o_enc_scope[i] == scope[i], "scope encoding", t->o_enc_scope[i], scope[i]);
  for (int i = 0; i < 4; i++) b.expect(t->o_enc_op[i] == op[i], "op encoding", t->o_enc_op[i], op[i]);
  for (int i = 0; i < 4; i++) b.expect(t->o_enc_rsp[i] == rsp[i], "response encoding", t->o_enc_rsp[i], rsp[i]);
  b.expect(t->o_regions == BZM_REGIONS, "region count", t->o_regions, BZM_REGIONS);
  b.expect(t->o_groups == BZM_GROUPS, "group count", t->o_groups, BZM_GROUPS);
  b.expect(t->o_fair_period_reset == BZM_FAIR_PERIOD_RESET, "fair period reset", t->o_fair_period_reset,
           BZM_FAIR_PERIOD_RESET);
}

void test_reset_values(Bench& b, const std::vector<uint32_t>& mapped) {
  b.quiet();
  b.reset();
  for (uint32_t a : mapped) {
    bool err = true;
    uint32_t want = a == BZM_ID_OFFSET ? BZM_ID_VALUE : a == BZM_FAIR_PERIOD_OFFSET ? BZM_FAIR_PERIOD_RESET : 0;
    uint32_t got = b.read(a, &err);
    b.expect(got == want, "reset value", got, want);
    b.expect(!err, "no PSLVERR on a mapped read", err, 0);
  }
  b.expect(b.top()->o_fair_period == BZM_FAIR_PERIOD_RESET, "fair period output after reset",
           b.top()->o_fair_period, BZM_FAIR_PERIOD_RESET);
  b.expect(b.top()->o_region_enable == 0, "regions disabled after reset", b.top()->o_region_enable, 0);
  b.expect(b.top()->o_irq == 0, "irq low after reset", b.top()->o_irq, 0);
}

void test_decode(Bench& b) {
  b.quiet();
  unsigned ok_reads = 0;
  for (uint32_t a = 0; a < ADDR_SPACE; a += 4) {
    bool err;
    uint32_t d = b.read(a, &err);
    if (!err) ok_reads++;
    if (err) b.expect(d == 0, "unmapped read returns 0", d, 0);
  }
  // 16 control and counter words, 16 allocation counters, 5 words for each of 8 regions
  b.expect(ok_reads == 72, "mapped word count", ok_reads, 72);
  for (int i = 0; i < 64; i++) {
    uint32_t a = (uint32_t(b.rng()() % ADDR_SPACE) & ~3u) | uint32_t(1 + b.rng()() % 3);
    bool err;
    b.read(a, &err);
    b.expect(err, "misaligned read gives PSLVERR", err, 1);
  }
}

void test_illegal_writes(Bench& b, const std::vector<uint32_t>& mapped) {
  b.quiet();
  std::vector<uint32_t> before;
  for (uint32_t a : mapped) before.push_back(b.read(a));
  for (uint32_t a = 0; a < ADDR_SPACE; a += 4) {
    Access k = Model::kind(a);
    if (k == Access::UNMAPPED || k == Access::RO) {
      bool err = b.write(a, uint32_t(b.rng()()) | 1u);
      b.expect(err, "PSLVERR on a write to an unmapped or read-only word", err, 1);
    }
  }
  for (size_t i = 0; i < mapped.size(); i++) {
    uint32_t got = b.read(mapped[i]);
    b.expect(got == before[i], "illegal writes have no effect", got, before[i]);
  }
}

void test_read_write(Bench& b) {
  b.quiet();
  Vcsr_harness* t = b.top();
  for (unsigned mode = 0; mode < 4; mode++) {
    for (unsigned policy = 0; policy < 4; policy++) {
      uint32_t d = (mode << BZM_CTRL_MERGE_MODE_SHIFT) | (policy << BZM_CTRL_DEFAULT_POLICY_SHIFT) | 0xFFFFFFCCu;
      b.write(BZM_CTRL_OFFSET, d);
      uint32_t want = d & (BZM_CTRL_MERGE_MODE_MASK | BZM_CTRL_DEFAULT_POLICY_MASK);
      uint32_t got = b.read(BZM_CTRL_OFFSET);
      b.expect(got == want, "CTRL read back", got, want);
      unsigned out_mode = mode == 3 ? BZM_MERGE_MODE_CONSERVATIVE : mode;
      b.expect(t->o_merge_mode == out_mode, "merge mode 3 behaves as 1", t->o_merge_mode, out_mode);
      b.expect(t->o_default_policy == policy, "default policy output", t->o_default_policy, policy);
    }
  }
  const uint32_t periods[] = {0, 1, 2, 0xFFFF, 0x12345, 512};
  for (uint32_t p : periods) {
    b.write(BZM_FAIR_PERIOD_OFFSET, p);
    uint32_t got = b.read(BZM_FAIR_PERIOD_OFFSET);
    b.expect(got == (p & 0xFFFF), "FAIR_PERIOD read back", got, p & 0xFFFF);
    uint32_t out = (p & 0xFFFF) == 0 ? 1 : (p & 0xFFFF);
    b.expect(t->o_fair_period == out, "fair period 0 behaves as 1", t->o_fair_period, out);
  }
  for (int i = 0; i < 32; i++) {
    uint32_t d = uint32_t(b.rng()());
    b.write(BZM_IRQ_ENABLE_OFFSET, d);
    uint32_t got = b.read(BZM_IRQ_ENABLE_OFFSET);
    b.expect(got == (d & BZM_ERR_STATUS_ALL_MASK), "IRQ_ENABLE read back", got, d & BZM_ERR_STATUS_ALL_MASK);
  }
  b.write(BZM_CNT_CTRL_OFFSET, 0xFFFFFFFEu);
  b.expect(b.read(BZM_CNT_CTRL_OFFSET) == 0, "CNT_CTRL reads 0");
}

void test_error_status(Bench& b) {
  Vcsr_harness* t = b.top();
  b.quiet();
  b.write(BZM_ERR_STATUS_OFFSET, BZM_ERR_STATUS_ALL_MASK);
  b.write(BZM_IRQ_ENABLE_OFFSET, 0);

  Events rd;
  rd.rd_error = true;
  Events wr;
  wr.wr_error = true;
  Events poison;
  poison.poison_drop = true;
  Events full;
  full.fwt_full = true;
  const Events* sources[] = {&rd, &wr, &poison, &full};
  const uint32_t bits[] = {BZM_ERR_STATUS_RD_ERR_MASK, BZM_ERR_STATUS_WR_ERR_MASK,
                           BZM_ERR_STATUS_POISON_DROP_MASK, BZM_ERR_STATUS_FWT_FULL_MASK};

  for (int i = 0; i < 4; i++) {
    b.fixed_events(*sources[i]);
    b.idle();
    b.quiet();
    b.idle(3);
    uint32_t got = b.read(BZM_ERR_STATUS_OFFSET);
    b.expect(got == bits[i], "error bit is sticky", got, bits[i]);
    b.expect(t->o_irq == 0, "no irq while disabled", t->o_irq, 0);
    b.write(BZM_IRQ_ENABLE_OFFSET, BZM_ERR_STATUS_ALL_MASK & ~bits[i]);
    b.idle();
    b.expect(t->o_irq == 0, "no irq from another enable", t->o_irq, 0);
    b.write(BZM_IRQ_ENABLE_OFFSET, bits[i]);
    b.idle();
    b.expect(t->o_irq == 1, "irq from an enabled bit", t->o_irq, 1);
    b.write(BZM_ERR_STATUS_OFFSET, BZM_ERR_STATUS_ALL_MASK & ~bits[i]);
    got = b.read(BZM_ERR_STATUS_OFFSET);
    b.expect(got == bits[i], "writing 0 keeps the bit", got, bits[i]);
    b.write(BZM_ERR_STATUS_OFFSET, bits[i]);
    got = b.read(BZM_ERR_STATUS_OFFSET);
    b.expect(got == 0, "writing 1 clears the bit", got, 0);
    b.expect(t->o_irq == 0, "irq drops with the bit", t->o_irq, 0);

    // an error in the cycle of the clearing access phase stays set
    b.fixed_events(*sources[i]);
    b.cycle(true, false, true, BZM_ERR_STATUS_OFFSET, bits[i]);
    b.cycle(true, true, true, BZM_ERR_STATUS_OFFSET, bits[i]);
    b.quiet();
    got = b.read(BZM_ERR_STATUS_OFFSET);
    b.expect(got == bits[i], "a new error wins over a clear in the same cycle", got, bits[i]);
    b.write(BZM_ERR_STATUS_OFFSET, bits[i]);
    b.write(BZM_IRQ_ENABLE_OFFSET, 0);
  }
}

void test_fwt_clear(Bench& b) {
  Vcsr_harness* t = b.top();
  b.quiet();
  const uint32_t values[] = {1, 0, 0xFFFFFFFEu, 0xFFFFFFFFu};
  for (uint32_t d : values) {
    b.write(BZM_FWT_CTRL_OFFSET, d);
    unsigned high = 0;
    for (int i = 0; i < 4; i++) {
      high += t->o_fwt_clear;
      b.idle();
    }
    unsigned want = d & 1;
    b.expect(high == want, "fwt clear is a single pulse on a 1 in bit 0", high, want);
  }
  for (unsigned lines = 0; lines <= 16; lines++) {
    Events level;
    level.fwt_count = lines;
    b.fixed_events(level);
    uint32_t got = b.read(BZM_FWT_CTRL_OFFSET);
    b.expect(got == (lines << BZM_FWT_CTRL_LINES_SHIFT), "FWT_CTRL reads the lines in the table", got, lines);
  }
  b.quiet();
}

void test_counters(Bench& b, const std::vector<uint32_t>& mapped) {
  // random event streams with reads of every counter between them
  b.random_events(40);
  for (int round = 0; round < 20; round++) {
    for (uint32_t a : mapped) {
      if (Model::kind(a) == Access::RO) b.read(a);
    }
    b.idle(unsigned(b.rng()() % 50));
  }
  b.random_events(100);
  b.idle(100);
  b.quiet();
  uint32_t merges = b.read(BZM_CNT_MERGE_OFFSET);
  b.expect(merges >= 100, "merge counter counted a saturated stream", merges, 100);

  // clear with events in the same cycle: each counter keeps only that cycle's increment, and
  // the acquire accepted in the setup phase is open in the access phase
  b.close_acquires();
  Events all;
  all.merge = all.alloc = all.rd_beat = all.wr_beat = true;
  all.rd_error = all.wr_error = all.poison_drop = all.fwt_full = true;
  all.alloc_group = 5;
  all.acq_accept = true;
  b.fixed_events(all);
  b.cycle(true, false, true, BZM_CNT_CTRL_OFFSET, 1);
  b.cycle(true, true, true, BZM_CNT_CTRL_OFFSET, 1);
  b.quiet();
  b.idle();  // the access phase's events reach the counters one cycle later
  uint32_t stall = b.read(BZM_CNT_ACQ_STALL_OFFSET);
  b.expect(stall == 1, "clear then count in one cycle: stall", stall, 1);
  b.expect(b.read(BZM_CNT_MERGE_OFFSET) == 1, "clear then count in one cycle: merge");
  b.expect(b.read(BZM_CNT_RD_BYTES_LO_OFFSET) == BZM_CNT_BYTES_PER_BEAT, "clear then count: read bytes");
  b.expect(b.read(BZM_CNT_ALLOC_OFFSET(5)) == 1, "clear then count: group 5");
  b.expect(b.read(BZM_CNT_ALLOC_OFFSET(4)) == 0, "clear: group 4");
  b.expect(b.read(BZM_CNT_WR_ERR_OFFSET) == 0, "clear drops a B error arriving in its access phase");

  // A B error arriving in cycle u had its B in u-1, so a read with its setup in u+1 counts it
  // and one with its setup in u does not.
  Events wr;
  wr.wr_error = true;
  uint32_t errors = b.read(BZM_CNT_WR_ERR_OFFSET);
  b.fixed_events(wr);
  b.cycle(true, false, false, BZM_CNT_WR_ERR_OFFSET, 0);
  b.quiet();
  b.cycle(true, true, false, BZM_CNT_WR_ERR_OFFSET, 0);
  uint32_t got = b.last_prdata();
  b.expect(got == errors, "B error not yet counted by a read set up one cycle after its B", got, errors);
  b.fixed_events(wr);
  b.idle();
  b.quiet();
  got = b.read(BZM_CNT_WR_ERR_OFFSET);
  b.expect(got == errors + 2, "B error counted by a read set up two cycles after its B", got, errors + 2);

  b.close_acquires();
  b.write(BZM_CNT_CTRL_OFFSET, 1);
  for (uint32_t a : mapped) {
    if (Model::kind(a) == Access::RO && a != BZM_ID_OFFSET) {
      uint32_t got = b.read(a);
      b.expect(got == 0, "counter cleared", got, 0);
    }
  }
  b.write(BZM_ERR_STATUS_OFFSET, BZM_ERR_STATUS_ALL_MASK);
}

// Byte counters cross 2^32 only after 2^27 beats, so their state is preloaded.
void test_byte_counter_high_word(Bench& b) {
  Vcsr_harness* t = b.top();
  b.quiet();
  const uint64_t beats = (uint64_t(1) << 27) - 2;
  t->rootp->csr_harness__DOT__u_csr__DOT__rd_beat_count_r = beats;
  t->rootp->csr_harness__DOT__u_csr__DOT__wr_beat_count_r = beats + 0x1234567;
  b.model().rd_bytes = beats * BZM_CNT_BYTES_PER_BEAT;
  b.model().wr_bytes = (beats + 0x1234567) * BZM_CNT_BYTES_PER_BEAT;
  b.idle();

  uint32_t lo = b.read(BZM_CNT_RD_BYTES_LO_OFFSET);
  uint32_t hi = b.read(BZM_CNT_RD_BYTES_HI_OFFSET);
  b.expect(lo == 0xFFFFFFC0u && hi == 0, "read bytes below 2^32", (uint64_t(hi) << 32) | lo, 0xFFFFFFC0u);

  Events beat;
  beat.rd_beat = beat.wr_beat = true;
  b.fixed_events(beat);
  lo = b.read(BZM_CNT_RD_BYTES_LO_OFFSET);
  b.quiet();
  b.idle(2);
  hi = b.read(BZM_CNT_RD_BYTES_HI_OFFSET);
  b.expect(hi == 0, "HI keeps the snapshot taken with LO", hi, 0);
  lo = b.read(BZM_CNT_RD_BYTES_LO_OFFSET);
  hi = b.read(BZM_CNT_RD_BYTES_HI_OFFSET);
  uint64_t total = (uint64_t(hi) << 32) | lo;
  b.expect(total == b.model().rd_bytes && hi == 1, "read bytes carry into HI", total, b.model().rd_bytes);

  lo = b.read(BZM_CNT_WR_BYTES_LO_OFFSET);
  hi = b.read(BZM_CNT_WR_BYTES_HI_OFFSET);
  total = (uint64_t(hi) << 32) | lo;
  b.expect(total == b.model().wr_bytes, "write bytes 64-bit value", total, b.model().wr_bytes);

  // a refused write to the LO word takes no snapshot
  t->rootp->csr_harness__DOT__u_csr__DOT__wr_beat_count_r = (uint64_t(1) << 27) - 1;
  b.model().wr_bytes = ((uint64_t(1) << 27) - 1) * BZM_CNT_BYTES_PER_BEAT;
  b.idle();
  lo = b.read(BZM_CNT_WR_BYTES_LO_OFFSET);
  Events write_beat;
  write_beat.wr_beat = true;
  b.fixed_events(write_beat);
  b.idle();
  b.quiet();
  bool err = b.write(BZM_CNT_WR_BYTES_LO_OFFSET, 0);
  b.expect(err, "write to a counter gives PSLVERR", err, 1);
  hi = b.read(BZM_CNT_WR_BYTES_HI_OFFSET);
  b.expect(lo == 0xFFFFFFE0u && hi == 0, "HI keeps the snapshot of the last LO read", hi, 0);

  // a beat count that crosses 2^32, read in each cycle around the crossing
  Events read_beat;
  read_beat.rd_beat = true;
  for (unsigned wait = 0; wait < 4; wait++) {
    const uint64_t before = (uint64_t(1) << 32) - 1;
    t->rootp->csr_harness__DOT__u_csr__DOT__rd_beat_count_r = before;
    b.model().rd_bytes = before * BZM_CNT_BYTES_PER_BEAT;
    b.fixed_events(read_beat);
    b.idle();
    b.quiet();
    b.idle(wait);
    lo = b.read(BZM_CNT_RD_BYTES_LO_OFFSET);
    hi = b.read(BZM_CNT_RD_BYTES_HI_OFFSET);
    total = (uint64_t(hi) << 32) | lo;
    uint64_t want = (before + (wait > 0 ? 1 : 0)) * BZM_CNT_BYTES_PER_BEAT;
    b.expect(total == want, "read bytes across 2^32 beats", total, want);
  }
  b.write(BZM_CNT_CTRL_OFFSET, 1);
}

void test_region_commit(Bench& b) {
  Vcsr_harness* t = b.top();
  b.quiet();
  for (unsigned r = 0; r < REGIONS; r++) {
    uint64_t base = (b.rng()() & PAGE_MASK);
    uint64_t limit = (b.rng()() & PAGE_MASK);
    uint64_t old_base = t->o_region_base[r];
    b.write(BZM_REGION_BASE_LO_OFFSET(r), uint32_t(base << 12) | 0xABCu);
    b.write(BZM_REGION_BASE_HI_OFFSET(r), uint32_t(base >> 20) | 0xFFFF0000u);
    b.write(BZM_REGION_LIMIT_LO_OFFSET(r), uint32_t(limit << 12));
    b.write(BZM_REGION_LIMIT_HI_OFFSET(r), uint32_t(limit >> 20));
    b.expect(t->o_region_base[r] == old_base, "staged base is not yet in use", t->o_region_base[r], old_base);
    uint32_t lo = b.read(BZM_REGION_BASE_LO_OFFSET(r));
    uint32_t hi = b.read(BZM_REGION_BASE_HI_OFFSET(r));
    b.expect(lo == uint32_t(base << 12) && hi == uint32_t(base >> 20), "staged base reads back",
             (uint64_t(hi) << 32) | lo, base);
    unsigned policy = unsigned(b.rng()() % 4);
    uint32_t ctrl = BZM_REGION_CTRL_ENABLE_MASK | (policy << BZM_REGION_CTRL_POLICY_SHIFT);
    b.cycle(true, false, true, BZM_REGION_CTRL_OFFSET(r), ctrl | 0xFFFFFFC0u);
    b.cycle(true, true, true, BZM_REGION_CTRL_OFFSET(r), ctrl | 0xFFFFFFC0u);
    bool all = t->o_region_base[r] == base && t->o_region_limit[r] == limit &&
               ((t->o_region_enable >> r) & 1) && t->o_region_policy[r] == policy;
    b.expect(all, "commit applies base, limit, enable and policy in one cycle");
    uint32_t got = b.read(BZM_REGION_CTRL_OFFSET(r));
    b.expect(got == ctrl, "REGION_CTRL read back", got, ctrl);
  }
  // restaging after commit leaves the committed region alone
  b.write(BZM_REGION_BASE_LO_OFFSET(0), 0);
  b.write(BZM_REGION_BASE_HI_OFFSET(0), 0);
  b.idle(2);
  b.write(BZM_REGION_CTRL_OFFSET(0), 0);
  b.expect(t->o_region_base[0] == 0 && (t->o_region_enable & 1) == 0, "disable commits the new staging");
}

void test_random(Bench& b, const std::vector<uint32_t>& mapped, unsigned transfers) {
  for (unsigned n = 0; n < transfers; n++) {
    if (n % 200 == 0) b.random_events(unsigned(b.rng()() % 60));
    if (b.rng()() % 400 == 0) {
      // reset in mid-traffic, with an access in the first cycle after it
      b.reset(1 + unsigned(b.rng()() % 3));
      b.random_transfer(mapped);
      continue;
    }
    b.random_transfer(mapped);
  }
}

void test_mid_reset(Bench& b, const std::vector<uint32_t>& mapped) {
  Vcsr_harness* t = b.top();
  b.random_events(50);
  for (int i = 0; i < 200; i++) b.random_transfer(mapped);
  b.write(BZM_REGION_CTRL_OFFSET(3), 1);
  b.write(BZM_FAIR_PERIOD_OFFSET, 7);
  // reset between the setup and access phases of a write: the transfer is dropped
  b.cycle(true, false, true, BZM_CTRL_OFFSET, 0x31);
  b.reset(1);
  b.quiet();
  b.expect((t->o_region_enable & 8) == 0 && t->o_fair_period == BZM_FAIR_PERIOD_RESET,
           "reset restores the region table and the fairness period");
  uint32_t got = b.read(BZM_CNT_MERGE_OFFSET);
  b.expect(got == 0, "reset clears counters", got, 0);
  got = b.read(BZM_CTRL_OFFSET);
  b.expect(got == 0, "dropped write left CTRL at reset", got, 0);
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }
  Verilated::commandArgs(argc, argv);

  Bench b(seed);
  const std::vector<uint32_t> mapped = mapped_addresses();

  struct Test {
    const char* name;
    std::function<void()> run;
  };
  const std::vector<Test> tests = {
      {"encodings", [&] { b.reset(); test_encodings(b); }},
      {"reset values", [&] { test_reset_values(b, mapped); }},
      {"decode", [&] { test_decode(b); }},
      {"illegal writes", [&] { test_illegal_writes(b, mapped); }},
      {"read and write", [&] { test_read_write(b); }},
      {"error status", [&] { test_error_status(b); }},
      {"fwt clear", [&] { test_fwt_clear(b); }},
      {"counters", [&] { test_counters(b, mapped); }},
      {"byte counter high word", [&] { test_byte_counter_high_word(b); }},
      {"region commit", [&] { test_region_commit(b); }},
      {"random", [&] { test_random(b, mapped, 6000); }},
      {"reset in traffic", [&] { test_mid_reset(b, mapped); }},
  };

  unsigned passed = 0;
  unsigned failed = 0;
  for (const Test& test : tests) {
    uint64_t before = b.failures();
    test.run();
    bool ok = b.failures() == before;
    std::printf("%-24s %s\n", test.name, ok ? "pass" : "FAIL");
    ok ? passed++ : failed++;
  }
  std::printf("seed %lu, %lu cycles, %lu checks\n", (unsigned long)seed, (unsigned long)b.cycles(),
              (unsigned long)b.checks());
  std::printf("csr: %u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

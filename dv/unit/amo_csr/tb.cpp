#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <vector>

#include "Vamo_csr_harness.h"
#include "bzm_amo_regs.h"
#include "verilated.h"

namespace {

constexpr unsigned REGIONS = BZM_AMO_REGIONS;
constexpr unsigned COUNTERS = 11;
constexpr unsigned ERR_BITS = 5;
constexpr uint64_t PAGE_LO_MASK = 0xFFFFF;
constexpr unsigned POLICY_WB = 0;
constexpr uint64_t CYCLES = 200000;
constexpr unsigned FAR_ERR_COUNTER = 7;

// counter offsets in the order of the event inputs
constexpr uint32_t COUNTER_OFFSET[COUNTERS] = {
    BZM_AMO_CNT_LOCAL_OFFSET,     BZM_AMO_CNT_FAR_OFFSET,       BZM_AMO_CNT_REDUCE_OFFSET,
    BZM_AMO_CNT_BUF_HIT_OFFSET,   BZM_AMO_CNT_BUF_MISS_OFFSET,  BZM_AMO_CNT_HOLD_OFFSET,
    BZM_AMO_CNT_FAR_PENDING_OFFSET, BZM_AMO_CNT_FAR_ERR_OFFSET, BZM_AMO_CNT_REL_ERR_OFFSET,
    BZM_AMO_CNT_FETCH_ERR_OFFSET, BZM_AMO_CNT_REFUSED_OFFSET};

struct Events {
  bool local_atomic, far_atomic, reduce, buf_hit, buf_miss, hold_cycle;
  unsigned far_pending, far_error;
  bool refused, fetch_error, release_error, drop_error;

  uint32_t increment(unsigned c) const {
    switch (c) {
      case 0: return local_atomic;
      case 1: return far_atomic;
      case 2: return reduce;
      case 3: return buf_hit;
      case 4: return buf_miss;
      case 5: return hold_cycle;
      case 6: return far_pending;
      case 7: return far_error;
      case 8: return release_error;
      case 9: return fetch_error;
      default: return refused;
    }
  }

  unsigned errors() const {
    return (refused ? BZM_AMO_ERR_STATUS_REFUSED_MASK : 0u) |
           (fetch_error ? BZM_AMO_ERR_STATUS_FETCH_ERR_MASK : 0u) |
           (far_error ? BZM_AMO_ERR_STATUS_FAR_ERR_MASK : 0u) |
           (release_error ? BZM_AMO_ERR_STATUS_REL_ERR_MASK : 0u) |
           (drop_error ? BZM_AMO_ERR_STATUS_DROP_ERR_MASK : 0u);
  }
};

// Register file written from the register map alone.
struct Model {
  bool enable;
  unsigned policy, age_limit, err_status, irq_enable;
  uint32_t count[COUNTERS];
  Events counted;  // events of the last cycle, which the counters take at the next edge
  uint64_t base_stage[REGIONS], limit_stage[REGIONS], base[REGIONS], limit[REGIONS];
  bool region_enable[REGIONS];
  unsigned region_policy[REGIONS];
  bool leave_wb, region_change, pready, pslverr;
  uint32_t prdata;

  void reset() { std::memset(this, 0, sizeof(*this)); enable = true; age_limit = BZM_AMO_AGE_LIMIT_RESET; }

  bool region_block(uint32_t addr) const { return (addr & 3) == 0 && (addr >> 8) == 1; }

  // mapped, writable and read value of an offset
  bool decode(uint32_t addr, bool flush_busy, bool& writable, uint32_t& value) const {
    writable = false;
    value = 0;
    if (region_block(addr)) {
      unsigned r = (addr >> 5) & 7, word = (addr >> 2) & 7;
      writable = word <= 4;
      switch (word) {
        case 0: value = uint32_t((base_stage[r] & PAGE_LO_MASK) << 12); break;
        case 1: value = uint32_t(base_stage[r] >> 20); break;
        case 2: value = uint32_t((limit_stage[r] & PAGE_LO_MASK) << 12); break;
        case 3: value = uint32_t(limit_stage[r] >> 20); break;
        case 4: value = (region_enable[r] ? 1u : 0u) | (region_policy[r] << BZM_AMO_REGION_CTRL_POLICY_SHIFT); break;
        default: return false;
      }
      return true;
    }
    for (unsigned c = 0; c < COUNTERS; c++) {
      if (addr == COUNTER_OFFSET[c]) { value = count[c]; return true; }
    }
    switch (addr) {
      case BZM_AMO_ID_OFFSET: value = BZM_AMO_ID_VALUE; return true;
      case BZM_AMO_CTRL_OFFSET:
        writable = true;
        value = (enable ? BZM_AMO_CTRL_ENABLE_MASK : 0u) | (policy << BZM_AMO_CTRL_DEFAULT_POLICY_SHIFT) |
                ((flush_busy || leave_wb) ? BZM_AMO_CTRL_FLUSH_BUSY_MASK : 0u);
        return true;
      case BZM_AMO_AGE_LIMIT_OFFSET: writable = true; value = age_limit; return true;
      case BZM_AMO_ERR_STATUS_OFFSET: writable = true; value = err_status; return true;
      case BZM_AMO_IRQ_ENABLE_OFFSET: writable = true; value = irq_enable; return true;
      case BZM_AMO_CNT_CTRL_OFFSET: writable = true; return true;
      default: return false;
    }
  }
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {}

  uint64_t failures = 0, reads = 0, writes = 0, slverrs = 0, clears = 0, leaves = 0, changes = 0,
           irq_cycles = 0, flush_reads = 0, reset_accesses = 0;

  void run() {
    model_.reset();
    dut_->i_rst_n = 0;
    idle();
    for (int i = 0; i < 4; i++) step(false);
    dut_->i_rst_n = 1;
    model_.pready = false;

    // accesses whose setup phase fell in reset, then ordinary ones to the same registers
    access_across_reset(false, BZM_AMO_ID_OFFSET, 0);
    access_across_reset(true, BZM_AMO_AGE_LIMIT_OFFSET, 77);
    transfer(false, BZM_AMO_ID_OFFSET, 0);
    transfer(true, BZM_AMO_AGE_LIMIT_OFFSET, 77);

    while (cycle_ < CYCLES) {
      random_transfer();
      if (cycle_ >= CYCLES / 2 && reset_accesses == 2) {
        access_across_reset(false, BZM_AMO_ID_OFFSET, 0);
        access_across_reset(true, BZM_AMO_AGE_LIMIT_OFFSET, uint32_t(rng_()));
      }
    }
    dut_->final();
  }

 private:
  std::unique_ptr<Vamo_csr_harness> dut_{new Vamo_csr_harness};
  std::mt19937_64 rng_;
  Model model_;
  uint64_t cycle_ = 0;

  unsigned pick(unsigned range) { return unsigned(rng_() % range); }
  bool chance(unsigned permille) { return pick(1000) < permille; }

  void fail(const char* what, uint64_t got, uint64_t want) {
    if (++failures <= 20)
      std::printf("ERROR cycle %lu: %s 0x%lx, expected 0x%lx\n", (unsigned long)cycle_, what,
                  (unsigned long)got, (unsigned long)want);
  }

  void idle() {
    dut_->i_psel = 0;
    dut_->i_penable = 0;
    dut_->i_pwrite = 0;
    dut_->i_paddr = 0;
    dut_->i_pwdata = 0;
  }

  Events random_events() {
    Events e{};
    e.local_atomic = chance(300);
    e.far_atomic = chance(300);
    e.reduce = chance(300);
    e.buf_hit = chance(300);
    e.buf_miss = chance(300);
    e.hold_cycle = chance(500);
    e.far_pending = pick(33);
    e.refused = chance(5);
    e.fetch_error = chance(5);
    e.far_error = chance(5) ? 1 + pick(2) : 0;
    e.release_error = chance(5);
    e.drop_error = chance(5);
    return e;
  }

  uint32_t random_offset() {
    static const uint32_t listed[] = {
        BZM_AMO_ID_OFFSET, BZM_AMO_CTRL_OFFSET, BZM_AMO_AGE_LIMIT_OFFSET, BZM_AMO_ERR_STATUS_OFFSET,
        BZM_AMO_IRQ_ENABLE_OFFSET, BZM_AMO_CNT_CTRL_OFFSET, 0x014, 0x01C, 0x04C};
    unsigned kind = pick(10);
    if (kind < 3) return listed[pick(sizeof(listed) / sizeof(listed[0]))];
    if (kind < 5) return COUNTER_OFFSET[pick(COUNTERS)];
    if (kind < 9) return BZM_AMO_REGION_BASE_LO_OFFSET(pick(REGIONS)) + 4 * pick(8);
    return pick(0x1000);
  }

  // One clock cycle: inputs as set, outputs checked against the model, then the edge.
  void step(bool access) {
    Events now = random_events();
    bool flush_busy = chance(200);
    dut_->i_flush_busy = flush_busy;
    dut_->i_local_atomic = now.local_atomic;
    dut_->i_far_atomic = now.far_atomic;
    dut_->i_reduce = now.reduce;
    dut_->i_buf_hit = now.buf_hit;
    dut_->i_buf_miss = now.buf_miss;
    dut_->i_hold_cycle = now.hold_cycle;
    dut_->i_far_pending = now.far_pending;
    dut_->i_refused = now.refused;
    dut_->i_fetch_error = now.fetch_error;
    dut_->i_far_error = now.far_error;
    dut_->i_release_error = now.release_error;
    dut_->i_drop_error = now.drop_error;
    if (!dut_->i_rst_n) {
      now = Events{};
    }
    dut_->i_clk = 0;
    dut_->eval();
    // flops are unknown until the first reset edge
    if (cycle_ > 0) check(access);

    bool setup = dut_->i_rst_n && dut_->i_psel && !dut_->i_penable;
    uint32_t addr = dut_->i_paddr, data = dut_->i_pwdata;
    bool write = dut_->i_pwrite;
    setup_edge_ = false;
    if (setup) {
      bool writable;
      uint32_t value;
      bool mapped = model_.decode(addr, flush_busy, writable, value);
      setup_ok_ = mapped && (!write || writable);
      setup_edge_ = true;
      setup_value_ = write ? 0 : value;
      setup_error_ = !setup_ok_;
      if (!write && addr == BZM_AMO_CTRL_OFFSET && (flush_busy || model_.leave_wb)) flush_reads++;
    }
    if (dut_->i_rst_n) edge(now, access && write && access_ok_, addr, data);
    if (setup) access_ok_ = setup_ok_;

    dut_->i_clk = 1;
    dut_->eval();
    cycle_++;
  }

  bool setup_edge_ = false, setup_ok_ = false, setup_error_ = false, access_ok_ = false;
  uint32_t setup_value_ = 0;

  void edge(const Events& now, bool apply_write, uint32_t addr, uint32_t data) {
    Model& m = model_;
    unsigned clear = apply_write && addr == BZM_AMO_ERR_STATUS_OFFSET ? (data & BZM_AMO_ERR_STATUS_ALL_MASK) : 0;
    m.err_status = (m.err_status & ~clear) | now.errors();

    bool region_ctrl = apply_write && m.region_block(addr) && ((addr >> 2) & 7) == 4;
    bool ctrl = apply_write && addr == BZM_AMO_CTRL_OFFSET;
    unsigned r = (addr >> 5) & 7;
    unsigned new_policy = (data >> 4) & 3;
    m.leave_wb = (region_ctrl && ((m.region_enable[r] && m.region_policy[r] == POLICY_WB) ||
                                  ((data & 1) && new_policy != POLICY_WB))) ||
                 (ctrl && m.policy == POLICY_WB && new_policy != POLICY_WB);
    m.region_change = region_ctrl || ctrl;

    bool count_clear = apply_write && addr == BZM_AMO_CNT_CTRL_OFFSET && (data & BZM_AMO_CNT_CTRL_CLEAR_MASK);
    // the far engine gives its error a cycle late, so CNT_FAR_ERR takes it at this edge
    for (unsigned c = 0; c < COUNTERS; c++) {
      uint32_t increment = c == FAR_ERR_COUNTER ? now.far_error : m.counted.increment(c);
      m.count[c] = count_clear ? 0 : m.count[c] + increment;
    }
    m.counted = now;

    if (apply_write) {
      if (ctrl) {
        m.enable = data & BZM_AMO_CTRL_ENABLE_MASK;
        m.policy = new_policy;
      } else if (addr == BZM_AMO_AGE_LIMIT_OFFSET) {
        m.age_limit = data & BZM_AMO_AGE_LIMIT_CYCLES_MASK;
      } else if (addr == BZM_AMO_IRQ_ENABLE_OFFSET) {
        m.irq_enable = data & BZM_AMO_ERR_STATUS_ALL_MASK;
      } else if (m.region_block(addr)) {
        unsigned word = (addr >> 2) & 7;
        uint64_t lo = data >> 12, hi = uint64_t(data & BZM_AMO_REGION_HI_ADDR_MASK) << 20;
        switch (word) {
          case 0: m.base_stage[r] = (m.base_stage[r] & ~PAGE_LO_MASK) | lo; break;
          case 1: m.base_stage[r] = (m.base_stage[r] & PAGE_LO_MASK) | hi; break;
          case 2: m.limit_stage[r] = (m.limit_stage[r] & ~PAGE_LO_MASK) | lo; break;
          case 3: m.limit_stage[r] = (m.limit_stage[r] & PAGE_LO_MASK) | hi; break;
          case 4:
            m.region_enable[r] = data & 1;
            m.region_policy[r] = new_policy;
            m.base[r] = m.base_stage[r];
            m.limit[r] = m.limit_stage[r];
            break;
          default: break;
        }
      }
      if (count_clear) clears++;
    }

    m.pready = true;
    m.pslverr = setup_edge_ && setup_error_;
    if (setup_edge_) m.prdata = setup_value_;
  }

  void check(bool access) {
    const Model& m = model_;
    if (dut_->o_pready != m.pready) fail("PREADY", dut_->o_pready, m.pready);
    if (dut_->o_pslverr != m.pslverr) fail("PSLVERR", dut_->o_pslverr, m.pslverr);
    if (access && dut_->o_prdata != m.prdata) fail("PRDATA", dut_->o_prdata, m.prdata);
    if (!dut_->i_rst_n) return;
    bool irq = (m.err_status & m.irq_enable) != 0;
    if (dut_->o_irq != irq) fail("IRQ", dut_->o_irq, irq);
    if (dut_->o_enable != m.enable) fail("ENABLE", dut_->o_enable, m.enable);
    if (dut_->o_default_policy != m.policy) fail("DEFAULT_POLICY", dut_->o_default_policy, m.policy);
    if (dut_->o_age_limit != m.age_limit) fail("AGE_LIMIT", dut_->o_age_limit, m.age_limit);
    if (dut_->o_leave_wb != m.leave_wb) fail("leave write-back", dut_->o_leave_wb, m.leave_wb);
    if (dut_->o_region_change != m.region_change) fail("region change", dut_->o_region_change, m.region_change);
    for (unsigned r = 0; r < REGIONS; r++) {
      if (((dut_->o_region_enable >> r) & 1) != m.region_enable[r]) fail("region enable", r, m.region_enable[r]);
      if (dut_->o_region_policy[r] != m.region_policy[r]) fail("region policy", dut_->o_region_policy[r], m.region_policy[r]);
      if (dut_->o_region_base[r] != m.base[r]) fail("region base", dut_->o_region_base[r], m.base[r]);
      if (dut_->o_region_limit[r] != m.limit[r]) fail("region limit", dut_->o_region_limit[r], m.limit[r]);
    }
    irq_cycles += irq;
    leaves += m.leave_wb;
    changes += m.region_change;
  }

  void random_transfer() {
    uint32_t addr = random_offset();
    bool write = chance(500);
    uint32_t data = uint32_t(rng_());
    if (addr == BZM_AMO_CNT_CTRL_OFFSET && chance(700)) data &= ~BZM_AMO_CNT_CTRL_CLEAR_MASK;
    if (addr == BZM_AMO_CNT_CTRL_OFFSET && chance(300)) data |= BZM_AMO_CNT_CTRL_CLEAR_MASK;
    transfer(write, addr, data);
  }

  void setup_phase(bool write, uint32_t addr, uint32_t data) {
    dut_->i_psel = 1;
    dut_->i_penable = 0;
    dut_->i_pwrite = write;
    dut_->i_paddr = addr;
    dut_->i_pwdata = data;
  }

  // One APB access with its setup and access phases, then up to two idle cycles.
  void transfer(bool write, uint32_t addr, uint32_t data) {
    setup_phase(write, addr, data);
    step(false);
    dut_->i_penable = 1;
    bool error = setup_error_;
    step(true);
    if (write) writes++;
    else reads++;
    if (error) slverrs++;
    idle();
    for (unsigned i = pick(3); i > 0; i--) step(false);
  }

  // Reset with an APB setup phase in its last cycle. The access phase goes on from cycle 0,
  // where PREADY is low, and must end in cycle 1 with no PSLVERR, PRDATA 0 and no write.
  void access_across_reset(bool write, uint32_t addr, uint32_t data) {
    dut_->i_rst_n = 0;
    idle();
    step(false);

    // The model resets only now, since the registers hold their values until the first
    // reset edge.
    model_.reset();
    setup_edge_ = setup_ok_ = setup_error_ = access_ok_ = false;
    setup_value_ = 0;
    step(false);
    setup_phase(write, addr, data);
    step(false);

    dut_->i_rst_n = 1;
    dut_->i_penable = 1;
    step(false);
    step(true);
    reset_accesses++;
    idle();
    step(false);
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }
  Verilated::commandArgs(argc, argv);
  Bench b(seed);
  b.run();
  std::printf("seed %lu: %lu reads, %lu writes, %lu PSLVERR, %lu counter clears, %lu leave write-back, "
              "%lu region changes, %lu interrupt cycles, %lu FLUSH_BUSY reads, %lu accesses across reset\n",
              (unsigned long)seed, (unsigned long)b.reads, (unsigned long)b.writes, (unsigned long)b.slverrs,
              (unsigned long)b.clears, (unsigned long)b.leaves, (unsigned long)b.changes,
              (unsigned long)b.irq_cycles, (unsigned long)b.flush_reads, (unsigned long)b.reset_accesses);
  bool exercised = b.reads && b.writes && b.slverrs && b.clears && b.leaves && b.changes && b.irq_cycles &&
                   b.flush_reads && b.reset_accesses == 4;
  if (!exercised) std::printf("ERROR: a register path was never exercised\n");
  if (b.failures || !exercised) {
    std::printf("FAIL amo_csr: %lu errors\n", (unsigned long)b.failures);
    return 1;
  }
  std::printf("PASS amo_csr seed %lu\n", (unsigned long)seed);
  return 0;
}

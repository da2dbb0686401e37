#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Valu_harness.h"
#include "verilated.h"

namespace {

constexpr unsigned ENTRIES = 32;
constexpr unsigned CHUNK = 64;
constexpr uint64_t WATCHDOG_CYCLES = 2000;  // cycles without a take or write while work is pending

enum Op { ADD, MIN, MAX, AND, OR, XOR, INC, DEC, EXCH, CAS, OPS };
enum Type { U32, S32, U64, S64, F32, TYPES };
enum RspOp { READ_DATA = 0, WRITE_ACK = 1 };

const char *op_name[OPS] = {"ADD", "MIN", "MAX", "AND", "OR", "XOR", "INC", "DEC", "EXCH", "CAS"};
const char *type_name[TYPES] = {"U32", "S32", "U64", "S64", "F32"};

using Chunk = std::array<uint8_t, CHUNK>;

struct Request {
  unsigned entry = 0;
  uint64_t mask = 0;
  unsigned op = ADD;
  unsigned type = U32;
  bool reduce = false;
  Chunk operand{};
  Chunk cmp{};
  unsigned id = 0;
  unsigned tag = 0;
  bool acquire = false;
  unsigned scope = 0;
};

struct Result {
  unsigned entry;
  uint64_t mask;
  Chunk data;  // bytes outside the mask are not compared
  unsigned rsp_op;
  unsigned id;
  unsigned tag;
  Chunk rsp_data;
  bool acquire;
  unsigned scope;
};

// REFERENCE
// Written from the operation table of the unit's specification.
template <typename T, typename U>
T int_op(unsigned op, T a, T b, T c) {
  switch (op) {
    case ADD: return T(U(a) + U(b));
    case MIN: return b < a ? b : a;
    case MAX: return b > a ? b : a;
    case AND: return T(U(a) & U(b));
    case OR: return T(U(a) | U(b));
    case XOR: return T(U(a) ^ U(b));
    case INC: return a >= b ? T(0) : T(U(a) + 1);
    case DEC: return (a == 0 || a > b) ? b : T(U(a) - 1);
    case EXCH: return b;
    case CAS: return a == c ? b : a;
    default: return a;
  }
}

uint32_t flush(uint32_t x) { return ((x >> 23) & 0xFF) == 0 ? (x & 0x80000000u) : x; }

uint32_t f32_add(uint32_t a, uint32_t b) {
  float fa, fb;
  a = flush(a);
  b = flush(b);
  std::memcpy(&fa, &a, 4);
  std::memcpy(&fb, &b, 4);
  volatile float sum = fa + fb;
  float stored = sum;
  uint32_t r;
  std::memcpy(&r, &stored, 4);
  if (std::isnan(stored)) return 0x7FC00000u;
  return flush(r);
}

uint32_t get32(const Chunk &c, unsigned lane) {
  uint32_t v;
  std::memcpy(&v, &c[4 * lane], 4);
  return v;
}
void put32(Chunk &c, unsigned lane, uint32_t v) { std::memcpy(&c[4 * lane], &v, 4); }
uint64_t get64(const Chunk &c, unsigned pair) {
  uint64_t v;
  std::memcpy(&v, &c[8 * pair], 8);
  return v;
}
void put64(Chunk &c, unsigned pair, uint64_t v) { std::memcpy(&c[8 * pair], &v, 8); }

bool wide(unsigned type) { return type == U64 || type == S64; }

// new chunk after the request, and the response data of an ATOMIC
void apply(const Request &r, const Chunk &old, Chunk &after, Chunk &rsp) {
  after = old;
  rsp.fill(0);
  unsigned lanes = wide(r.type) ? 8 : 16;
  unsigned bytes = wide(r.type) ? 8 : 4;
  for (unsigned l = 0; l < lanes; l++) {
    if (!((r.mask >> (l * bytes)) & 1)) continue;
    if (wide(r.type)) {
      uint64_t a = get64(old, l), b = get64(r.operand, l), c = get64(r.cmp, l), v;
      if (r.type == U64)
        v = int_op<uint64_t, uint64_t>(r.op, a, b, c);
      else
        v = uint64_t(int_op<int64_t, uint64_t>(r.op, int64_t(a), int64_t(b), int64_t(c)));
      put64(after, l, v);
      if (!r.reduce) put64(rsp, l, a);
    } else {
      uint32_t a = get32(old, l), b = get32(r.operand, l), c = get32(r.cmp, l), v;
      if (r.type == U32)
        v = int_op<uint32_t, uint32_t>(r.op, a, b, c);
      else if (r.type == S32)
        v = uint32_t(int_op<int32_t, uint32_t>(r.op, int32_t(a), int32_t(b), int32_t(c)));
      else
        v = f32_add(a, b);
      put32(after, l, v);
      if (!r.reduce) put32(rsp, l, a);
    }
  }
}

// F32 EDGE CASES
const uint32_t F_INF = 0x7F800000u, F_NINF = 0xFF800000u, F_MAX = 0x7F7FFFFFu, F_MIN = 0x00800000u;
const uint32_t F_ONE = 0x3F800000u;

struct Pair {
  uint32_t a, b;
  const char *what;
};

const std::vector<Pair> edge_pairs = {
    {0x00000001u, 0x00000000u, "subnormal + 0"},
    {0x807FFFFFu, 0x00000000u, "-subnormal + 0"},
    {0x807FFFFFu, 0x80000000u, "-subnormal + -0"},
    {0x00400000u, F_ONE, "subnormal + 1"},
    {F_ONE, 0x80400000u, "1 + -subnormal"},
    {0x00400000u, 0x00400000u, "subnormal + subnormal"},
    {F_MIN, 0x80800001u, "underflow to -0"},
    {0x00800001u, 0x80800000u, "underflow to +0"},
    {0x00C00000u, 0x80800000u, "difference of normals is subnormal"},
    {0x00E00000u, 0x80800000u, "one place of cancellation below normal"},
    {0x01000000u, 0x80800001u, "cancellation to min normal range"},
    {0x01000000u, 0x80C00000u, "cancellation to exponent zero"},
    {0x01500000u, 0x81200000u, "cancellation below normal, exact guess"},
    {0x01C00000u, 0x81200000u, "cancellation to exponent one"},
    {F_MAX, F_MAX, "overflow to inf"},
    {0xFF7FFFFFu, 0xFF7FFFFFu, "overflow to -inf"},
    {F_MAX, 0x73000000u, "max + half ulp ties to even and overflows"},
    {F_MAX, 0x73800000u, "max + one ulp overflows"},
    {F_MAX, 0x72FFFFFFu, "max + just under half ulp stays"},
    {0x7F000000u, 0x7F000000u, "carry out at exponent 254 overflows"},
    {F_INF, F_NINF, "inf + -inf"},
    {F_NINF, F_INF, "-inf + inf"},
    {F_INF, F_INF, "inf + inf"},
    {F_NINF, F_ONE, "-inf + 1"},
    {F_ONE, F_INF, "1 + inf"},
    {0x7FC00000u, F_ONE, "qNaN + 1"},
    {F_ONE, 0x7F800001u, "1 + sNaN"},
    {0xFFC00001u, F_INF, "-NaN + inf"},
    {0x7FFFFFFFu, 0x00000001u, "NaN + subnormal"},
    {F_ONE, 0x33800000u, "1 + 2^-24 ties to even, down"},
    {0x3F800001u, 0x33800000u, "(1 + ulp) + 2^-24 ties to even, up"},
    {F_ONE, 0x33800001u, "just above the tie"},
    {F_ONE, 0xB3800000u, "1 - 2^-24 exact"},
    {F_ONE, 0xB3000000u, "1 - 2^-25 tie"},
    {0x3FFFFFFFu, 0x34000000u, "carry out of rounding"},
    {0x4B7FFFFFu, 0x3F000000u, "2^24 - 1 + 0.5 ties to even"},
    {0x4B7FFFFEu, 0x3F000000u, "2^24 - 2 + 0.5 ties to even"},
    {0x12345678u, 0x92345678u, "exact cancellation"},
    {0x92345678u, 0x12345678u, "exact cancellation, negative first"},
    {0x00000000u, 0x80000000u, "+0 + -0"},
    {0x80000000u, 0x80000000u, "-0 + -0"},
    {0x80000000u, 0x00000000u, "-0 + +0"},
    {0x80000000u, 0x3F800000u, "-0 + 1"},
    {0x3F800000u, 0xBF7FFFFFu, "massive cancellation"},
    {0x4B000001u, 0xCB000000u, "cancellation leaves one"},
    {0x7E800000u, 0x7E800000u, "large + large"},
    {0x3F800000u, 0x0C000000u, "far smaller operand is sticky"},
    {0xBF800000u, 0x0C000000u, "far smaller operand, subtract"},
    {0x40000000u, 0xB4400000u, "subtract with borrow from guard"},
    {0x3FC00000u, 0x3FC00000u, "1.5 + 1.5"},
    {0x3FC00000u, 0xBFBFFFFFu, "cancellation of 23 places, equal exponents"},
    {0x40000000u, 0xBFFFFFFFu, "cancellation to one ulp of 1"},
    {0x41200000u, 0xC1100000u, "10 - 9"},
    {0x3F9A0000u, 0xBF980000u, "cancellation of six places, equal exponents"},
    {0x40490FDBu, 0xC0490FD0u, "pi less a near neighbour"},
    {0x3F800001u, 0xBF000003u, "exponents one apart, one place of cancellation"},
};

// TESTBENCH
struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Valu_harness> dut;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  unsigned errors = 0;

  Chunk ram[ENTRIES]{};       // buffer RAM as written by fills and results
  Chunk ram_before[ENTRIES]{};  // the RAM at the start of the cycle before
  Chunk golden[ENTRIES]{};    // value after every operation taken so far
  unsigned in_flight[ENTRIES]{};
  uint64_t usable_from[ENTRIES]{};  // first cycle an operation may be offered after a fill

  bool offered = false;
  Request offer;
  std::deque<Result> writes, responses;
  uint64_t taken = 0, written = 0, answered = 0, float_taken = 0;
  uint64_t last_progress = 0;
  unsigned rsp_ready_percent = 100;

  explicit Bench(uint64_t seed) : context(new VerilatedContext), rng(seed) {
    dut.reset(new Valu_harness(context.get()));
    dut->i_clk = 0;
    dut->i_rst_n = 0;
    dut->i_valid = 0;
    dut->i_rsp_ready = 0;
    dut->eval();
    for (unsigned e = 0; e < ENTRIES; e++) fill(e, random_chunk());
    for (int i = 0; i < 3; i++) edge();
    dut->i_rst_n = 1;
  }

  uint64_t bits(unsigned n) { return n >= 64 ? rng() : rng() & ((uint64_t(1) << n) - 1); }
  bool chance(unsigned percent) { return rng() % 100 < percent; }

  Chunk random_chunk() {
    Chunk c;
    for (unsigned lane = 0; lane < 16; lane++) put32(c, lane, word());
    return c;
  }

  // values near the boundaries of every type, and F32 values near each other
  uint32_t word() {
    static const uint32_t corners[] = {0, 1, 2, 0x7FFFFFFFu, 0x80000000u, 0x80000001u, 0xFFFFFFFFu,
                                       0xFFFFFFFEu, F_ONE, 0xBF800000u, F_INF, F_NINF, 0x7FC00000u,
                                       0x00000001u, F_MIN, F_MAX, 0x80000000u};
    switch (rng() % 6) {
      case 0: return corners[rng() % (sizeof corners / sizeof corners[0])];
      case 1: return uint32_t(bits(4));
      case 2: return uint32_t(0x3F000000u + bits(24));  // 0.5 to 2 and beyond
      case 3: return uint32_t(0xBF000000u + bits(24));
      default: return uint32_t(rng());
    }
  }

  // Fill an entry as the buffer does after a free, with no operation of it in flight.
  void fill(unsigned entry, const Chunk &data) {
    ram[entry] = data;
    ram_before[entry] = data;
    golden[entry] = data;
  }

  void set_wide(VlWide<16> &port, const Chunk &c) {
    for (unsigned w = 0; w < 16; w++) port[w] = get32(c, w);
  }
  Chunk get_wide(const VlWide<16> &port) {
    Chunk c;
    for (unsigned w = 0; w < 16; w++) put32(c, w, port[w]);
    return c;
  }

  void drive() {
    dut->i_valid = offered;
    dut->i_entry = offer.entry;
    dut->i_mask = offer.mask;
    dut->i_amo_op = offer.op;
    dut->i_amo_type = offer.type;
    dut->i_reduce = offer.reduce;
    set_wide(dut->i_operand, offer.operand);
    set_wide(dut->i_cmp, offer.cmp);
    dut->i_id = offer.id;
    dut->i_tag = offer.tag;
    dut->i_acquire = offer.acquire;
    dut->i_scope = offer.scope;
  }

  // An operation offered in cycle f carries the RAM as read in cycle f - 1.
  void make_offer(const Request &r) {
    offer = r;
    offered = true;
    in_flight[r.entry]++;
    set_wide(dut->i_old, ram_before[r.entry]);
  }

  void check_write() {
    if (writes.empty()) {
      report("result written with no operation outstanding");
      return;
    }
    Result want = writes.front();
    writes.pop_front();
    Chunk data = get_wide(dut->o_wr_data);
    bool bad = dut->o_wr_entry != want.entry || dut->o_wr_mask != want.mask;
    for (unsigned b = 0; b < CHUNK && !bad; b++)
      if (((want.mask >> b) & 1) && data[b] != want.data[b]) bad = true;
    if (bad) {
      report("result write differs");
      std::printf("  entry %u/%u mask %016llx/%016llx\n", unsigned(dut->o_wr_entry), want.entry,
                  (unsigned long long)dut->o_wr_mask, (unsigned long long)want.mask);
      for (unsigned l = 0; l < 16; l++)
        if (get32(data, l) != get32(want.data, l))
          std::printf("  lane %u got %08x want %08x\n", l, get32(data, l), get32(want.data, l));
    }
    for (unsigned b = 0; b < CHUNK; b++)
      if ((dut->o_wr_mask >> b) & 1) ram[dut->o_wr_entry][b] = data[b];
    in_flight[dut->o_wr_entry & (ENTRIES - 1)]--;
    written++;
  }

  void check_response() {
    if (responses.empty()) {
      report("response with no operation outstanding");
      return;
    }
    Result want = responses.front();
    responses.pop_front();
    Chunk data = get_wide(dut->o_rsp_data);
    if (dut->o_rsp_op != want.rsp_op || dut->o_rsp_id != want.id || dut->o_rsp_tag != want.tag ||
        dut->o_rsp_error || bool(dut->o_rsp_acquire) != want.acquire || dut->o_rsp_scope != want.scope ||
        data != want.rsp_data) {
      report("response differs");
      for (unsigned l = 0; l < 16; l++)
        if (get32(data, l) != get32(want.rsp_data, l))
          std::printf("  lane %u got %08x want %08x\n", l, get32(data, l), get32(want.rsp_data, l));
    }
    answered++;
  }

  void report(const char *what) {
    errors++;
    if (errors <= 10) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what);
  }

  // One clock cycle. Returns true when the offered operation was taken.
  bool step() {
    drive();
    dut->i_rsp_ready = chance(rsp_ready_percent);
    dut->eval();

    bool take = offered && dut->o_ready;
    if (take) {
      Result r;
      Chunk after;
      apply(offer, golden[offer.entry], after, r.rsp_data);
      golden[offer.entry] = after;
      r.entry = offer.entry;
      r.mask = offer.mask;
      r.data = after;
      r.rsp_op = offer.reduce ? WRITE_ACK : READ_DATA;
      r.id = offer.id;
      r.tag = offer.tag;
      r.acquire = offer.acquire;
      r.scope = offer.scope;
      writes.push_back(r);
      responses.push_back(r);
      taken++;
      if (offer.type == F32) float_taken++;
      offered = false;
      last_progress = cycle;
    }
    bool wrote = dut->o_wr_valid;
    if (dut->o_rsp_valid && dut->i_rsp_ready) {
      check_response();
      last_progress = cycle;
    }

    for (unsigned e = 0; e < ENTRIES; e++) ram_before[e] = ram[e];
    if (wrote) {
      check_write();
      last_progress = cycle;
    }

    dut->i_clk = 1;
    dut->eval();
    dut->i_clk = 0;
    dut->eval();
    cycle++;
    if (cycle - last_progress > WATCHDOG_CYCLES) {
      std::printf("FAIL watchdog: nothing taken, written or answered for %llu cycles\n",
                  (unsigned long long)WATCHDOG_CYCLES);
      std::exit(1);
    }
    return take;
  }

  void edge() {
    dut->i_clk = 1;
    dut->eval();
    dut->i_clk = 0;
    dut->eval();
  }

  Request random_request(unsigned entry, unsigned type) {
    Request r;
    r.entry = entry;
    r.type = type;
    r.op = type == F32 ? ADD : unsigned(rng() % OPS);
    r.reduce = r.op != EXCH && r.op != CAS && chance(40);
    r.id = unsigned(bits(6));
    r.tag = unsigned(bits(8));
    r.acquire = chance(30);
    r.scope = unsigned(rng() % 3);
    unsigned lanes = wide(type) ? 8 : 16, bytes = wide(type) ? 8 : 4;
    uint64_t lane_bits = rng() & ((uint64_t(1) << lanes) - 1);
    if (chance(30)) lane_bits = uint64_t(1) << (rng() % lanes);
    if (chance(20)) lane_bits = (uint64_t(1) << lanes) - 1;
    if (lane_bits == 0) lane_bits = 1;
    for (unsigned l = 0; l < lanes; l++)
      if ((lane_bits >> l) & 1) r.mask |= ((uint64_t(1) << bytes) - 1) << (l * bytes);
    r.operand = random_chunk();
    r.cmp = random_chunk();
    // operands near the current value, so compares, CAS and INC/DEC take both ways
    const Chunk &now = golden[entry];
    for (unsigned l = 0; l < 16; l++) {
      uint32_t v = get32(now, l);
      switch (rng() % 8) {
        case 0: put32(r.operand, l, v); break;
        case 1: put32(r.operand, l, v + 1); break;
        case 2: put32(r.operand, l, v - 1); break;
        case 3: put32(r.operand, l, v ^ 0x80000000u); break;
        default: break;
      }
      if (chance(50)) put32(r.cmp, l, v);
    }
    if (wide(type) && chance(30)) {
      for (unsigned p = 0; p < 8; p++) put64(r.cmp, p, get64(now, p));
    }
    return r;
  }

  // Run until every offered operation is written and answered.
  void drain() {
    while ((offered || !writes.empty() || !responses.empty()) && errors == 0) step();
  }

  // The entry can be filled again once nothing of it is offered or in flight.
  bool idle(unsigned entry) const { return in_flight[entry] == 0 && !(offered && offer.entry == entry); }

  // RANDOM TRAFFIC
  // A few hot entries make consecutive operations meet; fills of idle entries check that
  // no result older than the RAM copy is forwarded.
  void random_phase(uint64_t cycles, unsigned hot, unsigned offer_percent, unsigned fill_percent) {
    uint64_t end = cycle + cycles;
    while (cycle < end && errors == 0) {
      if (!offered && chance(offer_percent)) {
        unsigned entry = unsigned(rng() % hot);
        if (cycle >= usable_from[entry]) {
          unsigned type = unsigned(rng() % TYPES);
          make_offer(random_request(entry, type));
        }
      }
      if (chance(fill_percent) && !dut->o_wr_valid) {
        unsigned entry = unsigned(rng() % hot);
        if (idle(entry)) {
          step_with_fill(entry);
          continue;
        }
      }
      step();
    }
  }

  // A fill takes the write port in a cycle without a result and lands at its end.
  void step_with_fill(unsigned entry) {
    Chunk data = random_chunk();
    step();
    fill_after_step(entry, data);
  }

  void fill_after_step(unsigned entry, const Chunk &data) {
    ram[entry] = data;
    golden[entry] = data;
    usable_from[entry] = cycle + 1;
  }

  // DIRECTED F32 EDGE CASES
  void edge_phase() {
    unsigned entry = 0;
    for (size_t base = 0; base < edge_pairs.size(); base += 16) {
      for (unsigned order = 0; order < 2; order++) {
        while (!idle(entry)) step();
        Chunk old{}, operand{};
        for (unsigned l = 0; l < 16; l++) {
          const Pair &p = edge_pairs[(base + l) % edge_pairs.size()];
          put32(old, l, order ? p.b : p.a);
          put32(operand, l, order ? p.a : p.b);
        }
        step();
        fill_after_step(entry, old);
        while (cycle < usable_from[entry]) step();
        Request r;
        r.entry = entry;
        r.type = F32;
        r.op = ADD;
        r.mask = ~uint64_t(0);
        r.operand = operand;
        r.tag = unsigned(base + order);
        make_offer(r);
        while (offered) step();
        drain();
        entry = (entry + 1) % ENTRIES;
      }
    }
  }

  // RATE OF ONE KIND OF TRAFFIC
  // Operations are offered in every cycle with the response port always ready.
  double rate(unsigned type, unsigned entries, unsigned count) {
    drain();
    rsp_ready_percent = 100;
    uint64_t start = cycle, done = 0;
    unsigned next = 0;
    while (done < count && errors == 0 && cycle - start < 10ull * count) {
      if (!offered) {
        Request r = random_request(next % entries, type);
        make_offer(r);
      }
      if (step()) {
        done++;
        next++;
      }
    }
    double figure = double(done) / double(cycle - start);
    drain();
    return figure;
  }
};

}  // namespace

int main(int argc, char **argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
  }
  std::printf("amo_alu seed %llu\n", (unsigned long long)seed);
  Bench bench(seed);
  bench.context->commandArgs(argc, argv);

  // F32 edge cases, each pair in both orders
  bench.edge_phase();
  std::printf("f32 edge cases: %zu pairs in both orders, %s\n", edge_pairs.size(),
              bench.errors ? "failed" : "passed");

  // rates of the ALU alone against the unit's targets
  struct Target {
    const char *what;
    unsigned type, entries;
    double minimum;
  } targets[] = {
      {"integer on one chunk", U32, 1, 0.95}, {"64-bit on one chunk", S64, 1, 0.95},
      {"F32 ADD on one chunk", F32, 1, 0.45}, {"F32 ADD on 16 chunks", F32, 16, 0.95},
  };
  for (const Target &t : targets) {
    double figure = bench.rate(t.type, t.entries, 2000);
    std::printf("rate %-22s %.3f per cycle (target %.2f)\n", t.what, figure, t.minimum);
    if (figure < t.minimum) bench.report("rate below its target");
  }

  // random traffic: hot chunks with a stalling response port, then all entries
  bench.rsp_ready_percent = 70;
  bench.random_phase(30000, 2, 90, 2);
  bench.rsp_ready_percent = 95;
  bench.random_phase(30000, 4, 100, 1);
  bench.rsp_ready_percent = 50;
  bench.random_phase(20000, ENTRIES, 60, 5);
  bench.rsp_ready_percent = 100;
  bench.drain();

  for (unsigned e = 0; e < ENTRIES; e++)
    if (bench.ram[e] != bench.golden[e]) bench.report("final chunk differs from the reference");
  if (bench.taken != bench.written || bench.taken != bench.answered)
    bench.report("operations, writes and responses do not match in number");

  std::printf("operations %llu (F32 %llu), writes %llu, responses %llu, cycles %llu\n",
              (unsigned long long)bench.taken, (unsigned long long)bench.float_taken,
              (unsigned long long)bench.written, (unsigned long long)bench.answered,
              (unsigned long long)bench.cycle);
  bench.dut->final();
#if VM_COVERAGE
  bench.context->coveragep()->write("coverage.dat");
#endif
  if (bench.errors) {
    std::printf("FAIL %u errors\n", bench.errors);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}

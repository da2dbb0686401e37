#include <cinttypes>
#include <cstdio>

#include "far_mem.h"
#include "slice_port.h"

// PORTS OF A TOP
// Plain members with the unit's port names stand in for the simulated top, so the AXI memory and
// the slice model can be checked without the RTL.
struct FakeTop {
  uint8_t o_awvalid = 0, i_awready = 0, o_awid = 0, o_awlen = 0, o_awsize = 0, o_awburst = 1, o_awcache = 2,
          o_awprot = 2, o_awatop = 0, o_awuser = 0;
  uint64_t o_awaddr = 0;
  uint8_t o_wvalid = 0, i_wready = 0, o_wlast = 1;
  uint32_t o_wdata[8] = {}, o_wstrb = 0;
  uint8_t i_bvalid = 0, o_bready = 1, i_bid = 0, i_bresp = 0;
  uint8_t i_rvalid = 0, o_rready = 1, i_rid = 0, i_rresp = 0, i_rlast = 0;
  uint32_t i_rdata[8] = {};

  uint8_t o_dn_req_valid = 0, i_dn_req_ready = 0, o_dn_req_op = 0, o_dn_req_scope = 0, o_dn_req_id = 0,
          o_dn_req_tag = 0;
  uint64_t o_dn_req_addr = 0, o_dn_req_mask = 0;
  uint32_t o_dn_req_data[16] = {};
  uint8_t i_dn_rsp_valid = 0, o_dn_rsp_ready = 1, i_dn_rsp_op = 0, i_dn_rsp_id = 0, i_dn_rsp_tag = 0,
          i_dn_rsp_error = 0;
  uint32_t i_dn_rsp_data[16] = {};
};

namespace {

int failures = 0;

void expect(bool condition, const char* what) {
  if (!condition) {
    ++failures;
    std::printf("FAIL %s\n", what);
  }
}

struct Bench {
  Rng rng{3};
  ByteStore store;
  FarMem far{rng, store};
  SlicePort slice{rng, store};
  FakeTop top;
  uint64_t cycle = 0;
  void tick() {
    far.observe(top, cycle);
    slice.observe(top, cycle);
    ++cycle;
    far.drive(top, cycle);
    slice.drive(top, cycle);
  }
};

// One AXI atomic through the channels; returns the R data of the lane (or ~0 without R) and the B response.
uint64_t far_atomic(Bench& b, int id, uint64_t addr, int size, int atop, int user, const uint8_t* window_bytes,
                    uint32_t strobe, int* bresp, uint64_t* latency = nullptr) {
  FakeTop& t = b.top;
  t.o_awvalid = 1;
  t.o_awid = uint8_t(id);
  t.o_awaddr = addr;
  t.o_awsize = uint8_t(size);
  t.o_awatop = uint8_t(atop);
  t.o_awuser = uint8_t(user);
  t.o_wvalid = 1;
  bus_set(t.o_wdata, window_bytes, 32);
  t.o_wstrb = strobe;
  bool aw = false, w = false, got_b = false, got_r = (atop & 0x30) == kAtopStore;
  uint64_t old = ~0ull, aw_cycle = 0, last_cycle = 0;
  int lane = (atop == kAtopCompare) ? (1 << size) / 2 : (1 << size);
  for (int n = 0; n < 2000 && !(aw && w && got_b && got_r); ++n) {
    bool aw_taken = t.o_awvalid && t.i_awready, w_taken = t.o_wvalid && t.i_wready;
    bool b_taken = t.i_bvalid && t.o_bready, r_taken = t.i_rvalid && t.o_rready;
    if (aw_taken) aw_cycle = b.cycle;
    if (b_taken || r_taken) last_cycle = b.cycle;
    if (b_taken) {
      got_b = true;
      *bresp = t.i_bresp;
    }
    if (r_taken) {
      got_r = true;
      uint8_t data[32];
      bus_bytes(t.i_rdata, data, 32);
      old = 0;
      for (int k = 0; k < lane; ++k) old |= uint64_t(data[(addr + uint64_t(k)) & 31]) << (8 * k);
    }
    b.tick();
    if (aw_taken) {
      aw = true;
      t.o_awvalid = 0;
    }
    if (w_taken) {
      w = true;
      t.o_wvalid = 0;
    }
  }
  expect(aw && w && got_b && got_r, "far transaction completes");
  if (latency) *latency = last_cycle - aw_cycle;
  return old;
}

void lane_bytes(uint8_t* window, uint64_t addr, int bytes, uint64_t value) {
  for (int k = 0; k < bytes; ++k) window[(addr + uint64_t(k)) & 31] = uint8_t(value >> (8 * k));
}

uint32_t lane_strobe(uint64_t addr, int bytes) { return uint32_t(((1ull << bytes) - 1) << (addr & 31)); }

void far_checks() {
  Bench b;
  int bresp = 0;
  uint8_t window[32] = {};

  // AtomicCompare of a lane in the upper half of its window: the swap value comes first
  uint64_t addr = 0x4000 + 0x14;
  uint32_t before = uint32_t(b.store.read(addr, 4));
  lane_bytes(window, addr, 4, before);
  lane_bytes(window, addr - 4, 4, 0x12345678);
  uint64_t latency = 0;
  uint64_t old = far_atomic(b, 1, addr, 3, kAtopCompare, 1, window, lane_strobe(addr - 4, 8), &bresp, &latency);
  expect(old == before, "AtomicCompare returns the old value");
  expect(b.far.completed == 1 && b.far.latency_sum == latency && b.far.outstanding_sum == latency,
         "a transaction's latency runs from its AW handshake to its last response");
  expect(b.store.read(addr, 4) == 0x12345678, "AtomicCompare swaps on a match");
  old = far_atomic(b, 1, addr, 3, kAtopCompare, 1, window, lane_strobe(addr - 4, 8), &bresp);
  expect(old == 0x12345678 && b.store.read(addr, 4) == 0x12345678, "AtomicCompare keeps the value on a mismatch");

  // CLR of the inverted operand is AND
  std::memset(window, 0, sizeof window);
  lane_bytes(window, addr, 4, ~0x0000FF00ull);
  far_atomic(b, 2, addr, 2, kAtopLoad | kAtopClr, 0, window, lane_strobe(addr, 4), &bresp);
  expect(b.store.read(addr, 4) == 0x5600, "CLR of ~x clears all but x");

  // signed INC through AWUSER: -1 is below a limit of 5
  b.store.write(addr, 4, 0xFFFFFFFF);
  lane_bytes(window, addr, 4, 5);
  far_atomic(b, 2, addr, 2, kAtopStore | kAtopAdd, (1 << 4) | (kUserInc << 2), window, lane_strobe(addr, 4), &bresp);
  expect(b.store.read(addr, 4) == 0, "signed INC from -1");
  b.store.write(addr, 4, 0xFFFFFFFF);
  far_atomic(b, 2, addr, 2, kAtopStore | kAtopAdd, kUserInc << 2, window, lane_strobe(addr, 4), &bresp);
  expect(b.store.read(addr, 4) == 0, "unsigned INC above the limit wraps to 0");

  // F32 ADD through AWUSER, 64-bit SMIN
  b.store.write(addr, 4, 0x3F800000);
  lane_bytes(window, addr, 4, 0x3F800000);
  old = far_atomic(b, 3, addr, 2, kAtopLoad | kAtopAdd, kUserFadd << 2, window, lane_strobe(addr, 4), &bresp);
  expect(old == 0x3F800000 && b.store.read(addr, 4) == 0x40000000, "F32 ADD");
  uint64_t wide = 0x4008;
  b.store.write(wide, 8, 5);
  std::memset(window, 0, sizeof window);
  lane_bytes(window, wide, 8, ~0ull);
  far_atomic(b, 4, wide, 3, kAtopLoad | kAtopSmin, 0, window, lane_strobe(wide, 8), &bresp);
  expect(b.store.read(wide, 8) == ~0ull, "64-bit SMIN takes -1");

  // an injected error has no effect
  b.far.force_error(addr, kRespSlvErr);
  b.store.write(addr, 4, 7);
  lane_bytes(window, addr, 4, 1);
  far_atomic(b, 5, addr, 2, kAtopStore | kAtopAdd, 0, window, lane_strobe(addr, 4), &bresp);
  expect(bresp == kRespSlvErr && b.store.read(addr, 4) == 7, "SLVERR without effect");
  expect(b.far.log.size() == 8, "every transaction performed once");

  // B and R apart, AWREADY held for a set number of cycles
  b.far.config.aw_wait = 2;
  b.far.config.b_delay_min = b.far.config.b_delay_max = 0;
  b.far.config.r_delay_min = b.far.config.r_delay_max = 3;
  b.far.force_responses(addr, kRespOkay, kRespSlvErr);
  b.tick();  // AWREADY of this cycle was drawn before the change
  far_atomic(b, 6, addr, 2, kAtopLoad | kAtopAdd, 0, window, lane_strobe(addr, 4), &bresp);
  const FarCycles& port = b.far.port_log.back();
  expect(bresp == kRespOkay && port.bresp == kRespOkay && port.rresp == kRespSlvErr && b.store.read(addr, 4) == 7,
         "an R with SLVERR beside an OKAY B, without effect");
  expect(port.aw == port.aw_valid + 2, "AWREADY low in exactly the first aw_wait cycles of the AW");
  expect(port.r == port.b + 3 && port.first_error() == port.r, "the first error response is the R, three cycles after the B");
  expect(b.far.port_log.size() == 9 && b.far.port_log.front().aw != kNever, "every AW in the port log");
  std::printf("far memory: %zu transactions checked\n", b.far.log.size());
}

// SLICE MODEL
// Sends one request on the slice port and waits for its answer; returns the answer cycle.
uint64_t slice_request(Bench& b, int op, uint64_t addr, uint64_t mask, uint8_t fill, int id, int tag, AmoResponse* out,
                       bool wait = true) {
  FakeTop& t = b.top;
  t.o_dn_req_valid = 1;
  t.o_dn_req_op = uint8_t(op);
  t.o_dn_req_addr = addr;
  t.o_dn_req_mask = mask;
  t.o_dn_req_id = uint8_t(id);
  t.o_dn_req_tag = uint8_t(tag);
  uint8_t data[64];
  std::memset(data, fill, 64);
  bus_set(t.o_dn_req_data, data, 64);
  t.o_dn_req_scope = 0;
  for (int n = 0; n < 100; ++n) {
    bool taken = t.i_dn_req_ready;
    b.tick();
    if (taken) break;
  }
  t.o_dn_req_valid = 0;
  if (!wait) return 0;
  for (int n = 0; n < 2000; ++n) {
    if (t.i_dn_rsp_valid && t.i_dn_rsp_id == id && t.i_dn_rsp_tag == tag) {
      if (out) {
        out->error = t.i_dn_rsp_error;
        bus_bytes(t.i_dn_rsp_data, out->data, 64);
      }
      b.tick();
      return b.cycle;
    }
    b.tick();
  }
  expect(false, "slice answer within 2000 cycles");
  return 0;
}

void slice_checks() {
  Bench b;
  int policy = 0;
  b.slice.policy_of = [&](uint64_t) { return policy; };
  AmoResponse rsp;

  // a write-back write stays in the slice; the drop writes it back before it is answered
  uint64_t chunk = 0x8000;
  slice_request(b, kReqWrite, chunk, 0xF, 0xAB, 4, 1, nullptr);
  expect(b.store.peek(chunk) != 0xAB || b.store.peek(chunk + 1) != 0xAB, "a write-back write does not reach memory");
  slice_request(b, kReqRead, chunk, ~0ull, 0, 5, 2, &rsp);
  expect(rsp.data[0] == 0xAB && rsp.data[3] == 0xAB, "a read after an answered write sees it");
  slice_request(b, kReqDrop, chunk, ~0ull, 0, 63, 0x40, nullptr);
  expect(b.store.peek(chunk) == 0xAB && b.store.peek(chunk + 3) == 0xAB, "the drop is answered once memory holds the dirty bytes");

  // a release waits for its requester's write-through writes to reach memory
  policy = 1;
  slice_request(b, kReqWrite, chunk + 64, 0xFF, 0xCD, 6, 3, nullptr);
  slice_request(b, kReqRelease, 0, 0, 0, 6, 4, nullptr);
  expect(b.store.peek(chunk + 64) == 0xCD, "the release is answered once its writes are in memory");

  // same group and line in acceptance order: a write then a read of group 1
  b.slice.config.latency_min = 2;
  b.slice.config.latency_max = 60;
  for (int round = 0; round < 20; ++round) {
    uint8_t value = uint8_t(0x10 + round);
    slice_request(b, kReqWrite, chunk + 128, 0x1, value, 4, 10, nullptr, false);
    slice_request(b, kReqRead, chunk + 128, 0x1, 0, 5, 11, &rsp);
    expect(rsp.data[0] == value, "a read after a write of its group and line sees it");
    for (int n = 0; n < 200; ++n) b.tick();
  }

  // the unit's first fetch of an error line fails and the next succeeds; passed reads are not fetches
  uint64_t failing = chunk + 256;
  b.slice.config.error_lines.insert(failing >> 7);
  b.slice.config.fetch_errors = 1;
  rsp = AmoResponse();
  slice_request(b, kReqRead, failing, ~0ull, 0, 7, 30, &rsp);
  expect(!rsp.error, "a passed read does not take a fetch error");
  rsp = AmoResponse();
  slice_request(b, kReqRead, failing, ~0ull, 0, 63, 0x01, &rsp);
  expect(rsp.error, "the first fetch of an error line fails");
  rsp = AmoResponse();
  slice_request(b, kReqRead, failing, ~0ull, 0, 63, 0x01, &rsp);
  expect(!rsp.error, "the next fetch of the line succeeds");

  // the slice refuses a fourth release of one id
  int errors = Log::get().errors();
  Log::get().set_max_printed(0);
  b.slice.hold(true);
  for (int k = 0; k < 4; ++k) slice_request(b, kReqRelease, 0, 0, 0, 9, 20 + k, nullptr, false);
  expect(Log::get().errors() == errors + 1, "a fourth release of one id is flagged");
  Log::get().set_max_printed(40);
  std::printf("slice model: %" PRIu64 " requests checked\n", b.slice.accepted);
}

}  // namespace

int main() {
  setvbuf(stdout, nullptr, _IOLBF, 0);
  far_checks();
  slice_checks();
  std::printf("%s port model self-test (%d failures)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}

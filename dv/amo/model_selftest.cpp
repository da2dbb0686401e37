#include <cinttypes>
#include <cstdio>
#include <functional>
#include <map>
#include <vector>

#include "amo_board.h"
#include "common.h"

namespace {

int failures = 0;

void expect(bool condition, const char* what) {
  if (!condition) {
    ++failures;
    std::printf("FAIL %s\n", what);
  }
}

void expect_f32(uint32_t a, uint32_t b, uint32_t want, const char* what) {
  uint32_t got = f32_add(a, b);
  uint32_t host = f32_add_host(a, b);
  if (got != want || host != want) {
    ++failures;
    std::printf("FAIL f32 %s: %08x + %08x gives %08x (host %08x), expected %08x\n", what, a, b, got, host, want);
  }
}

// F32 EDGE CASES
void f32_directed() {
  expect_f32(0x3F800000, 0x3F800000, 0x40000000, "1 + 1");
  expect_f32(0x3F800000, 0xBF800000, 0x00000000, "1 - 1 is +0");
  expect_f32(0x80000000, 0x80000000, 0x80000000, "-0 + -0");
  expect_f32(0x80000000, 0x00000000, 0x00000000, "-0 + +0");
  expect_f32(0x00000000, 0x80000000, 0x00000000, "+0 + -0");
  expect_f32(0x00000001, 0x00000000, 0x00000000, "subnormal input flushed");
  expect_f32(0x80400000, 0x80000000, 0x80000000, "negative subnormals flushed to -0");
  expect_f32(0x80400000, 0x00400000, 0x00000000, "two flushed subnormals of unlike sign");
  expect_f32(0x00800000, 0x00400000, 0x00800000, "normal plus flushed subnormal");
  expect_f32(0x00C00000, 0x80800000, 0x00000000, "subnormal result flushed to +0");
  expect_f32(0x80C00000, 0x00800000, 0x80000000, "subnormal result flushed to -0");
  expect_f32(0x7F800000, 0xFF800000, kF32CanonicalNan, "inf - inf");
  expect_f32(0x7F800000, 0x3F800000, 0x7F800000, "inf + 1");
  expect_f32(0xFF800000, 0xFF800000, 0xFF800000, "-inf + -inf");
  expect_f32(0x7F800001, 0x3F800000, kF32CanonicalNan, "signalling NaN input");
  expect_f32(0xFFC12345, 0x3F800000, kF32CanonicalNan, "negative quiet NaN input");
  expect_f32(0x3F800000, 0x7FFFFFFF, kF32CanonicalNan, "NaN second input");
  expect_f32(0x7F7FFFFF, 0x7F7FFFFF, 0x7F800000, "overflow to inf");
  expect_f32(0xFF7FFFFF, 0xFF7FFFFF, 0xFF800000, "overflow to -inf");
  expect_f32(0x7F7FFFFF, 0x73000000, 0x7F800000, "round up into overflow");
  expect_f32(0x7F7FFFFF, 0x72FFFFFF, 0x7F7FFFFF, "just below overflow");
  expect_f32(0x3F800000, 0x33800000, 0x3F800000, "1 + 2^-24 ties to even (down)");
  expect_f32(0x3F800001, 0x33800000, 0x3F800002, "odd + half ulp ties to even (up)");
  expect_f32(0x3F800000, 0x33800001, 0x3F800001, "just above half ulp rounds up");
  expect_f32(0x3F800000, 0xB3800000, 0x3F7FFFFF, "1 - 2^-24 exact");
  expect_f32(0x3F800000, 0xB3000000, 0x3F800000, "1 - 2^-25 ties to even");
  expect_f32(0x3F800000, 0x00800000, 0x3F800000, "huge exponent gap");
  expect_f32(0x3F800000, 0x80800000, 0x3F800000, "huge exponent gap, negative small");
  expect_f32(0x4B7FFFFF, 0x3F800000, 0x4B800000, "carry into the next binade");
  expect_f32(0x40490FDB, 0xC0490FDA, 0x34800000, "near cancellation, one ulp of 2^1");
}

// Random operands, biased towards close exponents, special values and the flush boundary.
void f32_random(uint64_t count) {
  Rng rng(12345);
  uint64_t mismatches = 0;
  for (uint64_t n = 0; n < count; ++n) {
    uint32_t a = uint32_t(rng.next()), b = uint32_t(rng.next());
    switch (rng.range(0, 5)) {
      case 0: b = (b & 0x807FFFFF) | (a & 0x7F800000); break;
      case 1: b = (a ^ 0x80000000) + uint32_t(rng.range(-3, 3)); break;
      case 2: a = (a & 0x807FFFFF) | (uint32_t(rng.range(0, 3)) << 23); break;
      case 3: b = (b & 0x807FFFFF) | (uint32_t(rng.range(252, 255)) << 23); break;
      default: break;
    }
    uint32_t got = f32_add(a, b), host = f32_add_host(a, b);
    if (got != host && ++mismatches <= 8) std::printf("FAIL f32 random: %08x + %08x gives %08x, host %08x\n", a, b, got, host);
    if (f32_add(b, a) != got && ++mismatches <= 8) std::printf("FAIL f32 not commutative: %08x %08x\n", a, b);
  }
  if (mismatches) ++failures;
  std::printf("f32 random: %" PRIu64 " pairs, %" PRIu64 " mismatches\n", count, mismatches);
}

// INTEGER LANES
void integer_directed() {
  expect(amo_apply(kAmoAdd, kTypeU32, 0xFFFFFFFF, 2, 0) == 1, "U32 ADD wraps");
  expect(amo_apply(kAmoAdd, kTypeU64, ~0ull, 2, 0) == 1, "U64 ADD wraps");
  expect(amo_apply(kAmoMin, kTypeU32, 0xFFFFFFFF, 1, 0) == 1, "U32 MIN unsigned");
  expect(amo_apply(kAmoMin, kTypeS32, 0xFFFFFFFF, 1, 0) == 0xFFFFFFFF, "S32 MIN signed");
  expect(amo_apply(kAmoMax, kTypeS32, 0x80000000, 0x7FFFFFFF, 0) == 0x7FFFFFFF, "S32 MAX signed");
  expect(amo_apply(kAmoMax, kTypeU32, 0x80000000, 0x7FFFFFFF, 0) == 0x80000000, "U32 MAX unsigned");
  expect(amo_apply(kAmoMin, kTypeS64, 1, ~0ull, 0) == ~0ull, "S64 MIN signed");
  expect(amo_apply(kAmoMax, kTypeU64, 1, ~0ull, 0) == ~0ull, "U64 MAX unsigned");
  expect(amo_apply(kAmoAnd, kTypeU32, 0xF0F0, 0xFF00, 0) == 0xF000, "AND");
  expect(amo_apply(kAmoOr, kTypeU32, 0xF0F0, 0xFF00, 0) == 0xFFF0, "OR");
  expect(amo_apply(kAmoXor, kTypeU32, 0xF0F0, 0xFF00, 0) == 0x0FF0, "XOR");
  expect(amo_apply(kAmoInc, kTypeU32, 4, 5, 0) == 5, "INC below limit");
  expect(amo_apply(kAmoInc, kTypeU32, 5, 5, 0) == 0, "INC at limit");
  expect(amo_apply(kAmoInc, kTypeU32, 9, 5, 0) == 0, "INC above limit");
  expect(amo_apply(kAmoInc, kTypeS32, 0xFFFFFFFF, 5, 0) == 0, "S32 INC from -1 counts up");
  expect(amo_apply(kAmoInc, kTypeU32, 0xFFFFFFFF, 5, 0) == 0, "U32 INC above limit");
  expect(amo_apply(kAmoInc, kTypeS32, 0xFFFFFFFE, 5, 0) == 0xFFFFFFFF, "S32 INC -2 to -1");
  expect(amo_apply(kAmoDec, kTypeU32, 0, 7, 0) == 7, "DEC at zero");
  expect(amo_apply(kAmoDec, kTypeU32, 8, 7, 0) == 7, "DEC above limit");
  expect(amo_apply(kAmoDec, kTypeU32, 7, 7, 0) == 6, "DEC at limit");
  expect(amo_apply(kAmoDec, kTypeS32, 0xFFFFFFFF, 7, 0) == 0xFFFFFFFE, "S32 DEC of -1 is below the limit");
  expect(amo_apply(kAmoDec, kTypeU32, 0xFFFFFFFF, 7, 0) == 7, "U32 DEC of max is above the limit");
  expect(amo_apply(kAmoInc, kTypeU64, 0xFFFFFFFF, ~0ull, 0) == 0x100000000ull, "U64 INC carries past 32 bits");
  expect(amo_apply(kAmoExch, kTypeU64, 1, 0x123456789ull, 0) == 0x123456789ull, "EXCH");
  expect(amo_apply(kAmoCas, kTypeU32, 3, 9, 3) == 9, "CAS success");
  expect(amo_apply(kAmoCas, kTypeU32, 3, 9, 4) == 3, "CAS failure");
  expect(amo_apply(kAmoCas, kTypeU64, 0x100000003ull, 9, 3) == 0x100000003ull, "CAS compares all 64 bits");
  expect(amo_apply(kAmoAdd, kTypeF32, 0x3F800000, 0x3F800000, 0) == 0x40000000, "F32 through amo_apply");
}

// LANES AND REQUEST CHECKS
void request_checks() {
  expect(lanes_whole(0xF, kTypeU32), "one 32-bit lane");
  expect(!lanes_whole(0x7, kTypeU32), "part of a 32-bit lane");
  expect(!lanes_whole(0xF0, kTypeU64), "half of a 64-bit lane");
  expect(lanes_whole(0xFF00, kTypeS64), "second 64-bit lane");
  expect(!lanes_whole(0, kTypeU32), "empty mask");
  expect(lanes_whole(~0ull, kTypeF32), "all 16 lanes");
  expect(amo_legal(kAmoAdd, kTypeF32, true), "F32 ADD reduce");
  expect(!amo_legal(kAmoMax, kTypeF32, false), "F32 MAX refused");
  expect(!amo_legal(kAmoCas, kTypeU32, true), "REDUCE CAS refused");
  expect(!amo_legal(kAmoExch, kTypeU64, true), "REDUCE EXCH refused");
  expect(amo_legal(kAmoCas, kTypeS64, false), "ATOMIC CAS");
  expect(!amo_legal(10, kTypeU32, false), "operation 10 reserved");
  expect(!amo_legal(kAmoAdd, 5, false), "type 5 reserved");

  AmoRequest req;
  req.op = kReqAtomic;
  req.mask = 0xF;
  req.id = 3;
  expect(malformed_reason(req, 63) == nullptr, "well-formed atomic");
  req.id = 63;
  expect(malformed_reason(req, 63) != nullptr, "own id refused");
  req.id = 3;
  req.scope = 3;
  expect(malformed_reason(req, 63) != nullptr, "reserved scope refused");
  req.scope = 1;
  req.mask = 0x1F;
  expect(malformed_reason(req, 63) != nullptr, "partial lane refused");
  req.mask = 0xF;
  req.op = kReqUnknown;
  expect(malformed_reason(req, 63) != nullptr, "op 7 refused");
  req.op = kReqDrop;
  expect(malformed_reason(req, 63) == nullptr, "DROP passes");
}

// SCOREBOARD
AmoRequest atomic(int id, int tag, int op, int amo_op, uint64_t operand, uint64_t compare = 0) {
  AmoRequest req;
  req.op = op;
  req.amo_op = amo_op;
  req.amo_type = kTypeU32;
  req.addr = 0x1000;
  req.id = id;
  req.tag = tag;
  req.select_lane(0);
  req.set_operand(0, operand);
  req.set_compare(0, compare);
  return req;
}

AmoResponse answer(const AmoRequest& req, uint64_t old, bool error = false) {
  AmoResponse rsp;
  rsp.op = expected_rsp_op(req.op);
  rsp.id = req.id;
  rsp.tag = req.tag;
  rsp.error = error;
  if (req.op == kReqAtomic && !error) std::memcpy(rsp.data, &old, 4);
  return rsp;
}

// Runs a scenario on a fresh scoreboard and reports whether it raised an error.
bool board_flags(const std::function<void(AmoBoard&)>& scenario) {
  int before = Log::get().errors();
  AmoBoard board;
  board.initial_byte = [](uint64_t addr) { return uint8_t(addr == 0x1000 ? 10 : 0); };
  scenario(board);
  return Log::get().errors() != before;
}

void board_checks() {
  Log::get().set_max_printed(0);
  // concurrent ADDs returning either order
  expect(!board_flags([](AmoBoard& b) {
    auto x = atomic(1, 1, kReqAtomic, kAmoAdd, 1), y = atomic(2, 1, kReqAtomic, kAmoAdd, 5);
    b.on_accept(x, 1);
    b.on_accept(y, 2);
    b.on_response(answer(y, 10), 5);
    b.on_response(answer(x, 15), 6);
    b.check_final(0x1000, 4, 16);
  }), "two ADDs in the second order");
  expect(board_flags([](AmoBoard& b) {
    auto x = atomic(1, 1, kReqAtomic, kAmoAdd, 1), y = atomic(2, 1, kReqAtomic, kAmoAdd, 5);
    b.on_accept(x, 1);
    b.on_accept(y, 2);
    b.on_response(answer(y, 10), 5);
    b.on_response(answer(x, 10), 6);
  }), "two ADDs returning the same old value");
  // with acceptance order, only the order of acceptance is allowed
  expect(board_flags([](AmoBoard& b) {
    b.acceptance_order = true;
    auto x = atomic(1, 1, kReqAtomic, kAmoAdd, 1), y = atomic(2, 1, kReqAtomic, kAmoAdd, 5);
    b.on_accept(x, 1);
    b.on_accept(y, 2);
    b.on_response(answer(y, 10), 5);
    b.on_response(answer(x, 15), 6);
  }), "acceptance order: the second atomic performed first");
  expect(!board_flags([](AmoBoard& b) {
    b.acceptance_order = true;
    auto x = atomic(1, 1, kReqAtomic, kAmoAdd, 1), y = atomic(2, 1, kReqAtomic, kAmoAdd, 5);
    b.on_accept(x, 1);
    b.on_accept(y, 2);
    b.on_response(answer(y, 11), 5);
    b.on_response(answer(x, 10), 6);
  }), "acceptance order kept, answers in either order");
  // an atomic answered before another was accepted comes first
  expect(board_flags([](AmoBoard& b) {
    auto x = atomic(1, 1, kReqAtomic, kAmoAdd, 1), y = atomic(2, 1, kReqAtomic, kAmoAdd, 5);
    b.on_accept(x, 1);
    b.on_response(answer(x, 10), 3);
    b.on_accept(y, 4);
    b.on_response(answer(y, 10), 6);
  }), "an old value that ignores an answered atomic");
  // a reduction seen by a later atomic, or not yet
  expect(!board_flags([](AmoBoard& b) {
    auto r = atomic(1, 1, kReqReduce, kAmoAdd, 3), x = atomic(2, 1, kReqAtomic, kAmoExch, 100);
    b.on_accept(r, 1);
    b.on_accept(x, 2);
    b.on_response(answer(x, 10), 4);
    b.on_response(answer(r, 0), 5);
    b.check_final(0x1000, 4, 103);
  }), "a reduction after an exchange");
  expect(board_flags([](AmoBoard& b) {
    auto r = atomic(1, 1, kReqReduce, kAmoAdd, 3), x = atomic(2, 1, kReqAtomic, kAmoExch, 100);
    b.on_accept(r, 1);
    b.on_accept(x, 2);
    b.on_response(answer(x, 13), 4);
    b.on_response(answer(r, 0), 5);
    b.check_final(0x1000, 4, 103);
  }), "a final value that applies the reduction twice");
  // CAS failure and success
  expect(!board_flags([](AmoBoard& b) {
    auto c = atomic(1, 1, kReqAtomic, kAmoCas, 50, 11), a = atomic(2, 1, kReqAtomic, kAmoAdd, 1);
    b.on_accept(c, 1);
    b.on_accept(a, 1);
    b.on_response(answer(a, 10), 3);
    b.on_response(answer(c, 11), 4);
    b.check_final(0x1000, 4, 50);
  }), "CAS succeeding after an ADD");
  expect(board_flags([](AmoBoard& b) {
    auto c = atomic(1, 1, kReqAtomic, kAmoCas, 50, 11);
    b.on_accept(c, 1);
    b.on_response(answer(c, 10), 4);
    b.check_final(0x1000, 4, 50);
  }), "a failed CAS that wrote");
  // errors: no effect, every request answered once
  expect(!board_flags([](AmoBoard& b) {
    b.all_errors_allowed = true;
    auto x = atomic(1, 1, kReqAtomic, kAmoAdd, 7);
    b.on_accept(x, 1);
    b.on_response(answer(x, 0, true), 3);
    b.check_final(0x1000, 4, 10);
  }), "a failed atomic without effect");
  expect(board_flags([](AmoBoard& b) {
    auto x = atomic(1, 1, kReqAtomic, kAmoAdd, 7);
    b.on_accept(x, 1);
    b.on_response(answer(x, 0, true), 3);
  }), "an error nothing allows");
  expect(board_flags([](AmoBoard& b) {
    auto x = atomic(63, 1, kReqAtomic, kAmoAdd, 7);
    b.on_accept(x, 1);
    b.on_response(answer(x, 10), 3);
  }), "the unit's own id answered without error");
  expect(board_flags([](AmoBoard& b) {
    auto x = atomic(1, 1, kReqAtomic, kAmoAdd, 7);
    b.on_accept(x, 1);
    b.on_response(answer(x, 10), 3);
    b.on_response(answer(x, 10), 4);
  }), "a second answer");
  expect(board_flags([](AmoBoard& b) {
    auto x = atomic(1, 1, kReqAtomic, kAmoAdd, 7);
    b.on_accept(x, 1);
    b.end_of_test_checks();
  }), "a request never answered");
  expect(board_flags([](AmoBoard& b) {
    auto x = atomic(1, 1, kReqAtomic, kAmoAdd, 7);
    b.on_accept(x, 1);
    auto rsp = answer(x, 10);
    rsp.data[9] = 1;
    b.on_response(rsp, 3);
  }), "data outside the mask");
  // remote agent adds in between
  expect(!board_flags([](AmoBoard& b) {
    auto x = atomic(1, 1, kReqAtomic, kAmoAdd, 1);
    b.on_accept(x, 1);
    b.on_remote(0x1000, kAmoAdd, kTypeU32, 100, 2);
    b.on_response(answer(x, 110), 3);
    b.check_final(0x1000, 4, 111);
  }), "a remote add before the atomic");
  expect(!board_flags([](AmoBoard& b) {
    auto x = atomic(1, 1, kReqAtomic, kAmoAdd, 1);
    b.on_accept(x, 1);
    b.on_remote(0x1000, kAmoAdd, kTypeU32, 6, 2);
    b.on_response(answer(x, 10), 3);
    b.check_final(0x1000, 4, 17);
  }), "a remote add after the atomic was performed");
  // a plain read sees an answered reduction
  expect(board_flags([](AmoBoard& b) {
    auto r = atomic(1, 1, kReqReduce, kAmoAdd, 3);
    b.on_accept(r, 1);
    b.on_response(answer(r, 0), 2);
    AmoRequest read;
    read.op = kReqRead;
    read.addr = 0x1000;
    read.mask = 0xF;
    read.id = 4;
    b.on_accept(read, 3);
    AmoResponse rsp;
    rsp.id = 4;
    rsp.data[0] = 10;
    b.on_response(rsp, 5);
  }), "a plain read that misses an answered reduction");
  // a failed atomic may or may not have had its effect
  for (uint64_t final_value : {10, 11}) {
    expect(!board_flags([final_value](AmoBoard& b) {
      b.all_errors_allowed = true;
      auto x = atomic(1, 1, kReqAtomic, kAmoAdd, 1);
      b.on_accept(x, 1);
      b.on_response(answer(x, 0, true), 2);
      b.check_final(0x1000, 4, final_value);
    }), "a failed atomic with or without effect");
  }
  expect(board_flags([](AmoBoard& b) {
    b.all_errors_allowed = true;
    auto x = atomic(1, 1, kReqAtomic, kAmoAdd, 1);
    b.on_accept(x, 1);
    b.on_response(answer(x, 0, true), 2);
    b.check_final(0x1000, 4, 12);
  }), "a failed atomic applied twice");
  expect(board_flags([](AmoBoard& b) {
    auto x = atomic(1, 1, kReqAtomic, kAmoAdd, 1);
    b.on_accept(x, 1);
    b.on_reset(2);
    b.on_response(answer(x, 10), 3);
  }), "an answer after reset to a request lost in it");
  Log::get().set_max_printed(40);
}

// Hot atomics answered in a random order that the scoreboard must untangle. The unit's order is
// the acceptance order here, and `wrong` shifts one old value to check that the run can fail.
bool board_hot(const char* name, int reduce_percent, int in_flight, int count, bool wrong) {
  Rng rng(7);
  int before = Log::get().errors();
  AmoBoard board;
  board.initial_byte = [](uint64_t) { return uint8_t(0); };
  uint32_t value = 0;
  std::vector<std::pair<AmoRequest, uint32_t>> flight;
  uint64_t cycle = 0, serial = 0;
  auto respond = [&](size_t pick) {
    uint32_t old = flight[pick].second;
    if (wrong && serial == uint64_t(count / 2)) old += 2;
    board.on_response(answer(flight[pick].first, old), ++cycle);
    flight.erase(flight.begin() + long(pick));
  };
  for (int n = 0; n < count; ++n) {
    bool reduce = rng.range(0, 99) < reduce_percent;
    auto req = atomic(int(serial % 60), int(serial / 60 % 256), reduce ? kReqReduce : kReqAtomic, kAmoAdd, 1);
    ++serial;
    board.on_accept(req, ++cycle);
    flight.push_back({req, value});
    value += 1;
    while (int(flight.size()) > in_flight || (!flight.empty() && rng.chance(0.3))) respond(rng.next() % flight.size());
  }
  while (!flight.empty()) respond(0);
  board.check_final(0x1000, 4, value);
  bool flagged = Log::get().errors() != before;
  std::printf("scoreboard %s: %" PRIu64 " lanes, %d in flight, peak %zu states, %s\n", name, board.lanes_checked,
              in_flight, board.peak_states, flagged ? "flagged" : "clean");
  return flagged;
}

}  // namespace

int main() {
  setvbuf(stdout, nullptr, _IOLBF, 0);
  f32_directed();
  f32_random(4000000);
  integer_directed();
  request_checks();
  board_checks();
  expect(!board_hot("hot ADD with return", 0, 64, 20000, false), "hot ADD with return");
  expect(!board_hot("hot REDUCE ADD", 100, 64, 20000, false), "hot REDUCE ADD");
  expect(!board_hot("mixed ADD and REDUCE", 50, 4, 5000, false), "mixed ADD and REDUCE, 4 in flight");
  Log::get().set_max_printed(0);
  expect(board_hot("hot ADD with a wrong old value", 0, 64, 5000, true), "a wrong old value is flagged");
  Log::get().set_max_printed(40);
  std::printf("%s model self-test (%d failures)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}

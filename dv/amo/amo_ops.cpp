#include "amo_ops.h"

#include <cstring>

const char* amo_op_name(int op) {
  static const char* names[] = {"ADD", "MIN", "MAX", "AND", "OR", "XOR", "INC", "DEC", "EXCH", "CAS"};
  return (op >= 0 && op < kAmoOps) ? names[op] : "BADOP";
}

const char* amo_type_name(int type) {
  static const char* names[] = {"U32", "S32", "U64", "S64", "F32"};
  return (type >= 0 && type < kAmoTypes) ? names[type] : "BADTYPE";
}

const char* req_op_name(int op) {
  static const char* names[] = {"READ", "WRITE", "ACQUIRE", "RELEASE", "DROP", "ATOMIC", "REDUCE", "UNKNOWN"};
  return (op >= 0 && op < 8) ? names[op] : "?";
}

// F32 ADD
namespace {

constexpr int kGuardBits = 30;
constexpr uint64_t kHidden = 1ull << (23 + kGuardBits);

bool f32_is_nan(uint32_t x) { return ((x >> 23) & 0xFF) == 0xFF && (x & 0x7FFFFF) != 0; }

}  // namespace

uint32_t f32_add(uint32_t a, uint32_t b) {
  if (f32_is_nan(a) || f32_is_nan(b)) return kF32CanonicalNan;
  uint32_t sign_a = a >> 31, sign_b = b >> 31;
  int exp_a = int((a >> 23) & 0xFF), exp_b = int((b >> 23) & 0xFF);

  // infinities
  if (exp_a == 0xFF && exp_b == 0xFF) return sign_a == sign_b ? a : kF32CanonicalNan;
  if (exp_a == 0xFF) return a;
  if (exp_b == 0xFF) return b;

  // subnormal inputs count as zeros of their sign
  bool zero_a = exp_a == 0, zero_b = exp_b == 0;
  if (zero_a && zero_b) return (sign_a && sign_b) ? 0x80000000u : 0u;
  if (zero_a) return b;
  if (zero_b) return a;

  // larger magnitude first
  uint32_t mag_a = a & 0x7FFFFFFF, mag_b = b & 0x7FFFFFFF;
  if (mag_b > mag_a) {
    std::swap(a, b);
    std::swap(sign_a, sign_b);
    std::swap(exp_a, exp_b);
  }
  uint64_t big = (uint64_t((a & 0x7FFFFF) | 0x800000)) << kGuardBits;
  uint64_t small = (uint64_t((b & 0x7FFFFF) | 0x800000)) << kGuardBits;
  int shift = exp_a - exp_b;
  if (shift >= 63) {
    small = 1;
  } else if (shift > 0) {
    bool sticky = (small & ((1ull << shift) - 1)) != 0;
    small = (small >> shift) | (sticky ? 1 : 0);
  }

  uint64_t sum = sign_a == sign_b ? big + small : big - small;
  if (sum == 0) return 0u;
  int exponent = exp_a;

  // normalize
  if (sum >= (kHidden << 1)) {
    sum = (sum >> 1) | (sum & 1);
    ++exponent;
  }
  while (sum < kHidden) {
    sum <<= 1;
    --exponent;
  }

  // A subnormal sum of two normal numbers is exact, so it is flushed before rounding.
  if (exponent <= 0) return sign_a << 31;

  // round to nearest even
  uint64_t mantissa = sum >> kGuardBits;
  uint64_t rest = sum & ((1ull << kGuardBits) - 1);
  uint64_t half = 1ull << (kGuardBits - 1);
  if (rest > half || (rest == half && (mantissa & 1))) ++mantissa;
  if (mantissa == (1ull << 24)) {
    mantissa >>= 1;
    ++exponent;
  }
  if (exponent >= 0xFF) return (sign_a << 31) | 0x7F800000u;
  return (sign_a << 31) | (uint32_t(exponent) << 23) | uint32_t(mantissa & 0x7FFFFF);
}

// Rounding the exact double sum of two floats to float again is correct, because double has more
// than twice the precision of float.
uint32_t f32_add_host(uint32_t a, uint32_t b) {
  auto flush = [](uint32_t x) { return ((x >> 23) & 0xFF) == 0 ? (x & 0x80000000u) : x; };
  a = flush(a);
  b = flush(b);
  if (f32_is_nan(a) || f32_is_nan(b)) return kF32CanonicalNan;
  float fa, fb;
  std::memcpy(&fa, &a, 4);
  std::memcpy(&fb, &b, 4);
  volatile double sum = double(fa) + double(fb);
  volatile float rounded = float(sum);
  uint32_t r;
  float value = rounded;
  std::memcpy(&r, &value, 4);
  if (f32_is_nan(r)) return kF32CanonicalNan;
  return flush(r);
}

// INTEGER LANES
namespace {

int64_t as_signed(uint64_t value, int type) {
  return type_bytes(type) == 4 ? int64_t(int32_t(uint32_t(value))) : int64_t(value);
}

// true when x < y in the type's ordering
bool less(uint64_t x, uint64_t y, int type) {
  return type_signed(type) ? as_signed(x, type) < as_signed(y, type) : x < y;
}

}  // namespace

uint64_t amo_apply(int op, int type, uint64_t old, uint64_t operand, uint64_t compare) {
  uint64_t width_mask = type_bytes(type) == 4 ? 0xFFFFFFFFull : ~0ull;
  old &= width_mask;
  operand &= width_mask;
  compare &= width_mask;
  if (type == kTypeF32) return f32_add(uint32_t(old), uint32_t(operand));

  uint64_t result = old;
  switch (op) {
    case kAmoAdd: result = old + operand; break;
    case kAmoMin: result = less(operand, old, type) ? operand : old; break;
    case kAmoMax: result = less(old, operand, type) ? operand : old; break;
    case kAmoAnd: result = old & operand; break;
    case kAmoOr: result = old | operand; break;
    case kAmoXor: result = old ^ operand; break;
    case kAmoInc: result = less(old, operand, type) ? old + 1 : 0; break;
    case kAmoDec: result = (old == 0 || less(operand, old, type)) ? operand : old - 1; break;
    case kAmoExch: result = operand; break;
    case kAmoCas: result = old == compare ? operand : old; break;
    default: break;
  }
  return result & width_mask;
}

bool amo_legal(int op, int type, bool reduce) {
  if (op < 0 || op >= kAmoOps || type < 0 || type >= kAmoTypes) return false;
  if (type == kTypeF32 && op != kAmoAdd) return false;
  if (reduce && (op == kAmoExch || op == kAmoCas)) return false;
  return true;
}

bool lanes_whole(uint64_t mask, int type) {
  if (mask == 0) return false;
  int bytes = type_bytes(type);
  uint64_t lane_ones = bytes == 4 ? 0xFull : 0xFFull;
  for (int lane = 0; lane < 64 / bytes; ++lane) {
    uint64_t part = (mask >> (lane * bytes)) & lane_ones;
    if (part != 0 && part != lane_ones) return false;
  }
  return true;
}

#pragma once

#include <cstdint>
#include <string>

// ENCODINGS
enum AmoReqOp {
  kReqRead = 0,
  kReqWrite = 1,
  kReqAcquire = 2,
  kReqRelease = 3,
  kReqDrop = 4,
  kReqAtomic = 5,
  kReqReduce = 6,
  kReqUnknown = 7
};

enum AmoOp {
  kAmoAdd = 0,
  kAmoMin = 1,
  kAmoMax = 2,
  kAmoAnd = 3,
  kAmoOr = 4,
  kAmoXor = 5,
  kAmoInc = 6,
  kAmoDec = 7,
  kAmoExch = 8,
  kAmoCas = 9,
  kAmoOps = 10
};

enum AmoType { kTypeU32 = 0, kTypeS32 = 1, kTypeU64 = 2, kTypeS64 = 3, kTypeF32 = 4, kAmoTypes = 5 };

enum AmoSem { kSemRelaxed = 0, kSemAcquire = 1, kSemRelease = 2, kSemAcqRel = 3 };

constexpr int kAmoOwnIdDefault = 63;
constexpr uint32_t kF32CanonicalNan = 0x7FC00000u;

const char* amo_op_name(int op);
const char* amo_type_name(int type);
const char* req_op_name(int op);

inline int type_bytes(int type) { return (type == kTypeU64 || type == kTypeS64) ? 8 : 4; }
inline bool type_signed(int type) { return type == kTypeS32 || type == kTypeS64; }

// LANE ARITHMETIC
// Values are held zero-extended in 64 bits, so a 32-bit lane keeps its upper half clear.
uint32_t f32_add(uint32_t a, uint32_t b);
uint32_t f32_add_host(uint32_t a, uint32_t b);  // independent check through double arithmetic
uint64_t amo_apply(int op, int type, uint64_t old, uint64_t operand, uint64_t compare);

// Whether an operation and a type are legal for ATOMIC (reduce = false) or REDUCE.
bool amo_legal(int op, int type, bool reduce);

// Whether a byte mask selects whole, naturally aligned lanes of the type. An empty mask fails.
bool lanes_whole(uint64_t mask, int type);

#pragma once

#include <cstdint>
#include <cstring>

#include "amo_ops.h"
#include "common.h"

constexpr int kAmoChunkBytes = 64;
constexpr int kAmoLineBytes = 128;
constexpr int kAmoRequesters = 64;
constexpr int kAmoGroups = 16;
constexpr int kAmoRegions = 8;

// REQUEST AND RESPONSE RECORDS
struct AmoRequest {
  int op = kReqRead;
  int scope = 0;
  uint64_t addr = 0;  // 64 B chunk address
  uint64_t mask = 0;
  uint8_t data[kAmoChunkBytes] = {};
  uint8_t compare[kAmoChunkBytes] = {};
  int amo_op = kAmoAdd;
  int amo_type = kTypeU32;
  int sem = kSemRelaxed;
  int id = 0;
  int tag = 0;

  uint64_t lane_value(const uint8_t* bytes, int lane) const {
    uint64_t value = 0;
    std::memcpy(&value, bytes + lane * type_bytes(amo_type), size_t(type_bytes(amo_type)));
    return value;
  }
  uint64_t operand(int lane) const { return lane_value(data, lane); }
  uint64_t compare_value(int lane) const { return lane_value(compare, lane); }
  bool lane_selected(int lane) const {
    return ((mask >> (lane * type_bytes(amo_type))) & 1) != 0;
  }
  int lanes() const { return kAmoChunkBytes / type_bytes(amo_type); }
  void set_operand(int lane, uint64_t value) {
    std::memcpy(data + lane * type_bytes(amo_type), &value, size_t(type_bytes(amo_type)));
  }
  void set_compare(int lane, uint64_t value) {
    std::memcpy(compare + lane * type_bytes(amo_type), &value, size_t(type_bytes(amo_type)));
  }
  void select_lane(int lane) {
    int bytes = type_bytes(amo_type);
    mask |= (bytes == 4 ? 0xFull : 0xFFull) << (lane * bytes);
  }
};

struct AmoResponse {
  int op = kRspReadData;
  int id = 0;
  int tag = 0;
  uint8_t data[kAmoChunkBytes] = {};
  bool error = false;
};

// The response op a request is answered with.
inline int expected_rsp_op(int req_op) {
  switch (req_op) {
    case kReqRead:
    case kReqAtomic:
    case kReqUnknown: return kRspReadData;
    case kReqAcquire: return kRspAcquireAck;
    case kReqRelease: return kRspReleaseAck;
    default: return kRspWriteAck;
  }
}

// Request checks of the unit that need no state: malformed atomics, the unit's own id,
// reserved scope and unknown ops. Returns a reason, or nullptr for a well-formed request.
inline const char* malformed_reason(const AmoRequest& req, int own_id) {
  if (req.id == own_id) return "the unit's own id";
  if (req.op == kReqUnknown) return "unknown op";
  if (req.op != kReqAtomic && req.op != kReqReduce) return nullptr;
  if (req.scope == 3) return "reserved scope";
  if (req.amo_type < 0 || req.amo_type >= kAmoTypes) return "reserved type";
  if (req.amo_op < 0 || req.amo_op >= kAmoOps) return "reserved operation";
  if (!amo_legal(req.amo_op, req.amo_type, req.op == kReqReduce)) return "operation not taken by the type";
  if (!lanes_whole(req.mask, req.amo_type)) return "lanes not whole";
  return nullptr;
}

#include "amo_board.h"

#include <algorithm>
#include <cinttypes>
#include <tuple>

#include "common.h"

// WORD ORDER
WordOrder::WordOrder(int bytes, const std::vector<uint64_t>& initial) : bytes_(bytes) {
  for (uint64_t value : initial) {
    State state;
    state.value = value;
    states_.push_back(state);
  }
}

std::string WordOrder::State::key() const {
  std::string text = std::to_string(value);
  for (size_t k = 0; k < applied.size(); ++k) {
    text += '|' + std::to_string(applied[k]);
    for (uint64_t old : olds[k]) text += ',' + std::to_string(old);
  }
  return text;
}

int WordOrder::kind_index(const Kind& kind) {
  auto it = index_.find(kind);
  if (it != index_.end()) return it->second;
  int index = int(kinds_.size());
  kinds_.push_back(kind);
  index_[kind] = index;
  pending_.push_back(0);
  for (auto& state : states_) {
    state.applied.push_back(0);
    state.olds.emplace_back();
  }
  return index;
}

uint64_t WordOrder::apply(const Kind& kind, uint64_t old) const {
  uint64_t width_mask = bytes_ == 4 ? 0xFFFFFFFFull : ~0ull;
  if (kind.op == kStore) {
    uint64_t bits = 0;
    for (int b = 0; b < bytes_; ++b)
      if ((kind.compare >> b) & 1) bits |= 0xFFull << (8 * b);
    return ((old & ~bits) | (kind.operand & bits)) & width_mask;
  }
  return amo_apply(kind.op, kind.type, old, kind.operand, kind.compare);
}

size_t WordOrder::pending() const {
  size_t count = 0;
  for (int n : pending_) count += size_t(n);
  return count;
}

void WordOrder::accept(const Kind& kind) { ++pending_[size_t(kind_index(kind))]; }

bool WordOrder::commute(const Kind& a, const Kind& b) {
  if (!(a < b) && !(b < a)) return true;
  if (a.op == kStore || b.op == kStore) return a.op == b.op && (a.compare & b.compare) == 0;
  if (a.op != b.op || a.type != b.type || a.type == kTypeF32) return false;
  return a.op == kAmoAdd || a.op == kAmoAnd || a.op == kAmoOr || a.op == kAmoXor || a.op == kAmoMin ||
         a.op == kAmoMax;
}

// Every state reachable by applying pending operations that are not yet applied. With `only`,
// just the kinds that do not commute with it are applied, because the others can be moved
// after it without changing any value. Kinds that return their old value are always applied,
// since moving them would change what they return.
std::vector<WordOrder::State> WordOrder::closure(const Kind* only) {
  std::vector<State> all;
  std::set<std::string> seen;
  for (auto& state : states_)
    if (seen.insert(state.key()).second) all.push_back(state);
  for (size_t next = 0; next < all.size(); ++next) {
    for (size_t k = 0; k < kinds_.size(); ++k) {
      if (all[next].applied[k] >= pending_[k]) continue;
      if (only && !kinds_[k].returns && commute(*only, kinds_[k])) continue;
      State grown = all[next];
      uint64_t old = grown.value;
      grown.value = apply(kinds_[k], old);
      ++grown.applied[k];
      if (kinds_[k].returns) grown.olds[k].insert(old);
      if (seen.insert(grown.key()).second) all.push_back(std::move(grown));
      if (all.size() > kMaxStates) {
        overflow = true;
        return all;
      }
    }
  }
  return all;
}

bool WordOrder::commit(std::vector<State> next, std::string& why, const char* event) {
  std::vector<State> unique;
  std::set<std::string> seen;
  for (auto& state : next)
    if (seen.insert(state.key()).second) unique.push_back(std::move(state));
  if (overflow) {
    why = "the search of orders passed its limit of " + std::to_string(kMaxStates) + " states";
    return false;
  }
  if (unique.empty()) {
    failed = true;
    why = std::string("no order of the operations explains the ") + event + "; " + describe();
    return false;
  }
  states_ = std::move(unique);
  peak_states = std::max(peak_states, states_.size());
  for (auto& read : reads_)
    for (auto& state : states_) read.second.insert(state.value);
  return true;
}

std::string WordOrder::describe() const {
  char text[160];
  std::snprintf(text, sizeof text, "%zu states before it (first value 0x%" PRIx64 "), %zu operations pending",
                states_.size(), states_.empty() ? 0 : states_[0].value, pending());
  return text;
}

bool WordOrder::answer_without_effect(const Kind& kind, std::string& why) {
  if (failed || overflow) {
    --pending_[size_t(kind_index(kind))];
    return true;
  }
  size_t k = size_t(kind_index(kind));
  std::vector<State> next;
  for (auto& state : states_)
    if (state.applied[k] < pending_[k]) next.push_back(state);
  --pending_[k];
  return commit(std::move(next), why, "answer without effect");
}

bool WordOrder::answer(const Kind& kind, std::string& why) {
  if (failed || overflow) {
    --pending_[size_t(kind_index(kind))];
    return true;
  }
  size_t k = size_t(kind_index(kind));
  std::vector<State> grown = closure(&kind);
  std::vector<State> next;
  for (auto& state : grown) {
    if (state.applied[k] > 0) {
      State retired = state;
      --retired.applied[k];
      next.push_back(std::move(retired));
    }
    if (state.applied[k] < pending_[k]) {
      State now = state;
      now.value = apply(kind, now.value);
      next.push_back(std::move(now));
    }
  }
  --pending_[k];
  return commit(std::move(next), why, "answer");
}

bool WordOrder::answer_old(const Kind& kind, uint64_t old, std::string& why) {
  if (failed || overflow) {
    --pending_[size_t(kind_index(kind))];
    return true;
  }
  size_t k = size_t(kind_index(kind));
  std::vector<State> grown = closure();
  std::vector<State> next;
  for (auto& state : grown) {
    if (state.applied[k] > 0) {
      auto it = state.olds[k].find(old);
      if (it != state.olds[k].end()) {
        State retired = state;
        --retired.applied[k];
        retired.olds[k].erase(retired.olds[k].find(old));
        next.push_back(std::move(retired));
      }
    }
    if (state.applied[k] < pending_[k] && state.value == old) {
      State now = state;
      now.value = apply(kind, now.value);
      next.push_back(std::move(now));
    }
  }
  --pending_[k];
  char event[64];
  std::snprintf(event, sizeof event, "old value 0x%" PRIx64, old);
  return commit(std::move(next), why, event);
}

bool WordOrder::lose(const Kind& kind, std::string& why) {
  if (failed || overflow) {
    --pending_[size_t(kind_index(kind))];
    return true;
  }
  size_t k = size_t(kind_index(kind));
  std::vector<State> grown = closure();
  std::vector<State> next;
  for (auto& state : grown) {
    if (state.applied[k] > 0) {
      if (kind.returns) {
        for (uint64_t old : std::set<uint64_t>(state.olds[k].begin(), state.olds[k].end())) {
          State retired = state;
          --retired.applied[k];
          retired.olds[k].erase(retired.olds[k].find(old));
          next.push_back(std::move(retired));
        }
      } else {
        State retired = state;
        --retired.applied[k];
        next.push_back(std::move(retired));
      }
    }
    if (state.applied[k] < pending_[k]) next.push_back(state);
  }
  --pending_[k];
  return commit(std::move(next), why, "loss at reset");
}

void WordOrder::open_read(uint64_t serial) {
  auto& seen = reads_[serial];
  if (failed || overflow) return;
  for (auto& state : closure()) seen.insert(state.value);
}

bool WordOrder::readable(uint64_t serial, uint64_t value, uint64_t byte_mask, std::string& why) {
  auto& seen = reads_[serial];
  if (failed || overflow) {
    reads_.erase(serial);
    return true;
  }
  uint64_t bits = 0;
  for (int b = 0; b < bytes_; ++b)
    if ((byte_mask >> b) & 1) bits |= 0xFFull << (8 * b);
  std::vector<State> grown = closure();
  if (overflow) {
    why = "the search of orders passed its limit";
    reads_.erase(serial);
    return false;
  }
  for (auto& state : grown) seen.insert(state.value);
  bool found = false;
  for (uint64_t candidate : seen) found = found || (candidate & bits) == (value & bits);
  size_t count = seen.size();
  reads_.erase(serial);
  if (found) return true;
  char text[128];
  std::snprintf(text, sizeof text, "read value 0x%" PRIx64 " under mask 0x%" PRIx64 " is none of the %zu values the word held; ",
                value & bits, byte_mask, count);
  why = text + describe();
  return false;
}

std::set<uint64_t> WordOrder::values() const {
  std::set<uint64_t> result;
  for (auto& state : states_) result.insert(state.value);
  return result;
}

// SCOREBOARD
const WordOrder* AmoBoard::word(uint64_t addr) const {
  auto it = words_.find(addr);
  return it == words_.end() ? nullptr : &it->second;
}

std::vector<uint64_t> AmoBoard::word_addresses() const {
  std::vector<uint64_t> result;
  for (auto& entry : words_) result.push_back(entry.first);
  return result;
}

std::vector<AmoBoard::Version>& AmoBoard::versions(uint64_t addr) {
  auto& list = bytes_[addr];
  if (list.empty()) {
    Version base;
    base.value = initial_byte ? initial_byte(addr) : 0;
    list.push_back(base);
  }
  return list;
}

uint64_t AmoBoard::word_of(uint64_t byte_addr) const {
  auto it = words_.upper_bound(byte_addr);
  if (it == words_.begin()) return ~0ull;
  --it;
  if (byte_addr < it->first + uint64_t(it->second.bytes())) return it->first;
  return ~0ull;
}

WordOrder& AmoBoard::word_for(uint64_t addr, int bytes, bool from_memory) {
  auto it = words_.find(addr);
  if (it != words_.end()) {
    if (it->second.bytes() != bytes)
      TB_ERROR("test setup: word %" PRIx64 " used with %d and %d bytes", addr, it->second.bytes(), bytes);
    return it->second;
  }
  for (int b = 0; b < bytes; ++b)
    if (word_of(addr + uint64_t(b)) != ~0ull)
      TB_ERROR("test setup: word %" PRIx64 " overlaps another atomic word", addr);

  // The word starts from the bytes' newest answered values. Plain writes of its bytes still in
  // flight join its order as pending stores.
  uint64_t value = 0;
  for (int b = 0; b < bytes && from_memory && memory_byte; ++b)
    value |= uint64_t(memory_byte(addr + uint64_t(b))) << (8 * b);
  std::map<uint64_t, WordOrder::Kind> in_flight;  // by acceptance cycle of the write
  for (int b = 0; b < bytes && !(from_memory && memory_byte); ++b) {
    auto& list = versions(addr + uint64_t(b));
    const Version* newest = &list.front();
    for (auto& version : list) {
      if (version.ack == kNever) {
        auto& kind = in_flight[version.accept];
        kind.op = WordOrder::kStore;
        kind.operand |= uint64_t(version.value) << (8 * b);
        kind.compare |= 1ull << b;
      } else if (version.ack >= newest->ack) {
        newest = &version;
      }
    }
    value |= uint64_t(newest->value) << (8 * b);
  }
  if (addr == trace_word) TB_INFO("word %" PRIx64 " starts at 0x%" PRIx64, addr, value);
  WordOrder& word = words_.emplace(addr, WordOrder(bytes, {value})).first->second;
  for (auto& entry : in_flight) word.accept(entry.second);
  return word;
}

WordOrder::Kind AmoBoard::lane_kind(const AmoRequest& req, int lane) const {
  WordOrder::Kind kind;
  kind.op = req.amo_op;
  kind.type = req.amo_type;
  kind.operand = req.operand(lane);
  kind.compare = req.amo_op == kAmoCas ? req.compare_value(lane) : 0;
  kind.returns = req.op == kReqAtomic;
  return kind;
}

bool AmoBoard::error_allowed(const AmoRequest& req) const {
  return all_errors_allowed || error_lines.count(req.addr >> 7) != 0;
}

void AmoBoard::plain_write_accept(const Pending& p) {
  for (int b = 0; b < kAmoChunkBytes; ++b) {
    if (!((p.req.mask >> b) & 1)) continue;
    uint64_t addr = (p.req.addr & ~63ull) + uint64_t(b);
    if (word_of(addr) != ~0ull) continue;
    Version version;
    version.value = p.req.data[b];
    version.accept = p.accept;
    version.ack = kNever;
    versions(addr).push_back(version);
  }
  // plain writes of atomic words join the word's order
  std::map<uint64_t, WordOrder::Kind> stores;
  for (int b = 0; b < kAmoChunkBytes; ++b) {
    if (!((p.req.mask >> b) & 1)) continue;
    uint64_t addr = (p.req.addr & ~63ull) + uint64_t(b);
    uint64_t start = word_of(addr);
    if (start == ~0ull) continue;
    auto& kind = stores[start];
    kind.op = WordOrder::kStore;
    kind.operand |= uint64_t(p.req.data[b]) << (8 * (addr - start));
    kind.compare |= 1ull << (addr - start);
  }
  for (auto& entry : stores) words_.at(entry.first).accept(entry.second);
}

void AmoBoard::plain_write_answer(const Pending& p, bool error, uint64_t cycle) {
  std::map<uint64_t, WordOrder::Kind> stores;
  for (int b = 0; b < kAmoChunkBytes; ++b) {
    if (!((p.req.mask >> b) & 1)) continue;
    uint64_t addr = (p.req.addr & ~63ull) + uint64_t(b);
    uint64_t start = word_of(addr);
    if (start != ~0ull) {
      auto& kind = stores[start];
      kind.op = WordOrder::kStore;
      kind.operand |= uint64_t(p.req.data[b]) << (8 * (addr - start));
      kind.compare |= 1ull << (addr - start);
      continue;
    }
    auto& list = versions(addr);
    for (auto& version : list)
      if (version.accept == p.accept && version.ack == kNever && version.value == p.req.data[b]) {
        version.ack = cycle;
        version.certain = !error;
        break;
      }
    // drop versions that no later read can return
    if (!error) {
      list.erase(std::remove_if(list.begin(), list.end(),
                                [&](const Version& v) { return v.ack != kNever && v.ack < p.accept; }),
                 list.end());
    }
  }
  for (auto& entry : stores) {
    std::string why;
    auto& word = words_.at(entry.first);
    bool ok = error ? word.answer_without_effect(entry.second, why) : word.answer(entry.second, why);
    if (!ok) TB_ERROR("plain write id %d tag %d to word %" PRIx64 ": %s", p.req.id, p.req.tag, entry.first, why.c_str());
  }
}

void AmoBoard::check_read(const Pending& p, const AmoResponse& rsp, uint64_t cycle) {
  (void)cycle;
  std::map<uint64_t, std::pair<uint64_t, uint64_t>> word_reads;  // value and byte mask per word
  for (int b = 0; b < kAmoChunkBytes; ++b) {
    if (!((p.req.mask >> b) & 1)) continue;
    uint64_t addr = (p.req.addr & ~63ull) + uint64_t(b);
    uint64_t start = word_of(addr);
    if (start != ~0ull) {
      auto& read = word_reads[start];
      read.first |= uint64_t(rsp.data[b]) << (8 * (addr - start));
      read.second |= 1ull << (addr - start);
      continue;
    }
    auto& list = versions(addr);
    bool allowed = false;
    for (size_t k = 0; k < list.size() && !allowed; ++k) {
      const Version& v = list[k];
      if (v.value != rsp.data[b]) continue;
      bool superseded = false;
      if (v.ack != kNever)
        for (auto& later : list)
          if (later.certain && later.ack != kNever && later.ack < p.accept && later.accept > v.ack) superseded = true;
      allowed = !superseded;
    }
    ++plain_bytes_checked;
    if (!allowed)
      TB_ERROR("read id %d tag %d byte %" PRIx64 ": 0x%02x is no value a read accepted at %" PRIu64
               " may see (%zu versions)",
               p.req.id, p.req.tag, addr, rsp.data[b], p.accept, list.size());
  }
  for (auto& entry : word_reads) {
    std::string why;
    if (!words_.at(entry.first).readable(p.serial, entry.second.first, entry.second.second, why))
      TB_ERROR("read id %d tag %d word %" PRIx64 ": %s", p.req.id, p.req.tag, entry.first, why.c_str());
    plain_bytes_checked += uint64_t(__builtin_popcountll(entry.second.second));
  }
}

static uint64_t lane_old(const AmoResponse& rsp, int lane, int bytes) {
  uint64_t old = 0;
  std::memcpy(&old, rsp.data + lane * bytes, size_t(bytes));
  return old;
}

void AmoBoard::check_atomic(const Pending& p, const AmoResponse& rsp) {
  const AmoRequest& req = p.req;
  int bytes = type_bytes(req.amo_type);
  for (int b = 0; b < kAmoChunkBytes; ++b)
    if (!((req.mask >> b) & 1) && rsp.data[b] != 0)
      TB_ERROR("atomic id %d tag %d: byte %d outside the mask is 0x%02x, not zero", req.id, req.tag, b, rsp.data[b]);
  for (int lane = 0; lane < req.lanes(); ++lane) {
    if (!req.lane_selected(lane)) continue;
    uint64_t addr = (req.addr & ~63ull) + uint64_t(lane * bytes);
    WordOrder& word = words_.at(addr);
    std::string why;
    bool ok;
    if (req.op == kReqAtomic) {
      uint64_t old = 0;
      std::memcpy(&old, rsp.data + lane * bytes, size_t(bytes));
      size_t index = size_t(__builtin_popcountll(req.mask & ((1ull << (lane * bytes)) - 1))) / size_t(bytes);
      if (index < p.expected_old.size() && old != p.expected_old[index])
        TB_ERROR("%s.%s id %d tag %d lane %d: old value 0x%" PRIx64 ", 0x%" PRIx64 " in acceptance order",
                 amo_op_name(req.amo_op), amo_type_name(req.amo_type), req.id, req.tag, lane, old, p.expected_old[index]);
      ok = word.answer_old(lane_kind(req, lane), old, why);
      uint64_t operand = req.operand(lane);
      if (req.amo_op == kAmoCas) ++(old == req.compare_value(lane) ? cas_matched : cas_failed);
      if (req.amo_op == kAmoInc && amo_apply(kAmoInc, req.amo_type, old, operand, 0) == 0) ++wraps;
      if (req.amo_op == kAmoDec && amo_apply(kAmoDec, req.amo_type, old, operand, 0) == (operand & (bytes == 4 ? 0xFFFFFFFFull : ~0ull)))
        ++wraps;
    } else {
      ok = word.answer(lane_kind(req, lane), why);
    }
    if (addr == trace_word)
      TB_INFO("word %" PRIx64 ": %s %s id %d tag %d answered (old 0x%" PRIx64 "), %zu states", addr, req_op_name(req.op),
              amo_op_name(req.amo_op), req.id, req.tag, req.op == kReqAtomic ? lane_old(rsp, lane, bytes) : 0,
              word.states());
    ++lanes_checked;
    ++lane_counts[req.amo_type][req.amo_op];
    peak_states = std::max(peak_states, word.peak_states);
    if (!ok)
      TB_ERROR("%s %s.%s id %d tag %d lane %d (word %" PRIx64 "): %s", req_op_name(req.op), amo_op_name(req.amo_op),
               amo_type_name(req.amo_type), req.id, req.tag, lane, addr, why.c_str());
  }
}

void AmoBoard::on_accept(const AmoRequest& req, uint64_t cycle) {
  int k = key(req.id, req.tag);
  if (pending_.count(k)) {
    TB_ERROR("test bug: id %d tag %d sent while outstanding", req.id, req.tag);
    return;
  }
  Pending p;
  p.req = req;
  p.accept = cycle;
  p.malformed = malformed_reason(req, own_id);
  if (!p.malformed && !unit_enabled && (req.op == kReqAtomic || req.op == kReqReduce)) p.malformed = "the unit is disabled";
  p.serial = ++serial_;
  pending_[k] = p;
  if (p.malformed) return;

  if (req.op == kReqRead) {
    std::set<uint64_t> opened;
    for (int b = 0; b < kAmoChunkBytes; ++b) {
      uint64_t start = ((req.mask >> b) & 1) ? word_of((req.addr & ~63ull) + uint64_t(b)) : ~0ull;
      if (start != ~0ull && opened.insert(start).second) words_.at(start).open_read(p.serial);
    }
  }

  if (req.op == kReqAtomic || req.op == kReqReduce) {
    int bytes = type_bytes(req.amo_type);
    for (int lane = 0; lane < req.lanes(); ++lane)
      if (req.lane_selected(lane)) {
        uint64_t addr = (req.addr & ~63ull) + uint64_t(lane * bytes);
        WordOrder& word = word_for(addr, bytes);
        word.accept(lane_kind(req, lane));
        if (acceptance_order) {
          if (!in_order_.count(addr)) in_order_[addr] = *word.values().begin();
          uint64_t& value = in_order_[addr];
          pending_[k].expected_old.push_back(value);
          value = amo_apply(req.amo_op, req.amo_type, value, req.operand(lane), req.compare_value(lane));
        }
        if (addr == trace_word)
          TB_INFO("word %" PRIx64 ": %s %s id %d tag %d accepted", addr, req_op_name(req.op), amo_op_name(req.amo_op),
                  req.id, req.tag);
      }
  } else if (req.op == kReqWrite) {
    plain_write_accept(pending_[k]);
  }
}

void AmoBoard::on_response(const AmoResponse& rsp, uint64_t cycle) {
  ++responses;
  auto it = pending_.find(key(rsp.id, rsp.tag));
  if (it == pending_.end()) {
    TB_ERROR("response id %d tag %d op %d answers no outstanding request", rsp.id, rsp.tag, rsp.op);
    return;
  }
  Pending p = it->second;
  pending_.erase(it);
  const AmoRequest& req = p.req;

  if (rsp.op != expected_rsp_op(req.op))
    TB_ERROR("%s id %d tag %d answered with response op %d, expected %d", req_op_name(req.op), req.id, req.tag,
             rsp.op, expected_rsp_op(req.op));
  bool data_zero = true;
  for (int b = 0; b < kAmoChunkBytes; ++b) data_zero = data_zero && rsp.data[b] == 0;

  // errors
  if (p.malformed) {
    ++errors_checked;
    if (!rsp.error) TB_ERROR("%s id %d tag %d (%s) answered without error", req_op_name(req.op), req.id, req.tag, p.malformed);
    if (!data_zero) TB_ERROR("error response id %d tag %d carries data", req.id, req.tag);
    return;
  }
  if (rsp.error) {
    ++errors_checked;
    if (!data_zero) TB_ERROR("error response id %d tag %d carries data", req.id, req.tag);
    bool fence = req.op == kReqRelease || req.op == kReqAcquire;
    bool allowed = fence ? (fence_errors_allowed || all_errors_allowed) : error_allowed(req);
    allowed = allowed || (req.scope == 3 && req.op != kReqAtomic && req.op != kReqReduce);
    if (!allowed)
      TB_ERROR("%s id %d tag %d at %" PRIx64 " answered with an error no injection allows", req_op_name(req.op), req.id,
               req.tag, req.addr);
  }

  switch (req.op) {
    case kReqAtomic:
    case kReqReduce:
      if (req.op == kReqReduce && !data_zero) TB_ERROR("REDUCE id %d tag %d answered with data", req.id, req.tag);
      if (rsp.error) {
        int bytes = type_bytes(req.amo_type);
        for (int lane = 0; lane < req.lanes(); ++lane) {
          if (!req.lane_selected(lane)) continue;
          std::string why;
          uint64_t addr = (req.addr & ~63ull) + uint64_t(lane * bytes);
          // A failed lane has no effect, but the other lanes of a far atomic keep theirs, and an
          // atomic whose acquire part failed has had its effect, so either outcome is allowed.
          if (!words_.at(addr).lose(lane_kind(req, lane), why))
            TB_ERROR("failed %s id %d tag %d lane %d: %s", req_op_name(req.op), req.id, req.tag, lane, why.c_str());
        }
      } else {
        check_atomic(p, rsp);
      }
      if (req.op == kReqAtomic) ++atomics_checked; else ++reductions_checked;
      break;
    case kReqWrite:
      plain_write_answer(p, rsp.error, cycle);
      break;
    case kReqRead:
      if (!rsp.error) check_read(p, rsp, cycle);
      break;
    default:
      break;
  }
}

void AmoBoard::on_remote(uint64_t addr, int amo_op, int amo_type, uint64_t operand, uint64_t cycle) {
  (void)cycle;
  WordOrder::Kind kind;
  kind.op = amo_op;
  kind.type = amo_type;
  kind.operand = operand;
  WordOrder& word = word_for(addr, type_bytes(amo_type), true);
  if (addr == trace_word) TB_INFO("word %" PRIx64 ": remote %s 0x%" PRIx64, addr, amo_op_name(amo_op), operand);
  word.accept(kind);
  std::string why;
  if (!word.answer(kind, why)) TB_ERROR("remote %s on word %" PRIx64 ": %s", amo_op_name(amo_op), addr, why.c_str());
}

// A reset of the unit resets the slice and the interconnect with it, so buffered and cached
// bytes and every transaction in flight are lost. Words start again from memory.
void AmoBoard::on_reset(uint64_t cycle) {
  (void)cycle;
  pending_.clear();
  words_.clear();
  in_order_.clear();
  bytes_.clear();
}

void AmoBoard::check_final(uint64_t addr, int bytes, uint64_t value) {
  auto it = words_.find(addr);
  if (it == words_.end()) {
    TB_ERROR("final check of %" PRIx64 ": no atomic touched it", addr);
    return;
  }
  if (it->second.bytes() != bytes) TB_ERROR("final check of %" PRIx64 " with the wrong width", addr);
  if (it->second.pending() != 0) {
    TB_ERROR("final check of %" PRIx64 " with %zu operations pending", addr, it->second.pending());
    return;
  }
  auto allowed = it->second.values();
  ++finals_checked;
  if (!allowed.count(value))
    TB_ERROR("final value of word %" PRIx64 " is 0x%" PRIx64 "; %zu values are allowed, first 0x%" PRIx64, addr, value,
             allowed.size(), allowed.empty() ? 0 : *allowed.begin());
}

void AmoBoard::end_of_test_checks() {
  for (auto& entry : pending_)
    TB_ERROR("%s id %d tag %d accepted at %" PRIu64 " never answered", req_op_name(entry.second.req.op),
             entry.second.req.id, entry.second.req.tag, entry.second.accept);
}

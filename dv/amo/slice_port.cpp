#include "slice_port.h"

#include <cinttypes>


namespace {

int group_of(int id) { return id >> 2; }
uint64_t line_of_addr(uint64_t addr) { return addr >> 7; }

}  // namespace

void SlicePort::reset() {
  requests_.clear();
  writes_.clear();
  cache_.clear();
  answers_.clear();
  chunk_clean_.clear();
  monitored_.clear();
  pool_tags_.clear();
  releases_.clear();
  accept_cycle.clear();
  events.clear();
  ready_ = rsp_valid_ = offered_ = false;
}

uint8_t SlicePort::view(uint64_t addr) const {
  auto sector = cache_.find(addr & ~31ull);
  if (sector != cache_.end()) return sector->second.data[addr & 31];
  return memory_view(addr);
}

uint8_t SlicePort::memory_view(uint64_t addr) const {
  for (auto it = writes_.rbegin(); it != writes_.rend(); ++it) {
    auto byte = it->bytes.find(addr);
    if (byte != it->bytes.end()) return byte->second;
  }
  return store_.peek(addr);
}

bool SlicePort::drop_answered(uint64_t chunk) const {
  auto it = chunk_clean_.find(chunk);
  return it != chunk_clean_.end() && it->second;
}

int SlicePort::releases_outstanding(int id) const {
  auto it = releases_.find(id);
  return it == releases_.end() ? 0 : it->second;
}

// OWN REQUESTS
void SlicePort::check_own(const AmoRequest& req) {
  int kind = req.tag >> 5;
  bool full = req.mask == ~0ull;
  switch (req.op) {
    case kReqRead:
      if (kind != 0 || req.scope != 0 || !full) TB_ERROR("slice port: own fetch with tag %02x scope %d mask %016" PRIx64, req.tag, req.scope, req.mask);
      ++own_fetches;
      break;
    case kReqWrite:
      if ((kind != 1 && kind != 4 && kind != 5) || req.scope != 0 || req.mask == 0) TB_ERROR("slice port: own write with tag %02x scope %d mask %016" PRIx64, req.tag, req.scope, req.mask);
      ++own_writes;
      break;
    case kReqDrop:
      if (kind != 2 || req.scope != 0 || !full) TB_ERROR("slice port: own drop with tag %02x scope %d mask %016" PRIx64, req.tag, req.scope, req.mask);
      ++own_drops;
      break;
    case kReqRelease:
      if (req.tag != 0x60) TB_ERROR("slice port: own release with tag %02x", req.tag);
      ++own_releases;
      break;
    default:
      TB_ERROR("slice port: own request with op %d", req.op);
  }
}

void SlicePort::monitor_request(const AmoRequest& req, uint64_t offered) {
  ++accepted;
  uint64_t key = (uint64_t(req.id) << 8) | uint64_t(req.tag);
  if (monitored_.count(key)) TB_ERROR("slice port: id %d tag %d sent while outstanding", req.id, req.tag);
  monitored_.insert({key, req});
  if (req.id == config.own_id) {
    check_own(req);
    if (req.op == kReqRead || req.op == kReqWrite) chunk_clean_[req.addr >> 6] = false;
  } else {
    ++passed;
    if (!pool_tags_.insert(req.tag).second) TB_ERROR("slice port: tag %d used by two outstanding passed requests", req.tag);
  }
  if (req.op == kReqRelease && ++releases_[req.id] > 3)
    TB_ERROR("slice port: a fourth release of id %d outstanding, which stalls the slice's port stage", req.id);
  if (keep_events) events.push_back({req, false, false, offered});
  if (on_request) on_request(req, offered);
}

void SlicePort::monitor_answer(int id, int tag, bool error, uint64_t offered) {
  auto it = monitored_.lower_bound((uint64_t(id) << 8) | uint64_t(tag));
  if (it != monitored_.end() && it->first != ((uint64_t(id) << 8) | uint64_t(tag))) it = monitored_.end();
  if (it == monitored_.end()) {
    TB_ERROR("slice port: answer of id %d tag %d without a request", id, tag);
    return;
  }
  const AmoRequest& req = it->second;
  if (req.id != config.own_id) pool_tags_.erase(req.tag);
  if (req.op == kReqRelease) --releases_[req.id];
  if (req.op == kReqDrop && req.id == config.own_id && !error) chunk_clean_[req.addr >> 6] = true;
  AmoResponse rsp;
  rsp.id = id;
  rsp.tag = tag;
  rsp.error = error;
  if (keep_events) events.push_back({req, true, error, offered});
  if (on_answer) on_answer(req, rsp, offered);
  monitored_.erase(it);
}

void SlicePort::accept(const AmoRequest& req, uint64_t cycle) {
  ++accepted;
  uint64_t key = (uint64_t(req.id) << 8) | uint64_t(req.tag);
  if (accept_cycle.count(key)) TB_ERROR("slice port: id %d tag %d sent while outstanding", req.id, req.tag);
  accept_cycle[key] = cycle;
  if (req.op > kReqDrop) TB_ERROR("slice port: op %d sent to the slice", req.op);
  if (req.addr & 63) TB_ERROR("slice port: address %" PRIx64 " not chunk aligned", req.addr);
  if (req.id == config.own_id) {
    check_own(req);
    uint64_t chunk = req.addr >> 6;
    if (req.op == kReqRead || req.op == kReqWrite) chunk_clean_[chunk] = false;
  } else {
    ++passed;
    if (!pool_tags_.insert(req.tag).second) TB_ERROR("slice port: tag %d used by two outstanding passed requests", req.tag);
  }
  if (req.op == kReqRelease && ++releases_[req.id] > 3)
    TB_ERROR("slice port: a fourth release of id %d outstanding, which stalls the slice's port stage", req.id);
  if (keep_events) events.push_back({req, false, false, cycle});
  if (on_request) on_request(req, offer_start_);

  Entry entry;
  entry.req = req;
  entry.accept = cycle;
  entry.policy = policy_of ? policy_of(req.addr) : 0;
  entry.serial = ++serial_;
  int latency = config.fixed ? config.latency_min : rng_.range(config.latency_min, config.latency_max);
  entry.due = cycle + uint64_t(latency);
  auto delay = config.line_delay.find(line_of_addr(req.addr));
  if (delay != config.line_delay.end() && req.id != config.own_id && req.op != kReqAcquire && req.op != kReqRelease)
    entry.due += uint64_t(delay->second);
  requests_.push_back(entry);
}

void SlicePort::clean_walk(const std::function<bool(uint64_t)>& leaves, uint64_t cycle) {
  for (auto& entry : cache_) {
    if (entry.second.dirty == 0 || !leaves(entry.first)) continue;
    std::map<uint64_t, uint8_t> bytes;
    for (int b = 0; b < 32; ++b)
      if ((entry.second.dirty >> b) & 1) bytes[entry.first + uint64_t(b)] = entry.second.data[b];
    write_memory(config.own_id, line_of_addr(entry.first), bytes, cycle);
    entry.second.dirty = 0;
  }
}

// EFFECTS
bool SlicePort::blocked(const Entry& entry) const {
  if (entry.req.op == kReqAcquire) return false;
  // a release follows every earlier write and drop of its requester
  if (entry.req.op == kReqRelease) {
    for (auto& other : requests_) {
      if (other.serial == entry.serial) return false;
      if (!other.done && other.req.id == entry.req.id && (other.req.op == kReqWrite || other.req.op == kReqDrop))
        return true;
    }
    return false;
  }
  for (auto& other : requests_) {
    if (other.serial == entry.serial) return false;
    if (config.fixed && !other.done) return true;
    // a drop follows every write of its line that the slice accepted before it
    if (!other.done && entry.req.op == kReqDrop && other.req.op == kReqWrite &&
        line_of_addr(other.req.addr) == line_of_addr(entry.req.addr))
      return true;
    if (!other.done && other.req.op != kReqAcquire && other.req.op != kReqRelease &&
        group_of(other.req.id) == group_of(entry.req.id) && line_of_addr(other.req.addr) == line_of_addr(entry.req.addr))
      return true;
  }
  return false;
}

uint64_t SlicePort::write_memory(int id, uint64_t line, std::map<uint64_t, uint8_t> bytes, uint64_t cycle) {
  MemWrite write;
  write.serial = ++write_serial_;
  write.id = id;
  write.line = line;
  write.bytes = std::move(bytes);
  write.due = cycle + uint64_t(rng_.range(config.memory_min, config.memory_max));
  for (auto& other : writes_)
    if (other.line == line) write.due = std::max(write.due, other.due + 1);
  write.error = config.error_lines.count(line) && rng_.chance(config.write_error);
  writes_.push_back(write);
  return write.serial;
}

void SlicePort::take_effect(Entry& entry, uint64_t cycle) {
  AmoRequest& req = entry.req;
  uint64_t base = req.addr & ~63ull;
  uint64_t line = line_of_addr(base);
  entry.done = true;
  switch (req.op) {
    case kReqRead: {
      if (config.error_lines.count(line)) {
        bool fail = rng_.chance(config.read_error);
        if (req.id == config.own_id && config.fetch_errors > 0) {
          --config.fetch_errors;
          fail = true;
        }
        if (fail) {
          entry.error = true;
          break;
        }
      }
      // an uncached read takes only dirty bytes from the cache
      for (int b = 0; b < 64; ++b) {
        uint64_t addr = base + uint64_t(b);
        auto sector = cache_.find(addr & ~31ull);
        bool dirty = sector != cache_.end() && ((sector->second.dirty >> (addr & 31)) & 1);
        req.data[b] = (entry.policy == 3 && !dirty) ? memory_view(addr) : view(addr);
      }
      if (entry.policy == 0 || entry.policy == 1)
        for (int s = 0; s < 2; ++s) {
          uint64_t sector = base + uint64_t(32 * s);
          if (cache_.count(sector)) continue;
          Sector copy;
          for (int b = 0; b < 32; ++b) copy.data[b] = view(sector + uint64_t(b));
          cache_[sector] = copy;
        }
      break;
    }
    case kReqWrite: {
      std::map<uint64_t, uint8_t> bytes;
      for (int b = 0; b < 64; ++b) {
        if (!((req.mask >> b) & 1)) continue;
        uint64_t addr = base + uint64_t(b);
        auto sector = cache_.find(addr & ~31ull);
        if (entry.policy == 0 && sector == cache_.end()) {
          Sector copy;
          for (int k = 0; k < 32; ++k) copy.data[k] = view((addr & ~31ull) + uint64_t(k));
          sector = cache_.emplace(addr & ~31ull, copy).first;
        }
        if (sector != cache_.end()) {
          sector->second.data[addr & 31] = req.data[b];
          if (entry.policy == 0) sector->second.dirty |= 1u << (addr & 31);
        }
        if (entry.policy != 0) bytes[addr] = req.data[b];
      }
      if (!bytes.empty()) write_memory(req.id, line, bytes, cycle);
      break;
    }
    case kReqDrop: {
      std::map<uint64_t, uint8_t> bytes;
      for (int s = 0; s < 2; ++s) {
        uint64_t sector = base + uint64_t(32 * s);
        if (((req.mask >> (32 * s)) & 0xFFFFFFFFull) == 0) continue;
        auto it = cache_.find(sector);
        if (it == cache_.end()) continue;
        for (int b = 0; b < 32; ++b)
          if ((it->second.dirty >> b) & 1) bytes[sector + uint64_t(b)] = it->second.data[b];
        cache_.erase(it);
      }
      if (!bytes.empty()) write_memory(req.id, line, bytes, cycle);
      for (auto& write : writes_)
        if (write.line == line) entry.waits.push_back(write.serial);
      entry.error = config.error_lines.count(line) && rng_.chance(config.drop_error);
      break;
    }
    case kReqAcquire:
      if (req.scope > 0)
        for (auto it = cache_.begin(); it != cache_.end();) {
          bool write_back = policy_of && policy_of(it->first) == 0;
          if (!write_back && it->second.dirty == 0) it = cache_.erase(it); else ++it;
        }
      break;
    case kReqRelease:
      for (auto& write : writes_)
        if (write.id == req.id) entry.waits.push_back(write.serial);
      break;
    default:
      entry.error = true;
  }
  if (req.scope == 3) entry.error = true;
}

void SlicePort::step(uint64_t cycle) {
  // memory writes land in issue order per line
  for (auto it = writes_.begin(); it != writes_.end();) {
    if (it->due > cycle) {
      ++it;
      continue;
    }
    if (!it->error)
      for (auto& byte : it->bytes) store_.poke(byte.first, byte.second);
    for (auto& entry : requests_)
      for (auto& wait : entry.waits)
        if (wait == it->serial) {
          wait = 0;
          if (it->error && entry.req.op == kReqRelease) entry.error = true;
        }
    it = writes_.erase(it);
  }

  if (held_) return;
  for (auto& entry : requests_)
    if (!entry.done && entry.due <= cycle && !blocked(entry)) take_effect(entry, cycle);

  // answers once the effect is taken and the writes it waits for are in memory
  for (auto it = requests_.begin(); it != requests_.end();) {
    bool waiting = false;
    for (uint64_t wait : it->waits) waiting = waiting || wait != 0;
    if (!it->done || waiting || (config.fixed && it != requests_.begin())) {
      ++it;
      continue;
    }
    AmoResponse rsp;
    rsp.op = expected_rsp_op(it->req.op);
    rsp.id = it->req.id;
    rsp.tag = it->req.tag;
    rsp.error = it->error;
    if (it->req.op == kReqRead && !it->error) std::memcpy(rsp.data, it->req.data, 64);
    if (it->req.op == kReqRead && it->error) std::memset(rsp.data, config.read_error_data, 64);
    answers_.push_back({it->req, rsp});
    if (keep_events) events.push_back({it->req, true, rsp.error, cycle});
    accept_cycle.erase((uint64_t(rsp.id) << 8) | uint64_t(rsp.tag));
    if (it->req.id != config.own_id) pool_tags_.erase(it->req.tag);
    if (it->req.op == kReqRelease) --releases_[it->req.id];
    if (it->req.op == kReqDrop && it->req.id == config.own_id) chunk_clean_[it->req.addr >> 6] = true;
    it = requests_.erase(it);
  }
}

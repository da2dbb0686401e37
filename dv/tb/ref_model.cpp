#include "ref_model.h"

#include <algorithm>

#include "cover.h"

// REGISTER MIRROR
int RefModel::policy_of(uint64_t addr) const {
  uint64_t page = addr >> 12;
  for (const RegionModel& region : regions)
    if (region.enable && page >= region.base_page && page <= region.limit_page) return region.policy;
  return default_policy;
}

void RefModel::note_register_write(uint32_t addr, uint32_t data, uint64_t cycle) {
  if (addr == kRegCtrl) {
    merge_mode = int(data & 3);
    default_policy = int((data >> 4) & 3);
    last_config_change = cycle;
  } else if (addr == kRegFairPeriod) {
    fair_period = data & 0xFFFF;
  } else if (addr == kRegIrqEnable) {
    irq_enable = data & 0xF;
  } else if (addr == kRegFwtCtrl && (data & 1)) {
    fwt_cleared(cycle);
  } else if (addr == kRegCntCtrl && (data & 1)) {
    fill_error_bursts = 0;
    write_error_bursts = 0;
  } else if (addr >= kRegRegionBase && addr < kRegRegionBase + kRegions * kRegRegionStride) {
    RegionModel& region = regions[(addr - kRegRegionBase) / kRegRegionStride];
    switch ((addr - kRegRegionBase) % kRegRegionStride) {
      case kRegRegionBaseLo: region.staged_base_lo = data & 0xFFFFF000u; break;
      case kRegRegionBaseHi: region.staged_base_hi = data & 0xFFFF; break;
      case kRegRegionLimitLo: region.staged_limit_lo = data & 0xFFFFF000u; break;
      case kRegRegionLimitHi: region.staged_limit_hi = data & 0xFFFF; break;
      case kRegRegionCtrl:
        region.enable = data & 1;
        region.policy = int((data >> 4) & 3);
        region.base_page = ((uint64_t(region.staged_base_hi) << 32) | region.staged_base_lo) >> 12;
        region.limit_page = ((uint64_t(region.staged_limit_hi) << 32) | region.staged_limit_lo) >> 12;
        last_config_change = cycle;
        break;
      default: break;
    }
  }
}

// Registers whose value the model knows exactly; counters are compared by the tests.
bool RefModel::register_readback(uint32_t addr, uint32_t& expected, uint32_t& mask) const {
  mask = 0xFFFFFFFFu;
  if (addr == kRegId) {
    expected = kIdValue;
  } else if (addr == kRegCtrl) {
    expected = uint32_t(merge_mode) | uint32_t(default_policy) << 4;
    mask = 0x33;
  } else if (addr == kRegFairPeriod) {
    expected = fair_period;
    mask = 0xFFFF;
  } else if (addr == kRegIrqEnable) {
    expected = irq_enable;
    mask = 0xF;
  } else if (addr >= kRegRegionBase && addr < kRegRegionBase + kRegions * kRegRegionStride) {
    const RegionModel& region = regions[(addr - kRegRegionBase) / kRegRegionStride];
    switch ((addr - kRegRegionBase) % kRegRegionStride) {
      case kRegRegionBaseLo: expected = region.staged_base_lo; break;
      case kRegRegionBaseHi: expected = region.staged_base_hi; break;
      case kRegRegionLimitLo: expected = region.staged_limit_lo; break;
      case kRegRegionLimitHi: expected = region.staged_limit_hi; break;
      case kRegRegionCtrl:
        expected = uint32_t(region.enable) | uint32_t(region.policy) << 4;
        mask = 0x31;
        break;
      default: return false;
    }
  } else {
    return false;
  }
  return true;
}

// ADDRESS POOL
void RefModel::track_line(uint64_t line, bool remote) {
  if (lines_.count(line)) return;
  LineState& state = lines_[line];
  state.remote = remote;
  for (int b = 0; b < kLineBytes; ++b) {
    Version base;
    base.value = mem_->peek(line_addr(line) + uint64_t(b));
    base.serial = ++serial_;
    state.bytes[b].push_back(base);
  }
}

bool RefModel::bad_request(const Request& req) const {
  if (req.op > kOpDrop) return true;
  if (req.scope == kScopeReserved) return true;
  if ((req.op == kOpRead || req.op == kOpWrite || req.op == kOpDrop) && req.mask == 0) return true;
  return false;
}

bool RefModel::error_allowed(uint64_t line, uint64_t accept) const {
  auto it = lines_.find(line);
  if (it == lines_.end()) return false;
  const LineState& state = it->second;
  if (state.err_possible || state.relaxed) return true;
  return state.fwt_since != kNever && (state.fwt_until == kNever || accept <= state.fwt_until);
}

// ACCEPTANCE
void RefModel::on_accept(const Request& req, uint64_t cycle) {
  int k = key(req.id, req.tag);
  if (pending_.count(k)) {
    TB_ERROR("harness reused id %d tag %d while outstanding", req.id, req.tag);
    return;
  }
  Pending p;
  p.req = req;
  p.accept = cycle;
  p.bad = bad_request(req);
  p.policy = policy_of(req.addr);
  p.policy_uncertain = false;
  RequesterState& requester = requesters_[req.id];
  uint64_t line = line_of(req.addr);
  int offset = int(req.addr & 64);

  if (!p.bad && req.op == kOpRead) {
    for (int s = 0; s < 3; ++s) p.acquire_accept[s] = requester.acquire_accept[s];
  } else if (!p.bad && req.op == kOpWrite) {
    if (!tracked(line)) track_line(line, false);
    LineState& state = lines_.at(line);
    if (state.remote) TB_ERROR("test wrote remote line %llx", (unsigned long long)line);
    lines_written_.insert(line);
    p.serial = ++serial_;
    for (int i = 0; i < kChunkBytes; ++i) {
      if (!(req.mask >> i & 1)) continue;
      Version v;
      v.value = req.data[i];
      v.writer = req.id;
      v.accept = cycle;
      v.ack = kNever;
      v.serial = p.serial;
      state.bytes[offset + i].push_back(v);
    }
    if (p.policy != kPolicyWb || p.policy_uncertain)
      requester.counted.push_back({cycle, req.addr, req.mask, p.policy_uncertain || p.policy == kPolicyWb});
  } else if (!p.bad && req.op == kOpAcquire) {
    // The mode of the acceptance cycle decides the wait, also when a mode write lands before
    // the acquire is ordered. A write in this cycle is mirrored only after the acceptance.
    p.wait_all = req.scope == kScopeDie || merge_mode == kModeConservative || merge_mode == 3;
    for (auto& entry : ar_inflight_) p.waits.push_back(entry.second);
  } else if (!p.bad && req.op == kOpRelease) {
    for (const CountedWrite& w : requester.counted)
      if (!w.uncertain) p.writes.push_back(w);
    p.drops = requester.drops;
    requester.releases.push_back(req.tag);
  } else if (!p.bad && req.op == kOpDrop) {
    ++drops_accepted_;
    p.serial = ++serial_;
    requester.drops.push_back(p.serial);
  }
  if (!p.bad && (req.op == kOpRead || req.op == kOpWrite || req.op == kOpDrop) && !tracked(line))
    TB_ERROR("request to line %llx outside the test's address pool", (unsigned long long)line);
  pending_.emplace(k, std::move(p));
}

// ANSWERS
void RefModel::on_response(const Response& rsp, uint64_t cycle) {
  ++responses;
  auto it = pending_.find(key(rsp.id, rsp.tag));
  if (it == pending_.end()) {
    TB_ERROR("response op %d for id %d tag %d, which has no request outstanding", rsp.op, rsp.id,
             rsp.tag);
    return;
  }
  Pending p = std::move(it->second);
  pending_.erase(it);
  const Request& req = p.req;

  int expected_op = req.op == kOpDrop ? kRspWriteAck : req.op > kOpRelease ? kRspReadData : req.op;
  if (rsp.op != kRspReadData || rsp.error)
    for (int i = 0; i < kChunkBytes; ++i)
      if (rsp.data[i]) {
        TB_ERROR("id %d tag %d: %s%s answer carries nonzero data", rsp.id, rsp.tag,
                 rsp.error ? "error " : "", op_name(req.op));
        break;
      }
  if (rsp.op != expected_op)
    TB_ERROR("id %d tag %d: %s answered with op %d, expected %d", rsp.id, rsp.tag, op_name(req.op),
             rsp.op, expected_op);
  if (p.bad) {
    if (!rsp.error)
      TB_ERROR("id %d tag %d: malformed request (op %d scope %d mask %016llx) answered without error",
               rsp.id, rsp.tag, req.op, req.scope, (unsigned long long)req.mask);
    if (req.op == kOpRelease) {
      auto& releases = requesters_[req.id].releases;
      releases.erase(std::remove(releases.begin(), releases.end(), req.tag), releases.end());
    }
    return;
  }
  switch (req.op) {
    case kOpRead: check_read(p, rsp, cycle); break;
    case kOpWrite: finish_write(p, rsp, cycle); break;
    case kOpAcquire: check_acquire(p, rsp, cycle); break;
    case kOpRelease: check_release(p, rsp, cycle); break;
    case kOpDrop: check_drop(p, rsp, cycle); break;
    default: break;
  }
}

void RefModel::check_read(const Pending& p, const Response& rsp, uint64_t cycle) {
  const Request& req = p.req;
  uint64_t line = line_of(req.addr);
  auto lit = lines_.find(line);
  if (lit == lines_.end()) return;
  LineState& state = lit->second;
  if (rsp.error) {
    ++read_errors_seen;
    if (!error_allowed(line, p.accept))
      TB_ERROR("id %d tag %d: read of %llx answered with error, no error was injected on the line",
               req.id, req.tag, (unsigned long long)req.addr);
    return;
  }
  if (state.relaxed) {
    bytes_unchecked += uint64_t(__builtin_popcountll(req.mask));
    return;
  }
  int offset = int(req.addr & 64);
  int failures = 0;
  for (int i = 0; i < kChunkBytes; ++i) {
    if (!(req.mask >> i & 1)) continue;
    const std::vector<Version>& versions = state.bytes[offset + i];
    uint8_t seen = rsp.data[i];
    bool found = false;
    if (state.remote) {
      uint64_t floor = remote_floor(versions, p.acquire_accept, req.scope);
      // a drop of the sector answered before the read binds it to the remote writes before the drop
      int sector = (offset + i) / kSectorBytes;
      for (const DropRecord& d : state.drops)
        if ((d.sectors >> sector & 1) && d.answer < p.accept)
          for (const Version& v : versions)
            if (v.writer == -2 && v.accept < d.accept) floor = std::max(floor, v.accept);
      for (const Version& v : versions)
        if (v.value == seen && v.accept >= floor && v.accept < cycle) found = true;
    } else {
      // writes answered before the read, and earlier writes of its group, bound it from below
      uint64_t floor = 0;
      uint64_t group_floor[kGroups] = {};  // writes of one group take effect in acceptance order
      int group = req.id >> 2;
      for (const Version& v : versions) {
        if (!binds(v, p.accept, group)) continue;
        floor = std::max(floor, v.accept);
        group_floor[v.writer >> 2] = std::max(group_floor[v.writer >> 2], v.accept);
      }
      std::vector<uint64_t> outstanding;
      for (const Version& v : versions) {
        if (v.value != seen) continue;
        if (v.writer >= 0 && v.accept >= cycle) continue;
        if (v.writer >= 0 && (v.writer >> 2) == group && v.accept > p.accept) continue;
        if (v.writer >= 0 && v.accept < group_floor[v.writer >> 2]) continue;
        if (v.ack != kNever && v.ack < floor) continue;
        if (v.writer >= 0 && v.ack != kNever && !v.ok) continue;
        if (v.writer >= 0 && v.ack == kNever) {
          outstanding.push_back(v.serial);
          continue;
        }
        found = true;
        break;
      }
      // bytes of writes not yet answered stand until every such write is answered with an error
      if (!found && !outstanding.empty()) {
        found = true;
        uint64_t claim_id = ++next_claim_;
        ReadClaim& claim = claims_[claim_id];
        claim.id = req.id;
        claim.tag = req.tag;
        claim.addr = req.addr + uint64_t(i);
        claim.value = seen;
        claim.answer = cycle;
        claim.open = int(outstanding.size());
        for (uint64_t serial : outstanding) claims_by_write_[serial].push_back(claim_id);
        ++claims_made;
      }
    }
    ++bytes_checked;
    if (!found && ++failures <= 2) {
      std::string allowed;
      for (const Version& v : versions) {
        char text[96];
        std::snprintf(text, sizeof text, " %02x(w%d acc%llu ack%lld%s)", v.value, v.writer,
                      (unsigned long long)v.accept, v.ack == kNever ? -1ll : (long long)v.ack,
                      v.ok ? "" : " err");
        allowed += text;
      }
      TB_ERROR("id %d tag %d: %s read at %s of byte %llx (accepted @%llu) returned %02x; history:%s",
               req.id, req.tag, state.remote ? "remote-line" : "local-line", scope_name(req.scope),
               (unsigned long long)(req.addr + uint64_t(i)), (unsigned long long)p.accept, seen,
               allowed.c_str());
    }
  }
}

// Whether a local write bounds from below what a read or drop of `group`, accepted at `accept`,
// may find: it was answered before without error, or it is an earlier write of the same group. A
// write answered with an error has no effect, so it does not bind.
bool RefModel::binds(const Version& v, uint64_t accept, int group) {
  if (v.writer < 0) return false;
  bool failed = v.ack != kNever && !v.ok;
  bool answered = v.ok && v.ack < accept;
  bool group_order = (v.writer >> 2) == group && v.accept < accept && !failed;
  return answered || group_order;
}

// A remote write released at S binds a read at R once the requester was answered for an acquire
// at A, with S <= A <= R, accepted after the release. A SYSTEM acquire therefore binds no DEVICE read.
uint64_t RefModel::remote_floor(const std::vector<Version>& versions, const uint64_t* acquire_accept,
                                int read_scope) {
  uint64_t floor = 0;
  for (int acquire = kScopeDie; acquire <= read_scope && acquire <= kScopeSystem; ++acquire)
    for (const Version& v : versions)
      if (v.writer == -2 && v.release_scope <= acquire && v.accept < acquire_accept[acquire])
        floor = std::max(floor, v.accept);
  return floor;
}

bool RefModel::remote_read_allowed(uint64_t addr, uint8_t value, int id, int scope, uint64_t answer) const {
  auto it = lines_.find(line_of(addr));
  if (it == lines_.end()) return false;
  const std::vector<Version>& versions = it->second.bytes[addr & 127];
  uint64_t floor = remote_floor(versions, requesters_[id].acquire_accept, scope);
  for (const Version& v : versions)
    if (v.value == value && v.accept >= floor && v.accept < answer) return true;
  return false;
}

void RefModel::finish_write(const Pending& p, const Response& rsp, uint64_t cycle) {
  const Request& req = p.req;
  uint64_t line = line_of(req.addr);
  LineState& state = lines_.at(line);
  if (rsp.error) {
    ++write_errors_seen;
    if (!error_allowed(line, p.accept))
      TB_ERROR("id %d tag %d: write of %llx answered with error, no error was injected on the line",
               req.id, req.tag, (unsigned long long)req.addr);
  }
  // A whole-sector write answered OKAY clears the poison. A partial write into a poisoned sector
  // is answered with an error and has no effect, so an OKAY answer binds later reads in every
  // sector, and the error is allowed only on a line whose fill failed.
  int offset = int(req.addr & 64);
  for (int sector = offset / kSectorBytes; sector < (offset + kChunkBytes) / kSectorBytes; ++sector) {
    uint64_t sector_mask = 0xFFFFFFFFull << ((sector * kSectorBytes - offset));
    if ((req.mask & sector_mask) == sector_mask && !rsp.error && state.poison_since[sector] < p.accept)
      state.poison_since[sector] = kNever;
  }
  for (int i = 0; i < kChunkBytes; ++i) {
    if (!(req.mask >> i & 1)) continue;
    for (Version& v : state.bytes[offset + i])
      if (v.serial == p.serial) {
        v.ack = cycle;
        v.ok = !rsp.error;
      }
  }
  if (state.relaxed) {
    claims_by_write_.erase(p.serial);
    return;
  }
  settle_claims(p.serial, !rsp.error, cycle);
}

// An answered write settles the reads that returned its bytes before its answer: an OKAY answer
// explains them, and an error leaves them to the other candidate writes.
void RefModel::settle_claims(uint64_t serial, bool ok, uint64_t cycle) {
  auto it = claims_by_write_.find(serial);
  if (it == claims_by_write_.end()) return;
  for (uint64_t claim_id : it->second) {
    auto claim = claims_.find(claim_id);
    if (claim == claims_.end()) continue;
    if (!ok && --claim->second.open == 0) {
      const ReadClaim& c = claim->second;
      if (++claims_failed <= 4)
        TB_ERROR("id %d tag %d: read answered @%llu returned %02x at byte %llx, the bytes of a write "
                 "answered with an error @%llu",
                 c.id, c.tag, (unsigned long long)c.answer, c.value, (unsigned long long)c.addr,
                 (unsigned long long)cycle);
    }
    if (ok || claim->second.open == 0) claims_.erase(claim);
  }
  claims_by_write_.erase(it);
}

void RefModel::check_acquire(const Pending& p, const Response& rsp, uint64_t cycle) {
  const Request& req = p.req;
  ++acquires_checked;
  acquire_wait_cycles += cycle - p.accept;
  if (rsp.error) TB_ERROR("id %d tag %d: acquire answered with error", req.id, req.tag);
  const ArRecord* unfilled = nullptr;
  int others = 0;
  for (const auto& ar : p.waits) {
    if (!p.wait_all && ar->scope < req.scope) continue;
    if (ar->done != kNever && ar->done < cycle) continue;
    if (unfilled) ++others;
    else unfilled = ar.get();
  }
  if (unfilled)
    TB_ERROR("id %d tag %d: %s acquire (accepted @%llu, %s) answered while ARID %d (%s, line %llx, "
             "issued @%llu) and %d more fills it waits for had not filled",
             req.id, req.tag, scope_name(req.scope), (unsigned long long)p.accept,
             p.wait_all ? "waits for every fill" : "waits for its scope and wider", unfilled->id,
             scope_name(unfilled->scope), (unsigned long long)unfilled->line, (unsigned long long)unfilled->cycle,
             others);
  if (!rsp.error) {
    uint64_t& last = requesters_[req.id].acquire_accept[req.scope];
    last = std::max(last, p.accept);
  }
}

void RefModel::check_release(const Pending& p, const Response& rsp, uint64_t cycle) {
  const Request& req = p.req;
  RequesterState& requester = requesters_[req.id];
  ++releases_checked;
  if (check_release_order && !requester.releases.empty() && requester.releases.front() != req.tag)
    TB_ERROR("id %d: release tag %d answered before the earlier release tag %d", req.id, req.tag,
             requester.releases.front());
  requester.releases.erase(std::remove(requester.releases.begin(), requester.releases.end(), req.tag),
                           requester.releases.end());

  bool write_failed = false;
  for (const CountedWrite& w : p.writes) {
    for (int i = 0; i < kChunkBytes; ++i) {
      if (!(w.mask >> i & 1)) continue;
      uint64_t addr = w.addr + uint64_t(i);
      auto error = byte_b_error_.find(addr);
      if (error != byte_b_error_.end() && error->second > w.accept) write_failed = true;
      auto written = byte_written_aw_.find(addr);
      if (written == byte_written_aw_.end() || written->second <= w.accept) {
        TB_ERROR("id %d tag %d: release answered before the write accepted @%llu reached memory "
                 "(byte %llx)",
                 req.id, req.tag, (unsigned long long)w.accept, (unsigned long long)addr);
        break;
      }
    }
  }
  for (uint64_t serial : p.drops) {
    auto drop = drops_answered_.find(serial);
    if (drop == drops_answered_.end()) {
      TB_ERROR("id %d tag %d: release answered before an earlier drop of its requester", req.id, req.tag);
      continue;
    }
    if (drop->second) write_failed = true;
  }
  auto& drops = requester.drops;
  for (uint64_t serial : p.drops) drops.erase(std::remove(drops.begin(), drops.end(), serial), drops.end());
  if (rsp.error && !write_failed)
    TB_ERROR("id %d tag %d: release answered with error, none of its writes failed", req.id, req.tag);


  auto& counted = requester.counted;
  counted.erase(std::remove_if(counted.begin(), counted.end(),
                               [&](const CountedWrite& w) { return w.accept < p.accept; }),
                counted.end());
}

// The drop's sectors must be in memory as the visibility rule bounds a read accepted with the
// drop, because every earlier write of the line has had its B and the dirty bytes were written.
void RefModel::check_drop(const Pending& p, const Response& rsp, uint64_t cycle) {
  const Request& req = p.req;
  ++drops_checked;
  drops_answered_[p.serial] = rsp.error;
  uint64_t line = line_of(req.addr);
  auto lit = lines_.find(line);
  if (lit == lines_.end()) return;
  LineState& state = lit->second;
  int offset = int(req.addr & 64);
  int sectors = 0;
  for (int half_sector = 0; half_sector < 2; ++half_sector)
    if ((req.mask >> (32 * half_sector)) & 0xFFFFFFFFull) sectors |= 1 << (offset / kSectorBytes + half_sector);
  DropRecord record;
  record.accept = p.accept;
  record.answer = cycle;
  record.sectors = sectors;
  state.drops.push_back(record);
  if (state.drops.size() > 16) state.drops.erase(state.drops.begin());
  if (rsp.error) {
    ++write_errors_seen;
    if (!error_allowed(line, p.accept))
      TB_ERROR("id %d tag %d: drop of %llx answered with error, no error was injected on the line",
               req.id, req.tag, (unsigned long long)req.addr);
    return;
  }
  if (state.remote || state.relaxed || state.err_possible) return;

  int failures = 0;
  int group = req.id >> 2;
  for (int b = 0; b < kLineBytes; ++b) {
    if (!(sectors >> (b / kSectorBytes) & 1)) continue;
    const std::vector<Version>& versions = state.bytes[b];
    uint8_t seen = mem_->peek(line_addr(line) + uint64_t(b));
    uint64_t floor = 0;
    for (const Version& v : versions)
      if (binds(v, p.accept, group)) floor = std::max(floor, v.accept);
    bool found = false;
    for (const Version& v : versions)
      if (v.value == seen && (v.writer < 0 || v.accept < cycle) && (v.ack == kNever || v.ack >= floor))
        found = true;
    ++bytes_checked;
    if (!found && ++failures <= 2) {
      std::string allowed;
      for (const Version& v : versions) {
        char text[96];
        std::snprintf(text, sizeof text, " %02x(w%d acc%llu ack%lld%s)", v.value, v.writer,
                      (unsigned long long)v.accept, v.ack == kNever ? -1ll : (long long)v.ack,
                      v.ok ? "" : " err");
        allowed += text;
      }
      TB_ERROR("id %d tag %d: drop of %llx (accepted @%llu) answered with memory byte %llx at %02x, "
               "older than the writes ordered before the drop; history:%s",
               req.id, req.tag, (unsigned long long)req.addr, (unsigned long long)p.accept,
               (unsigned long long)(line_addr(line) + uint64_t(b)), seen, allowed.c_str());
    }
  }
}

// AXI EVENTS
void RefModel::on_ar(uint64_t cycle, int id, uint64_t addr, int beats, int scope) {
  if (verbose)
    TB_INFO("AR id %d addr %llx beats %d scope %d", id, (unsigned long long)addr, beats, scope);
  auto record = std::make_shared<ArRecord>();
  record->id = id;
  record->line = line_of(addr);
  record->first_sector = int((addr & 127) / kSectorBytes);
  record->sectors = beats;
  record->scope = scope;
  record->cycle = cycle;
  ar_inflight_[id] = record;
  if (!tracked(line_of(addr)))
    TB_ERROR("AXI read of line %llx, which no request touched", (unsigned long long)line_of(addr));
}

void RefModel::on_r_beat(uint64_t cycle, int id, uint64_t addr, int resp, bool last) {
  auto it = ar_inflight_.find(id);
  if (it == ar_inflight_.end()) return;
  if (resp >= kRespSlvErr) {
    it->second->error = true;
    if (resp == kRespSlvErr) it->second->slverr = true;
    auto line = lines_.find(line_of(addr));
    if (line != lines_.end()) line->second.err_possible = true;
  }
  if (last) {
    it->second->done = cycle;
    if (it->second->error) {
      ++fill_error_bursts;
      auto line = lines_.find(it->second->line);
      if (line != lines_.end())
        for (int k = 0; k < it->second->sectors && it->second->first_sector + k < kSectors; ++k) {
          uint64_t& since = line->second.poison_since[it->second->first_sector + k];
          since = std::min(since, cycle);
        }
    }
    if (it->second->slverr) {
      int reads = 0;
      for (const auto& entry : pending_) {
        const Pending& p = entry.second;
        reads += !p.bad && p.req.op == kOpRead && line_of(p.req.addr) == line_of(addr);
      }
      if (reads >= 16) tb_cover("slverr_fill_16_reads");
    }
    ar_inflight_.erase(it);
  }
}

void RefModel::on_aw(uint64_t cycle, int id, uint64_t addr, int beats, int scope) {
  (void)cycle;
  if (verbose)
    TB_INFO("AW id %d addr %llx beats %d scope %d", id, (unsigned long long)addr, beats, scope);
  if (expect_no_aw && drops_accepted_ == 0)
    TB_ERROR("AXI write (AWID %d, line %llx) in a write-back test whose lines are never evicted", id,
             (unsigned long long)line_of(addr));
  if (!lines_written_.count(line_of(addr)))
    TB_ERROR("AXI write of line %llx, which no request wrote", (unsigned long long)line_of(addr));
}

void RefModel::on_b(uint64_t cycle, int id, uint64_t line, uint64_t aw_cycle, const bool* written,
                    int resp) {
  (void)id;
  for (int b = 0; b < kLineBytes; ++b) {
    if (!written[b]) continue;
    uint64_t addr = line_addr(line) + uint64_t(b);
    uint64_t& newest = byte_written_aw_[addr];
    newest = std::max(newest, aw_cycle);
    if (resp >= kRespSlvErr) byte_b_error_[addr] = cycle;
  }
  if (verbose)
    TB_INFO("B id %d line %llx resp %d (AW @%llu)", id, (unsigned long long)line, resp, (unsigned long long)aw_cycle);
  if (resp >= kRespSlvErr) {
    ++write_error_bursts;
    auto it = lines_.find(line);
    if (it != lines_.end()) {
      it->second.relaxed = true;
      it->second.fwt_since = cycle;
      it->second.fwt_until = kNever;
    }
  }
}

void RefModel::on_remote_write(uint64_t cycle, uint64_t addr, uint8_t value, int scope) {
  uint64_t line = line_of(addr);
  if (!tracked(line)) track_line(line, true);
  LineState& state = lines_.at(line);
  if (!state.remote) TB_ERROR("remote write to local line %llx", (unsigned long long)line);
  Version v;
  v.value = value;
  v.writer = -2;
  v.accept = cycle;
  v.ack = cycle;
  v.release_scope = scope;
  v.serial = ++serial_;
  auto& versions = state.bytes[addr & 127];
  versions.push_back(v);
  if (versions.size() > 64) versions.erase(versions.begin() + 1);
}

bool RefModel::read_waiting(uint64_t line, uint64_t cycle) const {
  for (const auto& entry : pending_) {
    const Pending& p = entry.second;
    if (!p.bad && p.req.op == kOpRead && line_of(p.req.addr) == line && p.accept < cycle) return true;
  }
  return false;
}

// TABLE CLEARS, RESET AND PRUNING
void RefModel::fwt_cleared(uint64_t cycle) {
  for (auto& entry : lines_)
    if (entry.second.fwt_since != kNever && entry.second.fwt_until == kNever)
      entry.second.fwt_until = cycle + 12;
}

void RefModel::reset(uint64_t cycle) {
  (void)cycle;
  pending_.clear();
  claims_.clear();
  claims_by_write_.clear();
  ar_inflight_.clear();
  byte_written_aw_.clear();
  byte_b_error_.clear();
  for (auto& requester : requesters_) requester = RequesterState();
  drops_answered_.clear();
  for (auto& entry : lines_) {
    LineState& state = entry.second;
    state.err_possible = false;
    state.relaxed = false;
    state.fwt_since = kNever;
    state.fwt_until = kNever;
    state.drops.clear();
    for (uint64_t& since : state.poison_since) since = kNever;
    for (int b = 0; b < kLineBytes; ++b) {
      Version base;
      base.value = mem_->peek(line_addr(entry.first) + uint64_t(b));
      base.serial = ++serial_;
      state.bytes[b].assign(1, base);
    }
  }
  merge_mode = kModeScoped;
  default_policy = kPolicyWb;
  fair_period = kFairPeriodReset;
  irq_enable = 0;
  for (auto& region : regions) region = RegionModel();
  fill_error_bursts = 0;
  write_error_bursts = 0;
}

// Drop versions that no outstanding or later read may return.
void RefModel::prune(uint64_t cycle) {
  uint64_t oldest_read = cycle;
  for (const auto& entry : pending_)
    if (entry.second.req.op == kOpRead || entry.second.req.op == kOpDrop)
      oldest_read = std::min(oldest_read, entry.second.accept);  // a drop checks memory as a read would
  for (auto& entry : lines_) {
    LineState& state = entry.second;
    if (state.remote || state.relaxed) continue;
    for (auto& versions : state.bytes) {
      uint64_t floor = 0;
      for (const Version& v : versions)
        if (v.writer >= 0 && v.ok && v.ack < oldest_read) floor = std::max(floor, v.accept);
      if (floor == 0) continue;
      versions.erase(std::remove_if(versions.begin(), versions.end(),
                                    [&](const Version& v) { return v.ack != kNever && v.ack < floor; }),
                     versions.end());
    }
  }
}

void RefModel::end_of_test_checks() {
  for (const auto& entry : pending_)
    TB_ERROR("id %d tag %d: %s accepted @%llu was never answered", entry.second.req.id,
             entry.second.req.tag, op_name(entry.second.req.op), (unsigned long long)entry.second.accept);
}

#include "axi_mem.h"

#include <algorithm>

#include "Vbzm_top.h"

namespace {

uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

}  // namespace

// BACKING STORE
std::array<uint8_t, kLineBytes>& AxiMem::line_data(uint64_t line) {
  auto it = memory_.find(line);
  if (it != memory_.end()) return it->second;
  std::array<uint8_t, kLineBytes> fresh;
  for (int i = 0; i < kLineBytes; i += 8) {
    uint64_t word = mix(content_seed_ ^ mix(line * 16 + uint64_t(i / 8)));
    std::memcpy(&fresh[i], &word, 8);
  }
  return memory_.emplace(line, fresh).first->second;
}

uint8_t AxiMem::peek(uint64_t addr) { return line_data(line_of(addr))[addr & 127]; }

void AxiMem::poke(uint64_t addr, uint8_t value) { line_data(line_of(addr))[addr & 127] = value; }

void AxiMem::remote_write(uint64_t cycle, uint64_t addr, uint8_t value, int scope) {
  poke(addr, value);
  listener_.on_remote_write(cycle, addr, value, scope);
}

int AxiMem::latency() {
  if (config.fixed_latency) return config.fixed_cycles;
  return rng_.range(config.latency_min, config.latency_max);
}

void AxiMem::reset() {
  reads_.clear();
  writes_.clear();
  w_pending_.clear();
  current_read_ = -1;
  r_valid_ = false;
  b_current_ = -1;
  b_valid_ = false;
  ar_stall_ = aw_stall_ = w_stall_ = false;
  ar_ready_ = aw_ready_ = w_ready_ = false;
  held_ids_.clear();
  stopped_ids_.clear();
  held_b_lines_.clear();
  last_beat_serial_ = -1;
}

bool AxiMem::check_burst(const char* channel, int id, uint64_t addr, int len, int size, int burst) {
  bool ok = true;
  if (burst != 1) {
    TB_ERROR("AXI %s id %d: burst type %d, expected INCR", channel, id, burst);
    ok = false;
  }
  if (size != 5) {
    TB_ERROR("AXI %s id %d: size %d, expected 32 B (5)", channel, id, size);
    ok = false;
  }
  if (len > 3) {
    TB_ERROR("AXI %s id %d: len %d, at most 4 beats allowed", channel, id, len);
    ok = false;
  }
  if (addr & 31) {
    TB_ERROR("AXI %s id %d: address %llx not 32 B aligned", channel, id, (unsigned long long)addr);
    ok = false;
  }
  if (int((addr >> 5) & 3) + len > 3) {
    TB_ERROR("AXI %s id %d: burst at %llx len %d crosses the line", channel, id,
             (unsigned long long)addr, len);
    ok = false;
  }
  return ok;
}

// PORT SAMPLING BEFORE THE EDGE
void AxiMem::observe(const Vbzm_top& top, uint64_t cycle) {
  // read address
  ArPayload ar{int(top.o_arid), uint64_t(top.o_araddr), int(top.o_arlen), int(top.o_arsize),
               int(top.o_arburst), int(top.o_aruser)};
  if (ar_stall_ && (!top.o_arvalid || ar != ar_last_))
    TB_ERROR("AXI AR changed or dropped while ARVALID waited for ARREADY");
  if (top.o_arvalid && ar_ready_) {
    int beats = (ar.len & 3) + 1;
    check_burst("AR", ar.id, ar.addr, ar.len, ar.size, ar.burst);
    if (ar.id >= kEntries) TB_ERROR("AXI ARID %d out of range", ar.id);
    if (ar.user > 2) TB_ERROR("AXI ARUSER %d is not a scope", ar.user);
    if ((top.o_arcache != kAxCache || top.o_arprot != kAxProt) && !attribute_reported_) {
      TB_ERROR("AXI AR with ARCACHE %d ARPROT %d, expected 2 and 2 (reported once)", int(top.o_arcache),
               int(top.o_arprot));
      attribute_reported_ = true;
    }
    for (auto& r : reads_)
      if (r.id == ar.id) TB_ERROR("AXI ARID %d issued while its earlier burst is in flight", ar.id);
    // A read queued before a write was issued may pass it, on sectors the write does not touch.
    // A read served in part from an eviction passes earlier writes of its line: the first and
    // last sectors of its burst, which it keeps, must then carry none of their bytes. Beats in
    // between may be dropped, so their data is left to the scoreboard.
    for (auto& w : writes_) {
      if (line_of(w.addr) != line_of(ar.addr)) continue;
      int ar_sector = int((ar.addr >> 5) & 3), w_sector = int((w.addr >> 5) & 3);
      bool overlap = ar_sector < w_sector + w.beats && w_sector < ar_sector + beats;
      if (!overlap && listener_.read_waiting(line_of(ar.addr), w.aw_cycle)) continue;
      ReadPass pass{ar_sector, ar_sector + beats - 1, cycle};
      if (w.data_done)
        check_pass(w, pass);
      else
        w.passed.push_back(pass);
    }
    ReadBurst burst{ar.id, ar.addr & ~31ull, beats};
    burst.ar_cycle = cycle;
    burst.ready = cycle + uint64_t(latency());
    burst.serial = ++read_serial_;
    uint64_t line = line_of(ar.addr);
    auto forced = forced_read_error_.find(line);
    auto forced_sector = forced_read_sector_.find(line);
    if (forced_sector != forced_read_sector_.end()) {
      int beat = forced_sector->second.first - int((ar.addr >> 5) & 3);
      if (beat >= 0 && beat < beats) {
        burst.error_beat = beat;
        burst.error_resp = forced_sector->second.second;
      }
      forced_read_sector_.erase(forced_sector);
    } else if (forced != forced_read_error_.end()) {
      burst.error_beat = rng_.range(0, beats - 1);
      burst.error_resp = forced->second;
      forced_read_error_.erase(forced);
    } else if (config.error_lines.count(line) && rng_.chance(config.read_error)) {
      burst.error_beat = rng_.range(0, beats - 1);
      burst.error_resp = rng_.chance(0.5) ? kRespSlvErr : kRespDecErr;
    }
    if (burst.error_beat >= 0) ++read_errors_injected;
    if (config.snapshot > 0 && rng_.chance(config.snapshot)) {
      burst.snapshot = true;
      burst.data = line_data(line);
    }
    reads_.push_back(burst);
    max_reads_in_flight = std::max(max_reads_in_flight, int(reads_.size()));
    ++ar_count;
    last_ar_id = ar.id;
    last_ar_addr = burst.addr;
    last_ar_cycle = cycle;
    last_ar_beats = beats;
    last_ar_scope = ar.user;
    ++ar_per_line[line];
    ++ar_per_line_scope[{line, ar.user}];
    listener_.on_ar(cycle, ar.id, burst.addr, beats, ar.user);
  }
  ar_stall_ = top.o_arvalid && !ar_ready_;
  ar_last_ = ar;

  // read data
  if (r_valid_ && top.o_rready) {
    for (size_t i = 0; i < reads_.size(); ++i) {
      ReadBurst& burst = reads_[i];
      if (int64_t(burst.serial) != current_read_) continue;
      bool last = burst.sent == burst.beats - 1;
      int resp = r_resp_;
      ++r_beats;
      last_r_beat_cycle = cycle;
      listener_.on_r_beat(cycle, burst.id, burst.addr + uint64_t(burst.sent) * 32, resp, last);
      ++burst.sent;
      if (last) {
        last_rlast_cycle = cycle;
        last_rlast_id = burst.id;
        last_rlast_addr = burst.addr;
        reads_.erase(reads_.begin() + long(i));
        current_read_ = -1;
      }
      break;
    }
    r_valid_ = false;
  }

  // write address
  ArPayload aw{int(top.o_awid), uint64_t(top.o_awaddr), int(top.o_awlen), int(top.o_awsize),
               int(top.o_awburst), int(top.o_awuser)};
  if (aw_stall_ && (!top.o_awvalid || aw != aw_last_))
    TB_ERROR("AXI AW changed or dropped while AWVALID waited for AWREADY");
  if (top.o_awvalid && aw_ready_) {
    check_burst("AW", aw.id, aw.addr, aw.len, aw.size, aw.burst);
    if (aw.id >= kWriteBuffers) TB_ERROR("AXI AWID %d out of range (16 write buffer entries)", aw.id);
    if (aw.user > 2) TB_ERROR("AXI AWUSER %d is not a scope", aw.user);
    if ((top.o_awcache != kAxCache || top.o_awprot != kAxProt) && !attribute_reported_) {
      TB_ERROR("AXI AW with AWCACHE %d AWPROT %d, expected 2 and 2 (reported once)", int(top.o_awcache),
               int(top.o_awprot));
      attribute_reported_ = true;
    }
    if (int(writes_.size()) >= kWriteBuffers)
      TB_ERROR("AXI more than %d writes outstanding", kWriteBuffers);
    for (auto& w : writes_) {
      if (w.id == aw.id) TB_ERROR("AXI AWID %d reused before its B", aw.id);
      if (line_of(w.addr) == line_of(aw.addr))
        TB_ERROR("AXI AW of line %llx while an earlier write to it awaits B",
                 (unsigned long long)line_of(aw.addr));
    }
    WriteBurst burst{aw.id, aw.addr & ~31ull, (aw.len & 3) + 1, aw.user, cycle};
    writes_.push_back(burst);
    ++aw_count;
    last_aw_addr = burst.addr;
    listener_.on_aw(cycle, aw.id, burst.addr, burst.beats, aw.user);
  }
  aw_stall_ = top.o_awvalid && !aw_ready_;
  aw_last_ = aw;

  // write data
  uint8_t wdata[kSectorBytes];
  for (int k = 0; k < 8; ++k) std::memcpy(&wdata[k * 4], &top.o_wdata[k], 4);
  uint32_t strobe = uint32_t(top.o_wstrb);
  if (w_stall_ && (!top.o_wvalid || std::memcmp(wdata, w_last_data_, sizeof wdata) ||
                   strobe != w_last_strobe_ || bool(top.o_wlast) != w_last_last_))
    TB_ERROR("AXI W changed or dropped while WVALID waited for WREADY");
  if (top.o_wvalid && w_ready_) {
    WBeat beat;
    std::memcpy(beat.data, wdata, sizeof wdata);
    beat.strobe = strobe;
    beat.last = top.o_wlast;
    w_pending_.push_back(beat);
    ++w_beats;
    if (strobe == 0) ++w_empty_beats;
    attach_w_beats(cycle);
    if (w_pending_.size() > 64) TB_ERROR("AXI more than 64 W beats ahead of their AW");
  } else if (!w_pending_.empty()) {
    attach_w_beats(cycle);
  }
  w_stall_ = top.o_wvalid && !w_ready_;
  std::memcpy(w_last_data_, wdata, sizeof wdata);
  w_last_strobe_ = strobe;
  w_last_last_ = top.o_wlast;

  // write response
  if (b_valid_ && top.o_bready) {
    for (size_t i = 0; i < writes_.size(); ++i) {
      WriteBurst& burst = writes_[i];
      if (burst.id != b_current_) continue;
      uint64_t line = line_of(burst.addr);
      if (burst.resp < kRespSlvErr) {
        auto& data = line_data(line);
        for (int b = 0; b < kLineBytes; ++b)
          if (burst.written[b]) data[b] = burst.data[b];
      }
      ++b_count;
      if (burst.resp >= kRespSlvErr) ++b_errors;
      last_b_line = line;
      last_b_cycle = cycle;
      last_b_resp = burst.resp;
      listener_.on_b(cycle, burst.id, line, burst.aw_cycle, burst.written, burst.resp);
      writes_.erase(writes_.begin() + long(i));
      break;
    }
    b_valid_ = false;
    b_current_ = -1;
  }
}

void AxiMem::check_pass(const WriteBurst& write, const ReadPass& pass) {
  for (int sector : {pass.first, pass.last})
    for (int b = 0; b < kSectorBytes; ++b)
      if (write.written[sector * kSectorBytes + b]) {
        TB_ERROR("AXI AR of line %llx sectors %d-%d @%llu passed write id %d (AW @%llu), which writes sector %d",
                 (unsigned long long)line_of(write.addr), pass.first, pass.last,
                 (unsigned long long)pass.cycle, write.id, (unsigned long long)write.aw_cycle, sector);
        return;
      }
}

void AxiMem::attach_w_beats(uint64_t cycle) {
  for (auto& burst : writes_) {
    if (burst.data_done) continue;
    while (!w_pending_.empty() && burst.received < burst.beats) {
      WBeat beat = w_pending_.front();
      w_pending_.pop_front();
      bool last = burst.received == burst.beats - 1;
      if (beat.last != last)
        TB_ERROR("AXI WLAST %d on beat %d of a %d-beat burst (AWID %d)", beat.last, burst.received,
                 burst.beats, burst.id);
      int base = int(burst.addr & 127) + burst.received * kSectorBytes;
      for (int b = 0; b < kSectorBytes; ++b)
        if (beat.strobe >> b & 1) {
          burst.written[base + b] = true;
          burst.data[base + b] = beat.data[b];
        }
      ++burst.received;
    }
    if (burst.received == burst.beats) {
      burst.data_done = true;
      burst.ready = cycle + uint64_t(config.b_latency >= 0 ? config.b_latency : latency());
      for (const ReadPass& pass : burst.passed) check_pass(burst, pass);
      burst.passed.clear();
      continue;
    }
    break;  // W data follows AW order
  }
}

// PORT DRIVE AFTER THE EDGE
void AxiMem::drive(Vbzm_top& top, uint64_t cycle) {
  ar_ready_ = config.fixed_latency || rng_.chance(config.ar_ready);
  aw_ready_ = rng_.chance(config.aw_ready);
  w_ready_ = rng_.chance(config.w_ready);

  // next R beat
  if (!r_valid_ && !(config.r_gap > 0 && rng_.chance(config.r_gap))) {
    int pick = -1;
    bool channel_stopped = false;
    auto stopped = [&](const ReadBurst& burst) {
      auto it = stopped_ids_.find(burst.id);
      return it != stopped_ids_.end() && burst.sent >= it->second;
    };
    if (current_read_ >= 0 && !config.interleave) {
      for (size_t i = 0; i < reads_.size(); ++i)
        if (int64_t(reads_[i].serial) == current_read_) pick = int(i);
      if (pick >= 0 && stopped(reads_[size_t(pick)])) {
        pick = -1;
        channel_stopped = true;
      }
    }
    if (pick < 0 && !channel_stopped) {
      std::vector<int> ready;
      for (size_t i = 0; i < reads_.size(); ++i) {
        const ReadBurst& burst = reads_[i];
        if (burst.ready > cycle || held_lines_.count(line_of(burst.addr)) || held_ids_.count(burst.id)) continue;
        if (stopped(burst)) continue;
        bool older_same_id = false;
        for (size_t j = 0; j < i; ++j)
          if (reads_[j].id == burst.id) older_same_id = true;
        if (!older_same_id) ready.push_back(int(i));
      }
      if (!ready.empty()) {
        if (config.fixed_latency) {
          pick = ready[0];
          for (int i : ready)
            if (reads_[size_t(i)].ready < reads_[size_t(pick)].ready) pick = i;
        } else {
          pick = rng_.pick(ready);
        }
      }
    }
    if (pick >= 0) {
      ReadBurst& burst = reads_[size_t(pick)];
      if (last_beat_serial_ >= 0 && last_beat_serial_ != int64_t(burst.serial))
        for (const ReadBurst& other : reads_)
          if (int64_t(other.serial) == last_beat_serial_ && other.sent > 0) ++interleaved_beats;
      last_beat_serial_ = int64_t(burst.serial);
      current_read_ = int64_t(burst.serial);
      uint64_t addr = burst.addr + uint64_t(burst.sent) * 32;
      auto& data = burst.snapshot ? burst.data : line_data(line_of(addr));
      for (int k = 0; k < 8; ++k) {
        uint32_t word;
        std::memcpy(&word, &data[(addr & 127) + uint64_t(k) * 4], 4);
        if (config.corrupt_every && uint64_t(k) == r_beats % 8 && (r_beats + 1) % config.corrupt_every == 0) word ^= 1u << (r_beats % 32);
        top.i_rdata[k] = word;
      }
      top.i_rid = uint8_t(burst.id);
      r_resp_ = burst.sent == burst.error_beat ? burst.error_resp
                : rng_.chance(config.exokay)    ? kRespExOkay
                                                : kRespOkay;
      top.i_rresp = uint8_t(r_resp_);
      top.i_rlast = burst.sent == burst.beats - 1;
      r_valid_ = true;
    }
  }
  top.i_rvalid = r_valid_;

  // next B
  if (!b_valid_) {
    std::vector<int> ready;
    for (size_t i = 0; i < writes_.size(); ++i)
      if (writes_[i].data_done && writes_[i].ready <= cycle && !held_b_lines_.count(line_of(writes_[i].addr)))
        ready.push_back(int(i));
    if (!ready.empty()) {
      WriteBurst& burst = writes_[size_t(config.fixed_latency ? ready[0] : rng_.pick(ready))];
      uint64_t line = line_of(burst.addr);
      auto forced = forced_write_error_.find(line);
      if (forced != forced_write_error_.end()) {
        burst.resp = forced->second;
        forced_write_error_.erase(forced);
      } else if (config.error_lines.count(line) && rng_.chance(config.write_error)) {
        burst.resp = rng_.chance(0.5) ? kRespSlvErr : kRespDecErr;
      } else if (rng_.chance(config.exokay)) {
        burst.resp = kRespExOkay;
      }
      if (burst.resp >= kRespSlvErr) ++write_errors_injected;
      b_current_ = burst.id;
      b_valid_ = true;
      top.i_bid = uint8_t(burst.id);
      top.i_bresp = uint8_t(burst.resp);
    }
  }
  top.i_bvalid = b_valid_;

  top.i_arready = ar_ready_;
  top.i_awready = aw_ready_;
  top.i_wready = w_ready_;
}

void AxiMem::drive_reset(Vbzm_top& top) {
  top.i_arready = 0;
  top.i_awready = 0;
  top.i_wready = 0;
  top.i_rvalid = 0;
  top.i_bvalid = 0;
  top.i_rid = 0;
  top.i_rresp = 0;
  top.i_rlast = 0;
  top.i_bid = 0;
  top.i_bresp = 0;
  for (int k = 0; k < 8; ++k) top.i_rdata[k] = 0;
}

#pragma once

#include <algorithm>
#include <cinttypes>


// Bytes of a 256-bit bus signal.
template <class Wide>
inline void bus_bytes(const Wide& wide, uint8_t* out, int bytes) {
  for (int b = 0; b < bytes; ++b) out[b] = uint8_t(wide[b / 4] >> (8 * (b % 4)));
}

template <class Wide>
inline void bus_set(Wide& wide, const uint8_t* in, int bytes) {
  for (int w = 0; w < bytes / 4; ++w)
    wide[w] = uint32_t(in[4 * w]) | uint32_t(in[4 * w + 1]) << 8 | uint32_t(in[4 * w + 2]) << 16 |
              uint32_t(in[4 * w + 3]) << 24;
}

template <class Top>
void FarMem::drive_reset(Top& top) {
  top.i_awready = 0;
  top.i_wready = 0;
  top.i_bvalid = 0;
  top.i_bid = 0;
  top.i_bresp = 0;
  top.i_rvalid = 0;
  top.i_rid = 0;
  top.i_rresp = 0;
  top.i_rlast = 0;
  for (int w = 0; w < 8; ++w) top.i_rdata[w] = 0;
}

template <class Top>
void FarMem::observe(const Top& top, uint64_t cycle) {
  // A transaction that completes in this cycle no longer counts against a new AW of the cycle.
  // RESPONSES
  if (b_valid_ && top.o_bready) {
    Txn* txn = find(b_serial_);
    txn->b_sent = true;
    port_log[txn->port_entry].b = cycle;
    port_log[txn->port_entry].bresp = txn->resp;
    if ((txn->addr & ~7ull) == (trace_addr & ~7ull))
      TB_INFO("far: B of id %d addr %" PRIx64 " resp %d, R %s", txn->id, txn->addr, txn->resp,
              txn->needs_r ? (txn->r_sent ? "before" : "after") : "none");
    b_valid_ = false;
  }
  if (r_valid_ && top.o_rready) {
    Txn* txn = find(r_serial_);
    txn->r_sent = true;
    port_log[txn->port_entry].r = cycle;
    port_log[txn->port_entry].rresp = txn->rresp;
    if ((txn->addr & ~7ull) == (trace_addr & ~7ull))
      TB_INFO("far: R of id %d addr %" PRIx64 " old 0x%" PRIx64 " resp %d", txn->id, txn->addr, txn->old, txn->rresp);
    r_valid_ = false;
  }
  if (!top.o_rready && cycle >= rready_from) TB_ERROR("far: o_rready low outside reset");
  txns_.erase(std::remove_if(txns_.begin(), txns_.end(),
                             [&](const Txn& t) {
                               bool done = t.performed && t.b_sent && (t.r_sent || !t.needs_r);
                               if (done) {
                                 --outstanding;
                                 ++completed;
                                 latency_sum += cycle - t.aw_cycle;
                               }
                               return done;
                             }),
              txns_.end());

  // ADDRESS
  if (aw_open_ && !top.o_awvalid) TB_ERROR("far: AWVALID dropped before its handshake");
  if (aw_open_ && top.o_awvalid && uint64_t(top.o_awaddr) != port_log.back().addr)
    TB_ERROR("far: AWADDR changed from %" PRIx64 " to %" PRIx64 " while AWVALID waited", port_log.back().addr,
             uint64_t(top.o_awaddr));
  aw_open_ = aw_open_ && top.o_awvalid;
  if (top.o_awvalid && !aw_open_) {
    FarCycles port;
    port.addr = uint64_t(top.o_awaddr);
    port.aw_valid = cycle;
    port_log.push_back(port);
    aw_open_ = true;
  }
  if (top.o_awvalid && !aw_ready_) {
    ++aw_stalls;
    ++aw_waited_;
  }
  if (top.o_awvalid && aw_ready_) {
    Txn txn;
    txn.id = int(top.o_awid);
    txn.addr = uint64_t(top.o_awaddr);
    txn.size = int(top.o_awsize);
    txn.atop = int(top.o_awatop);
    txn.user = int(top.o_awuser);
    txn.aw_cycle = cycle;
    txn.serial = ++serial_;
    // one AXI ID per chunk while its atomics are outstanding, so memory keeps their order
    for (auto& other : txns_) {
      bool same_chunk = (other.addr >> 6) == (txn.addr >> 6);
      if (same_chunk != (other.id == txn.id))
        TB_ERROR("far: AW id %d addr %" PRIx64 " while id %d addr %" PRIx64 " is outstanding", txn.id, txn.addr,
                 other.id, other.addr);
    }
    port_log.back().aw = cycle;
    aw_open_ = false;
    aw_waited_ = 0;
    if (check_aw(txn, int(top.o_awlen), int(top.o_awburst), int(top.o_awcache), int(top.o_awprot))) {
      txn.port_entry = port_log.size() - 1;
      txns_.push_back(txn);
      ++aw_count;
      ++outstanding;
      max_outstanding = std::max(max_outstanding, outstanding);
      if (outstanding > kFarMaxOutstanding)
        TB_ERROR("far: %d AXI atomics outstanding, more than %d", outstanding, kFarMaxOutstanding);
    }
  }

  // DATA
  if (top.o_wvalid && !w_ready_) ++w_stalls;
  if (top.o_wvalid && w_ready_) {
    Beat beat;
    bus_bytes(top.o_wdata, beat.data, 32);
    beat.strobe = uint32_t(top.o_wstrb);
    beat.last = top.o_wlast;
    if (!beat.last) TB_ERROR("far: W beat without WLAST");
    w_waiting_.push_back(beat);
  }
  pair_w();

  outstanding_sum += uint64_t(outstanding);
  if (outstanding > 0) ++busy_cycles;
  if (outstanding >= kFarMaxOutstanding) ++full_cycles;
}

template <class Top>
void FarMem::drive(Top& top, uint64_t cycle) {
  // perform what is due, per ID in AW order
  if (!held_) {
    std::set<int> blocked;
    for (auto& txn : txns_) {
      if (txn.performed) continue;
      if (!txn.has_data || blocked.count(txn.id) || cycle < txn.due) {
        blocked.insert(txn.id);
        continue;
      }
      perform(txn, cycle);
      blocked.insert(txn.id);
    }
  }
  remote_step(cycle);

  aw_ready_ = config.aw_wait >= 0 ? aw_waited_ >= config.aw_wait : rng_.chance(config.aw_ready);
  w_ready_ = rng_.chance(config.w_ready);
  top.i_awready = aw_ready_;
  top.i_wready = w_ready_;

  // B and R: any ID, but each ID's responses in the order of its AWs
  if (!b_valid_) {
    std::vector<Txn*> ready;
    std::set<int> waiting;  // IDs with an older transaction still owing its B
    for (auto& txn : txns_) {
      if (txn.b_sent) continue;
      if (txn.performed && cycle >= txn.b_at && !waiting.count(txn.id)) ready.push_back(&txn);
      waiting.insert(txn.id);
    }
    if (!ready.empty()) {
      Txn* txn = ready[rng_.next() % ready.size()];
      b_serial_ = txn->serial;
      b_valid_ = true;
      top.i_bid = uint8_t(txn->id);
      top.i_bresp = uint8_t(txn->resp);
    }
  }
  top.i_bvalid = b_valid_;

  // R
  if (!r_valid_) {
    std::vector<Txn*> ready;
    std::set<int> waiting;  // IDs with an older transaction still owing its R
    for (auto& txn : txns_) {
      bool owes_r = (txn.atop & 0x30) != kAtopStore && !txn.r_sent;
      if (!owes_r) continue;
      if (txn.performed && cycle >= txn.r_at && !waiting.count(txn.id)) ready.push_back(&txn);
      waiting.insert(txn.id);
    }
    if (!ready.empty()) {
      Txn* txn = ready[rng_.next() % ready.size()];
      r_serial_ = txn->serial;
      r_valid_ = true;
      uint8_t data[32] = {};
      int bytes = txn->atop == kAtopCompare ? (1 << txn->size) / 2 : (1 << txn->size);
      for (int b = 0; b < bytes; ++b) data[(txn->addr + uint64_t(b)) & 31] = uint8_t(txn->old >> (8 * b));
      bus_set(top.i_rdata, data, 32);
      top.i_rid = uint8_t(txn->id);
      top.i_rresp = uint8_t(txn->rresp);
      top.i_rlast = 1;
    }
  }
  top.i_rvalid = r_valid_;
}

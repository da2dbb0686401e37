#pragma once

#include <deque>
#include <vector>

#include "far_mem.h"

// MEMORY BEHIND THE REAL SLICE
// A plain AXI4 slave on the slice's master port, over the store the far atomics use. Reads and
// writes take 40 to 400 cycles and return out of order across IDs; a write reaches the store
// when its B is sent, so the store is what memory holds.
class SliceMem {
 public:
  SliceMem(Rng& rng, ByteStore& store) : rng_(rng), store_(store) {}
  int latency_min = 40;
  int latency_max = 400;
  double ready = 0.8;

  template <class Top>
  void observe(const Top& top, uint64_t cycle);
  template <class Top>
  void drive(Top& top, uint64_t cycle);
  template <class Top>
  void drive_reset(Top& top);
  void reset() {
    reads_.clear();
    writes_.clear();
    beats_.clear();
    r_valid_ = b_valid_ = false;
    r_index_ = -1;
  }
  bool idle() const { return reads_.empty() && writes_.empty() && beats_.empty(); }

  uint64_t reads = 0, writes = 0;

 private:
  struct Burst {
    int id = 0;
    uint64_t addr = 0;
    int beats = 1;
    int done = 0;  // beats received (write) or sent (read)
    uint64_t due = 0;
    bool has_data = false;
    uint8_t data[128] = {};
    bool written[128] = {};
  };
  struct Beat {
    uint8_t data[32];
    uint32_t strobe;
    bool last;
  };

  Rng& rng_;
  ByteStore& store_;
  std::vector<Burst> reads_;
  std::deque<Burst> writes_;  // in AW order
  std::deque<Beat> beats_;
  bool ar_ready_ = false, aw_ready_ = false, w_ready_ = false;
  bool r_valid_ = false, b_valid_ = false;
  int r_index_ = -1;  // burst on R
  size_t b_index_ = 0;
};

template <class Top>
void SliceMem::drive_reset(Top& top) {
  top.i_slice_arready = 0;
  top.i_slice_awready = 0;
  top.i_slice_wready = 0;
  top.i_slice_rvalid = 0;
  top.i_slice_bvalid = 0;
}

template <class Top>
void SliceMem::observe(const Top& top, uint64_t cycle) {
  if (top.o_slice_arvalid && ar_ready_) {
    Burst burst;
    burst.id = int(top.o_slice_arid);
    burst.addr = uint64_t(top.o_slice_araddr);
    burst.beats = int(top.o_slice_arlen) + 1;
    burst.due = cycle + uint64_t(rng_.range(latency_min, latency_max));
    reads_.push_back(burst);
    ++reads;
  }
  if (top.o_slice_awvalid && aw_ready_) {
    Burst burst;
    burst.id = int(top.o_slice_awid);
    burst.addr = uint64_t(top.o_slice_awaddr);
    burst.beats = int(top.o_slice_awlen) + 1;
    burst.due = kNever;
    writes_.push_back(burst);
    ++writes;
  }
  if (top.o_slice_wvalid && w_ready_) {
    Beat beat;
    bus_bytes(top.o_slice_wdata, beat.data, 32);
    beat.strobe = uint32_t(top.o_slice_wstrb);
    beat.last = top.o_slice_wlast;
    beats_.push_back(beat);
  }
  // W beats follow the AW order
  for (auto& burst : writes_) {
    while (burst.done < burst.beats && !beats_.empty()) {
      const Beat& beat = beats_.front();
      uint64_t offset = (burst.addr & 127) + uint64_t(32 * burst.done);
      for (int b = 0; b < 32; ++b)
        if ((beat.strobe >> b) & 1) {
          burst.data[(offset & ~31ull) + uint64_t(b)] = beat.data[b];
          burst.written[(offset & ~31ull) + uint64_t(b)] = true;
        }
      ++burst.done;
      beats_.pop_front();
      if (burst.done == burst.beats) burst.due = cycle + uint64_t(rng_.range(latency_min, latency_max));
    }
    if (beats_.empty()) break;
  }

  if (r_valid_ && top.o_slice_rready) {
    Burst& burst = reads_[size_t(r_index_)];
    ++burst.done;
    r_valid_ = false;
    if (burst.done == burst.beats) {
      reads_.erase(reads_.begin() + r_index_);
      r_index_ = -1;
    }
  }
  if (b_valid_ && top.o_slice_bready) {
    Burst& burst = writes_[b_index_];
    for (int b = 0; b < 128; ++b)
      if (burst.written[b]) store_.poke((burst.addr & ~127ull) + uint64_t(b), burst.data[b]);
    writes_.erase(writes_.begin() + long(b_index_));
    b_valid_ = false;
  }
}

template <class Top>
void SliceMem::drive(Top& top, uint64_t cycle) {
  ar_ready_ = rng_.chance(ready);
  aw_ready_ = rng_.chance(ready);
  w_ready_ = rng_.chance(ready);
  top.i_slice_arready = ar_ready_;
  top.i_slice_awready = aw_ready_;
  top.i_slice_wready = w_ready_;

  // R: a burst once started runs to its last beat
  if (!r_valid_) {
    if (r_index_ < 0) {
      std::vector<int> ready_reads;
      for (size_t k = 0; k < reads_.size(); ++k)
        if (reads_[k].due <= cycle) ready_reads.push_back(int(k));
      if (!ready_reads.empty()) r_index_ = ready_reads[rng_.next() % ready_reads.size()];
    }
    if (r_index_ >= 0) {
      Burst& burst = reads_[size_t(r_index_)];
      uint8_t data[32];
      uint64_t beat_addr = (burst.addr & ~31ull) + uint64_t(32 * burst.done);
      for (int b = 0; b < 32; ++b) data[b] = store_.peek(beat_addr + uint64_t(b));
      bus_set(top.i_slice_rdata, data, 32);
      top.i_slice_rid = uint8_t(burst.id);
      top.i_slice_rresp = 0;
      top.i_slice_rlast = burst.done + 1 == burst.beats;
      r_valid_ = true;
    }
  }
  top.i_slice_rvalid = r_valid_;

  // B
  if (!b_valid_) {
    for (size_t k = 0; k < writes_.size(); ++k)
      if (writes_[k].done == writes_[k].beats && writes_[k].due <= cycle) {
        b_index_ = k;
        b_valid_ = true;
        top.i_slice_bid = uint8_t(writes_[k].id);
        top.i_slice_bresp = 0;
        break;
      }
  }
  top.i_slice_bvalid = b_valid_;
}

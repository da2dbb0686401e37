#pragma once

#include <array>
#include <deque>
#include <map>
#include <set>
#include <unordered_map>
#include <vector>

#include "common.h"

class Vbzm_top;

// EVENTS SEEN AT THE AXI PORT
class AxiListener {
 public:
  virtual ~AxiListener() = default;
  virtual void on_ar(uint64_t cycle, int id, uint64_t addr, int beats, int scope) = 0;
  virtual void on_r_beat(uint64_t cycle, int id, uint64_t addr, int resp, bool last) = 0;
  virtual void on_aw(uint64_t cycle, int id, uint64_t addr, int beats, int scope) = 0;
  // bytes written to memory, or refused on an error response, reported at the B handshake
  virtual void on_b(uint64_t cycle, int id, uint64_t line, uint64_t aw_cycle, const bool* written,
                    int resp) = 0;
  virtual void on_remote_write(uint64_t cycle, uint64_t addr, uint8_t value, int scope) = 0;
  // a read of the line accepted before `cycle` is still unanswered
  virtual bool read_waiting(uint64_t line, uint64_t cycle) const {
    (void)line;
    (void)cycle;
    return false;
  }
};

struct AxiConfig {
  bool fixed_latency = false;
  int fixed_cycles = 128;  // AR handshake to first R beat, and last W to B
  int latency_min = 40;
  int latency_max = 400;
  int b_latency = -1;  // last W beat to B when not negative, else drawn as for R
  double ar_ready = 0.8;
  double aw_ready = 0.8;
  double w_ready = 0.8;
  double r_gap = 0.0;
  double exokay = 0.05;  // EXOKAY counts as OKAY
  bool interleave = false;  // R beats of different IDs may interleave
  double snapshot = 0.5;  // chance that a burst returns memory as it was at its AR
  double read_error = 0.0;  // per burst, on lines in error_lines
  double write_error = 0.0;  // per burst, on lines in error_lines
  std::set<uint64_t> error_lines;  // random injection only on these lines
  uint64_t corrupt_every = 0;  // testbench self-check: flip a bit of every Nth R beat unseen by the model
};

class AxiMem {
 public:
  AxiMem(Rng& rng, AxiListener& listener) : rng_(rng), listener_(listener) {}

  AxiConfig config;

  void reset();
  void observe(const Vbzm_top& top, uint64_t cycle);
  void drive(Vbzm_top& top, uint64_t cycle);
  void drive_reset(Vbzm_top& top);

  // backing store
  void set_seed(uint64_t seed) { content_seed_ = seed; }
  uint8_t peek(uint64_t addr);
  void poke(uint64_t addr, uint8_t value);
  void remote_write(uint64_t cycle, uint64_t addr, uint8_t value, int scope);

  // directed controls
  void force_read_error(uint64_t line, int resp) { forced_read_error_[line] = resp; }
  // the next burst of the line fails on the beat of the given sector, or on no beat if it has none
  void force_read_error_sector(uint64_t line, int sector, int resp) { forced_read_sector_[line] = {sector, resp}; }
  void force_write_error(uint64_t line, int resp) { forced_write_error_[line] = resp; }
  void hold_line(uint64_t line) { held_lines_.insert(line); }
  void release_line(uint64_t line) { held_lines_.erase(line); }
  void hold_read_id(int id) { held_ids_.insert(id); }
  void hold_write_line(uint64_t line) { hold_b(line); }  // no B until released
  void release_write_line(uint64_t line) { release_b(line); }
  void release_read_id(int id) { held_ids_.erase(id); }
  // Without interleaving, a burst stopped part way also stops every other burst behind it.
  void stop_read_after(int id, int beats) { stopped_ids_[id] = beats; }
  void resume_read(int id) { stopped_ids_.erase(id); }
  void hold_b(uint64_t line) { held_b_lines_.insert(line); }
  void release_b(uint64_t line) { held_b_lines_.erase(line); }

  // statistics
  uint64_t r_beats = 0;
  uint64_t w_beats = 0;
  uint64_t w_empty_beats = 0;  // beats with no strobe bit
  uint64_t ar_count = 0;
  int last_ar_id = -1;
  uint64_t last_ar_addr = 0;
  uint64_t last_ar_cycle = 0;
  int last_ar_beats = 0;
  uint64_t last_rlast_cycle = kNever;
  int last_rlast_id = -1;
  uint64_t last_rlast_addr = 0;
  int last_ar_scope = 0;  // ARUSER
  int max_reads_in_flight = 0;
  uint64_t interleaved_beats = 0;  // R beats sent while another burst was part way through
  uint64_t aw_count = 0;
  uint64_t last_aw_addr = 0;
  uint64_t last_r_beat_cycle = 0;
  uint64_t b_count = 0;  // B handshakes
  uint64_t b_errors = 0;  // B handshakes with SLVERR or DECERR
  uint64_t last_b_line = 0;
  uint64_t last_b_cycle = 0;
  int last_b_resp = 0;
  uint64_t read_errors_injected = 0;  // bursts
  uint64_t write_errors_injected = 0;
  std::map<uint64_t, int> ar_per_line;
  std::map<std::pair<uint64_t, int>, int> ar_per_line_scope;

  int reads_in_flight() const { return int(reads_.size()); }
  int writes_in_flight() const { return int(writes_.size()); }
  bool idle() const { return reads_.empty() && writes_.empty() && w_pending_.empty(); }

 private:
  struct ReadBurst {
    int id;
    uint64_t addr;
    int beats;
    int sent = 0;
    uint64_t ready = 0;
    uint64_t ar_cycle = 0;
    int error_beat = -1;
    int error_resp = kRespOkay;
    uint64_t serial = 0;
    bool snapshot = false;
    std::array<uint8_t, kLineBytes> data{};
  };
  struct ReadPass {
    int first, last;  // sectors of the AR
    uint64_t cycle;
  };
  struct WriteBurst {
    int id;
    uint64_t addr;
    int beats;
    int scope;
    uint64_t aw_cycle;
    int received = 0;
    bool data_done = false;
    uint64_t ready = kNever;
    int resp = kRespOkay;
    bool written[kLineBytes] = {};
    uint8_t data[kLineBytes] = {};
    std::vector<ReadPass> passed;  // reads that passed it before its strobes were known
  };
  struct WBeat {
    uint8_t data[kSectorBytes];
    uint32_t strobe;
    bool last;
  };
  struct ArPayload {
    int id;
    uint64_t addr;
    int len, size, burst, user;
    bool operator!=(const ArPayload& o) const {
      return id != o.id || addr != o.addr || len != o.len || size != o.size || burst != o.burst ||
             user != o.user;
    }
  };

  std::array<uint8_t, kLineBytes>& line_data(uint64_t line);
  int latency();
  bool check_burst(const char* channel, int id, uint64_t addr, int len, int size, int burst);
  void attach_w_beats(uint64_t cycle);
  void check_pass(const WriteBurst& write, const ReadPass& pass);

  Rng& rng_;
  AxiListener& listener_;
  uint64_t content_seed_ = 1;
  std::unordered_map<uint64_t, std::array<uint8_t, kLineBytes>> memory_;

  std::vector<ReadBurst> reads_;
  uint64_t read_serial_ = 0;
  int64_t current_read_ = -1;  // serial of the burst on R
  bool r_valid_ = false;
  int r_resp_ = kRespOkay;
  std::vector<WriteBurst> writes_;  // in AW order
  std::deque<WBeat> w_pending_;  // beats not yet matched to an AW
  int b_current_ = -1;
  bool b_valid_ = false;

  bool ar_ready_ = false, aw_ready_ = false, w_ready_ = false;
  bool ar_stall_ = false, aw_stall_ = false, w_stall_ = false;
  ArPayload ar_last_{}, aw_last_{};
  uint8_t w_last_data_[kSectorBytes] = {};
  uint32_t w_last_strobe_ = 0;
  bool w_last_last_ = false;

  std::map<uint64_t, int> forced_read_error_;
  std::map<uint64_t, std::pair<int, int>> forced_read_sector_;
  std::map<uint64_t, int> forced_write_error_;
  std::set<uint64_t> held_lines_;
  std::set<int> held_ids_;
  std::map<int, int> stopped_ids_;  // beats a burst of this id may send
  std::set<uint64_t> held_b_lines_;
  int64_t last_beat_serial_ = -1;
  bool attribute_reported_ = false;
};

#pragma once

#include <bitset>
#include <deque>
#include <functional>
#include <map>

#include "amo_board.h"
#include "far_mem.h"
#include "slice_mem.h"
#include "slice_port.h"

// The unit alone, with the slice port model, or in front of the real slice.
#ifdef AMO_WITH_SLICE
class Vbzm_amo_slice_tb;
using AmoTop = Vbzm_amo_slice_tb;
constexpr bool kWithSlice = true;
#else
class Vbzm_amo_top;
using AmoTop = Vbzm_amo_top;
constexpr bool kWithSlice = false;
#endif
class VerilatedContext;

constexpr uint64_t kAmoInitSeedMax = 0x7FFFFFFF;  // Verilator takes an int seed

struct AmoOptions {
  std::string test;
  uint64_t seed = 1;
  uint64_t cycles = 200000;  // budget; the run fails past it
  uint64_t init_seed = 0;  // seed of the random initial state; 0 draws one
  std::string coverage_file;
  bool stop_on_error = false;
};

struct AmoRegion {
  bool enable = false;
  int policy = 0;
  uint64_t base = 0;  // first byte of the first page
  uint64_t limit = 0;  // first byte of the last page
};

// An APB access set up in the last cycle of reset, whose access phase starts in cycle 0. PSEL can
// rise earlier in reset, and PENABLE then rises in reset as well when `enable_in_reset` is set.
struct ResetAccess {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  int select_cycles = 1;  // last cycles of reset with PSEL high
  bool enable_in_reset = false;
  bool ready[2] = {};  // o_pready in cycles 0 and 1
  int ended = -1;  // cycle after reset with PENABLE and PREADY high, or -1
  uint32_t rdata = 0;  // o_prdata and o_pslverr in that cycle
  bool slverr = false;
};

class AmoHarness {
 public:
  AmoHarness(const AmoOptions& options, int argc, char** argv);
  ~AmoHarness();

  AmoOptions options;
  Rng rng;
  ByteStore store;
  FarMem far;
  SlicePort slice;  // the unit alone
  SliceMem slice_mem;  // memory behind the real slice
  AmoBoard board;
  uint64_t cycle = 0;
  uint64_t watchdog_cycles = 20000;
  double response_stall = 0.1;  // chance of i_rsp_ready low in a cycle
  bool hung = false;

  // clock and reset
  void tick();
  void run(uint64_t cycles);
  bool reset_unit(int reset_cycles = 4, bool apb_at_start = false, ResetAccess* access = nullptr);
  bool failed() const;
  int rtl_errors() const;  // failed assertions and $error of the RTL

  // registers and the region mirror shared by the unit and the slice model
  uint32_t apb_read(uint32_t addr, bool* slverr = nullptr) { return apb_access(false, false, addr, 0, slverr); }
  void apb_write(uint32_t addr, uint32_t data, bool* slverr = nullptr) { apb_access(false, true, addr, data, slverr); }
  uint32_t slice_apb_read(uint32_t addr) { return apb_access(true, false, addr, 0, nullptr); }
  void slice_apb_write(uint32_t addr, uint32_t data) { apb_access(true, true, addr, data, nullptr); }
  void program_region(int region, uint64_t base, uint64_t limit, int policy, bool enable = true);
  void set_control(bool enable, int default_policy);
  int policy_of(uint64_t addr) const;
  bool irq() const;
  AmoRegion regions[kAmoRegions];
  int default_policy = 0;
  bool enabled = true;

  // request port
  using Generator = std::function<bool(AmoRequest&)>;
  Generator generator;
  bool generate = false;
  int alloc_tag(int id);
  void send(const AmoRequest& req);  // queued ahead of generated traffic
  bool wait_response(int id, int tag, AmoResponse* out = nullptr, uint64_t limit = 20000);
  bool wait_idle(uint64_t limit = 50000);
  bool read_chunk(int id, uint64_t addr, AmoResponse* out, int scope = 0);  // plain read through the unit
  // Reads every word the scoreboard tracks, after an ACQUIRE at `scope` when it is wider than DIE,
  // and checks its final value.
  void check_words_final(int id, int scope = 0);
  size_t queued() const { return directed_.size() + (req_valid_ ? 1 : 0); }
  int outstanding() const { return int(board.pending_count()); }

  // results at the ports
  uint64_t accepted = 0;
  uint64_t responses = 0;
  uint64_t first_ready_cycle = 0;
  std::map<int, uint64_t> accept_cycle;  // by key(id, tag)
  std::map<int, uint64_t> answer_cycle;
  std::map<int, AmoResponse> answers;
  static int key(int id, int tag) { return (id << 8) | tag; }

  // pass-through timing: cycles from upstream acceptance to the first offer at the slice port,
  // and from the slice's first offer of the answer to the first upstream offer, per passed request
  uint64_t pass_requests = 0, pass_request_worst = 0;
  uint64_t pass_answers = 0, pass_answer_worst = 0;

  std::function<void(const AmoRequest&, uint64_t)> accept_hook;
  std::function<void(const AmoResponse&, uint64_t)> response_hook;
  std::function<void(uint64_t)> tick_hook;

 private:
  void observe();
  void drive();
  void drive_request(const AmoRequest& req, bool valid);
  uint32_t apb_access(bool slice_port, bool write, uint32_t addr, uint32_t data, bool* slverr);
  void drive_apb(bool slice_port, bool select, bool enable, bool write, uint32_t addr, uint32_t data);

  VerilatedContext* context_ = nullptr;
  AmoTop* top_ = nullptr;
  bool in_reset_ = false;
  std::deque<AmoRequest> directed_;
  AmoRequest current_;
  bool req_valid_ = false;
  bool rsp_ready_ = false;
  bool rsp_stall_ = false;
  AmoResponse rsp_last_;
  std::bitset<256> tags_[kAmoRequesters];
  uint64_t last_progress_ = 0;
  bool apb_active_ = false;
  bool apb_slice_ = false;
  bool mon_req_waiting_ = false;  // a request offered to the slice and not yet taken
  uint64_t mon_req_offer_ = 0;
  bool mon_rsp_waiting_ = false;  // a slice answer offered and not yet taken
  uint64_t mon_rsp_offer_ = 0;
  uint32_t apb_rdata_ = 0;
  bool apb_slverr_ = false;

  // passed requests by id, in upstream acceptance order, and by slice tag once sent
  struct Passed {
    AmoRequest req;
    uint64_t accept = 0;
  };
  std::map<int, std::deque<Passed>> pass_queue_;
  std::map<int, int> pass_tag_;  // key(id, slice tag) to upstream tag
  std::map<int, uint64_t> pass_offer_;  // key(id, upstream tag) to the slice's offer cycle
  std::map<int, AmoResponse> pass_data_;  // key(id, upstream tag) to the slice's answer of a read
};

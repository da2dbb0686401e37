#pragma once

#include <algorithm>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <unordered_map>
#include <vector>

#include "amo_types.h"

// AXI ENCODINGS
constexpr int kAtopStore = 0x10;
constexpr int kAtopLoad = 0x20;
constexpr int kAtopSwap = 0x30;
constexpr int kAtopCompare = 0x31;
enum AtopOp { kAtopAdd = 0, kAtopClr = 1, kAtopEor = 2, kAtopSet = 3, kAtopSmax = 4, kAtopSmin = 5, kAtopUmax = 6, kAtopUmin = 7 };
enum UserOp { kUserNone = 0, kUserInc = 1, kUserDec = 2, kUserFadd = 3 };
constexpr int kFarIds = 32;
constexpr int kFarMaxOutstanding = 32;

// BACKING STORE
// Memory shared by the far atomics, the slice port model and the remote agent. Untouched bytes
// come from a hash of the seed, so every run starts from different contents.
class ByteStore {
 public:
  void set_seed(uint64_t seed) { seed_ = seed; }
  uint8_t peek(uint64_t addr) const;
  void poke(uint64_t addr, uint8_t value) { bytes_[addr] = value; }
  uint64_t read(uint64_t addr, int bytes) const;
  void write(uint64_t addr, int bytes, uint64_t value);

 private:
  uint64_t seed_ = 1;
  std::unordered_map<uint64_t, uint8_t> bytes_;
};

// ONE PERFORMED AXI ATOMIC
struct FarRecord {
  uint64_t cycle = 0;
  int id = 0;
  uint64_t addr = 0;
  int bytes = 4;
  int atop = 0;
  int user = 0;
  int amo_op = kAmoAdd;  // operation as the unit's encoding
  int amo_type = kTypeU32;
  uint64_t operand = 0;  // after undoing CLR's inversion
  uint64_t compare = 0;
  uint64_t old = 0;
  uint64_t value = 0;  // new value
  int resp = kRespOkay;
};

// PORT CYCLES OF ONE AXI ATOMIC
struct FarCycles {
  uint64_t addr = 0;
  uint64_t aw_valid = kNever;  // first cycle with AWVALID high for this AW
  uint64_t aw = kNever;  // AW handshake
  uint64_t b = kNever;
  uint64_t r = kNever;  // stays kNever for an AtomicStore
  int bresp = kRespOkay;
  int rresp = kRespOkay;
  // handshake of the first response with SLVERR or DECERR, or kNever
  uint64_t first_error() const {
    uint64_t first = kNever;
    if (b != kNever && bresp >= kRespSlvErr) first = b;
    if (r != kNever && rresp >= kRespSlvErr) first = std::min(first, r);
    return first;
  }
};

struct FarConfig {
  int latency_min = 40;
  int latency_max = 400;
  double aw_ready = 0.8;
  int aw_wait = -1;  // AWREADY low in exactly the first aw_wait cycles of each AW; aw_ready rules when negative
  double w_ready = 0.8;
  int b_delay_min = 0, b_delay_max = 6;  // from performing to offering the B
  int r_delay_min = 0, r_delay_max = 6;
  double error_rate = 0.0;  // per transaction, on error_lines (or every line with error_all)
  bool error_all = false;
  std::set<uint64_t> error_lines;
  double decerr_share = 0.5;
  double remote_rate = 0.0;  // chance per cycle of one remote add
  std::vector<std::pair<uint64_t, int>> remote_words;  // address and type
  uint64_t remote_operand_max = 16;
};

// AXI MEMORY WITH ATOMIC TRANSACTIONS
// AW and W are paired in order. A pair is performed after a random latency, in AW order per ID,
// and in any order across IDs. Its B and R then come back in either order, with the responses of
// one ID in AW order.
class FarMem {
 public:
  FarMem(Rng& rng, ByteStore& store) : rng_(rng), store_(store) {}
  FarConfig config;
  std::function<void(const FarRecord&)> on_perform;
  uint64_t rready_from = 0;
  uint64_t trace_addr = ~0ull;  // print the B and R of transactions to this 8-byte word  // cycle 1 after the last reset, from which o_rready must be high
  std::function<void(uint64_t addr, int type, uint64_t operand, uint64_t cycle)> on_remote;

  template <class Top>
  void observe(const Top& top, uint64_t cycle);
  template <class Top>
  void drive(Top& top, uint64_t cycle);
  template <class Top>
  void drive_reset(Top& top);
  void reset();

  // directed controls
  void hold(bool held) { held_ = held; }  // perform nothing while held
  void force_error(uint64_t addr, int resp) { forced_error_[addr] = {resp, resp}; }
  // an AtomicLoad, AtomicSwap or AtomicCompare whose B and R carry different responses
  void force_responses(uint64_t addr, int bresp, int rresp) { forced_error_[addr] = {bresp, rresp}; }

  // statistics
  uint64_t aw_count = 0;
  uint64_t performed = 0;
  uint64_t errors_injected = 0;
  uint64_t remote_adds = 0;
  int outstanding = 0;  // AW taken, not yet fully answered
  int max_outstanding = 0;
  uint64_t outstanding_sum = 0;  // summed per cycle, for the sustained figure
  uint64_t busy_cycles = 0;  // cycles with at least one outstanding
  uint64_t aw_stalls = 0;  // cycles with AWVALID high and AWREADY low
  uint64_t w_stalls = 0;  // cycles with WVALID high and WREADY low
  uint64_t completed = 0;  // transactions with every response taken
  uint64_t latency_sum = 0;  // over those, cycles from the AW handshake to the last response
  uint64_t full_cycles = 0;  // cycles with kFarMaxOutstanding outstanding
  std::vector<FarRecord> log;
  std::vector<FarCycles> port_log;  // every AW from its first valid cycle on, in order

 private:
  struct Txn {
    int id = 0;
    uint64_t addr = 0;
    int size = 0;
    int atop = 0;
    int user = 0;
    uint64_t aw_cycle = 0;
    bool has_data = false;
    uint8_t data[32] = {};
    uint32_t strobe = 0;
    uint64_t due = 0;
    bool performed = false;
    bool b_sent = false;
    bool r_sent = false;
    bool needs_r = false;
    int resp = kRespOkay;  // on the B
    int rresp = kRespOkay;
    size_t port_entry = 0;  // index into port_log
    uint64_t old = 0;
    uint64_t b_at = 0, r_at = 0;
    uint64_t serial = 0;
  };
  struct Beat {
    uint8_t data[32];
    uint32_t strobe;
    bool last;
  };

  bool check_aw(const Txn& txn, int len, int burst, int cache, int prot);
  void pair_w();
  void perform(Txn& txn, uint64_t cycle);
  void remote_step(uint64_t cycle);

  Rng& rng_;
  ByteStore& store_;
  std::deque<Txn> txns_;  // in AW order
  std::deque<Beat> w_waiting_;
  std::map<uint64_t, std::pair<int, int>> forced_error_;  // B and R responses by lane address
  bool held_ = false;
  bool aw_ready_ = false, w_ready_ = false;
  bool aw_open_ = false;  // an AW is valid and not yet taken
  int aw_waited_ = 0;  // its cycles with AWREADY low
  bool b_valid_ = false, r_valid_ = false;
  uint64_t b_serial_ = 0, r_serial_ = 0;  // transaction on B and R
  uint64_t serial_ = 0;
  Txn* find(uint64_t serial);
};

#include "far_mem_impl.h"

#pragma once

#include <bitset>
#include <deque>
#include <functional>
#include <map>
#include <memory>

#include "axi_mem.h"
#include "common.h"
#include "ref_model.h"

class Vbzm_top;
class VerilatedContext;

constexpr uint64_t kInitSeedMax = 0x7FFFFFFF;  // Verilator takes an int seed

struct Options {
  std::string test;
  uint64_t seed = 1;
  uint64_t cycles = 200000;  // budget; the run fails past it
  uint64_t init_seed = 0;  // seed of the random initial state; 0 draws one
  std::string coverage_file;
  bool stop_on_error = false;  // end the test at the first error
  int trace_id = -1;  // print every request and answer of this requester
  uint64_t trace_line = kNever;  // print every request to this line and its answer
  int drop_mix = 0;  // weight of drops in generated traffic whose mix sets none
};

class Harness {
 public:
  Harness(const Options& options, int argc, char** argv);
  ~Harness();

  Options options;
  Rng rng;
  AxiMem* mem = nullptr;
  RefModel model;
  uint64_t cycle = 0;

  // port behaviour
  double request_idle = 0.2;  // chance of a bubble before a generated request
  double response_stall = 0.2;  // chance of i_rsp_ready low in a cycle
  uint64_t watchdog_cycles = 20000;

  // clock and reset
  void tick();
  void run(uint64_t cycles);
  bool reset_slice(int reset_cycles = 8, const std::vector<Request>& first = {});

  // APB access whose setup phase is driven in the last cycles of the next reset and whose
  // access phase is held after it until PREADY. The results are filled in by reset_slice.
  struct ApbInReset {
    bool valid = false;
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    int setup_cycles = 2;  // reset cycles with the setup phase on the bus
    int wait_cycles = -1;  // cycles after reset with PREADY low in the access phase
    uint32_t rdata = 0;
    bool slverr = false;
  };
  ApbInReset apb_in_reset;
  bool failed() const;
  bool stop() const { return hung || (Log::get().errors() > 0 && options.stop_on_error); }
  bool hung = false;

  // registers
  uint32_t apb_read(uint32_t addr, bool* slverr = nullptr);
  void apb_write(uint32_t addr, uint32_t data, bool* slverr = nullptr);
  void program_region(int region, uint64_t base, uint64_t limit, int policy, bool enable = true);
  uint64_t read_counter64(uint32_t lo_addr);

  // request port
  using Generator = std::function<bool(Request&)>;
  Generator generator;
  bool generate = false;
  int alloc_tag(int id);
  bool tag_free(int id, int tag) const { return !tags_[id].test(size_t(tag)); }
  Request& send(const Request& req);  // queued ahead of generated traffic
  bool wait_response(int id, int tag, Response* out = nullptr, uint64_t limit = 100000);
  bool wait_idle(uint64_t limit = 100000);  // nothing queued, outstanding or in flight below
  bool drain(uint64_t limit = 100000);
  int outstanding(int id) const { return outstanding_[id]; }
  bool acquire_open(int id) const { return acquire_open_[id]; }
  size_t queued() const { return directed_.size() + (req_valid_ ? 1 : 0); }

  // results seen at the ports
  uint64_t accepted = 0;
  uint64_t responses = 0;
  uint64_t first_ready_cycle = 0;
  uint64_t last_accept_cycle = 0;
  std::map<int, uint64_t> accept_cycle;  // by id and tag, for directed checks
  std::map<int, Response> answers;  // by id and tag, for directed checks
  std::map<int, uint64_t> answer_cycle;
  static int key(int id, int tag) { return (id << 8) | tag; }

  // test hooks, called with the cycle of the event
  std::function<void(const Request&, uint64_t)> accept_hook;
  std::function<void(const Response&, uint64_t)> response_hook;
  std::function<void(uint64_t)> tick_hook;  // after every edge, with the cycle just ended

  // APB access phase seen at the port, whoever drives it
  struct ApbAccess {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
  };
  std::function<void(const ApbAccess&, uint64_t)> apb_hook;

 private:
  void observe();
  void drive();
  void drive_request(const Request& req, bool valid);
  void clear_port_state();
  void finish_apb_in_reset();
  void cover_config_change(uint32_t addr, uint32_t data);

  VerilatedContext* context_ = nullptr;
  Vbzm_top* top_ = nullptr;
  bool in_reset_ = false;
  bool reset_in_traffic_ = false;  // the last reset came with transfers in flight

  std::deque<Request> directed_;
  Request current_;
  bool req_valid_ = false;
  bool rsp_ready_ = false;
  bool rsp_stall_ = false;
  Response rsp_last_;
  int outstanding_[kRequesters] = {};
  bool acquire_open_[kRequesters] = {};
  std::bitset<256> tags_[kRequesters];
  std::map<int, bool> traced_;  // id and tag of traced requests
  uint64_t last_progress_ = 0;

  // APB access in progress
  int apb_phase_ = 0;  // 0 idle, 1 setup, 2 access, 3 access waiting for PREADY
  bool apb_write_ = false;
  uint32_t apb_addr_ = 0, apb_wdata_ = 0, apb_rdata_ = 0;
  bool apb_slverr_ = false;
};

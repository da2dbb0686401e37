#pragma once

#include <functional>
#include <map>
#include <vector>

#include "amo_harness.h"

// ADDRESS MAP OF THE TESTS
// One 64 KiB region of each policy; the default policy is write-back.
constexpr uint64_t kRegionBase[4] = {0x100000, 0x200000, 0x300000, 0x400000};
constexpr uint64_t kRegionSize = 0x10000;
constexpr int kPolicyWriteBack = 0, kPolicyWriteThrough = 1, kPolicyStreaming = 2, kPolicyUncached = 3;
constexpr int kRequesterIds = 63;  // 0 to 62, since 63 is the unit's own id

bool far_placed(int policy, int scope);
void setup(AmoHarness& h);  // reset, then program_regions
void ready_setup(AmoHarness& h);  // setup, with answers taken at once and the slice port always ready
// ready_setup, with the slice answering in fixed time and memory after 20 cycles without backpressure
void rules_setup(AmoHarness& h);
void program_regions(AmoHarness& h);
void figure(const char* name, double value, const char* relation, double target, bool met);
int free_id(AmoHarness& h);
uint64_t lane_mask(int type, int lane);
AmoRequest atomic(int op, int amo_op, int type, uint64_t addr, uint64_t mask, int scope, int sem, int id, int tag);
AmoRequest plain(int op, uint64_t addr, uint64_t mask, int scope, int id, int tag);  // read, write or fence
AmoResponse one(AmoHarness& h, AmoRequest req);
AmoResponse add_one(AmoHarness& h, int id, uint64_t addr, uint64_t operand, int scope, int sem = kSemRelaxed,
                    int op = kReqAtomic);
AmoRequest far_reduce(AmoHarness& h, uint64_t addr, int id);  // one-lane REDUCE ADD of 1 at DIE, not yet sent
uint32_t old_value(const AmoResponse& rsp, uint64_t addr);

// PORT EVENTS
constexpr int64_t kNotSeen = -1;
int64_t accepted(AmoHarness& h, const AmoRequest& req);  // cycle of acceptance, or kNotSeen
// Ticks until `done` holds. False when the unit hangs, or with an error after `limit` cycles.
bool run_until(AmoHarness& h, const std::function<bool()>& done, uint64_t limit, const char* what);

// RANDOM ATOMIC TRAFFIC
struct Mix {
  uint64_t base = kRegionBase[0];
  int chunks = 4;
  int scope = 0;
  double reduce = 0.3;
  double release = 0.1;
  double acquire = 0.1;
  double plain = 0.0;  // plain reads and writes of bytes outside the atomic lanes
  int max_outstanding = 4;
  bool wide_types = true;
};

bool random_atomic(AmoHarness& h, const Mix& mix, AmoRequest& req);
void random_run(AmoHarness& h, const Mix& mix, uint64_t cycles);

// FAR EVENTS AND SCHEDULED ACTIONS
// Records the AW handshake and the last response of every AXI atomic, runs actions in the cycle
// they are scheduled for, and gives the counter values the Registers section allows.
class Events {
 public:
  explicit Events(AmoHarness& h);
  ~Events();

  std::vector<uint64_t> aw, done;

  void at(uint64_t cycle, std::function<void()> action);
  // a request sent by an action of cycle c is offered in cycle c+1
  void send_at(uint64_t offer, const AmoRequest& req);

  bool tick_to(uint64_t cycle);
  bool write_at(uint64_t access, uint32_t addr, uint32_t data);
  bool clear_at(uint64_t access);
  void clear_now() { clear_at(h_.cycle + 1); }

  // events from the last clear on that a read set up in `setup` shows
  uint64_t count(const std::vector<uint64_t>& events, uint64_t setup) const;
  uint64_t pending(uint64_t setup) const;

  bool check(uint32_t addr, const char* name, uint64_t expected, const char* when);
  int checks = 0;

 private:
  void sample(uint64_t cycle);
  AmoHarness& h_;
  uint64_t aw_, done_;
  uint64_t cleared_ = 0;
  std::multimap<uint64_t, std::function<void()>> actions_;
};

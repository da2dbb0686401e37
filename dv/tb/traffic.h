#pragma once

#include <functional>
#include <vector>

#include "harness.h"

// ADDRESS MAP OF THE TESTS
constexpr uint64_t kRegionSpan = 0x100000;  // 1 MiB, so 32 lines of one region share a set
constexpr uint64_t kWbBase = 0x000000100000ull;
constexpr uint64_t kWtBase = 0x000000200000ull;
constexpr uint64_t kStreamBase = 0x000000300000ull;
constexpr uint64_t kUcBase = 0x000000400000ull;
constexpr uint64_t kHighBase = 0x7A5500000000ull;  // write-through, exercises BASE_HI
// Held write-through writes that take the 16 write buffer entries and the 32 replay queue
// places open to port requests, so that only the places kept for acquires stay free.
constexpr int kQueueFillWrites = 16 + 32;

uint64_t policy_base(int policy);
void standard_setup(Harness& h, int mode = kModeScoped, int default_policy = kPolicyWb);

struct Pool {
  std::vector<uint64_t> local;  // lines read and written through the slice
  std::vector<uint64_t> remote;  // lines written by the remote writers only
};

// Lines of the given policy in `sets` sets, at most 16 a set unless `per_set` says more.
void add_lines(Harness& h, Pool& pool, uint64_t base, int lines, int sets, bool remote, int first_set = 0);

struct TrafficMix {
  int read = 45;
  int write = 35;
  int acquire = 10;
  int release = 10;
  int drop = 0;  // 0 takes +drop_mix
  double bad = 0.02;
  double partial = 0.5;  // writes with a partial mask
  int max_outstanding = 4;
  int requesters = kRequesters;
  int scope_max = kScopeSystem;
  bool sector_reads = false;  // one 32 B sector per read
};

class RandomTraffic {
 public:
  RandomTraffic(Harness& h, const Pool& pool, const TrafficMix& mix) : h_(h), pool_(pool), mix_(mix) {
    if (mix_.drop == 0) mix_.drop = h.options.drop_mix;
  }
  bool next(Request& req);
  void attach() {
    h_.generator = [this](Request& req) { return next(req); };
  }
  uint64_t random_mask(bool partial);

 private:
  Harness& h_;
  const Pool& pool_;
  TrafficMix mix_;
};

// Writes a few bytes of a remote line straight into memory, released at device or system scope.
void remote_write(Harness& h, const Pool& pool);

Request make_request(int op, int scope, uint64_t addr, uint64_t mask, int id, int tag);
void fill_random(Harness& h, Request& req);

// Runs generated traffic for `cycles`, with remote writes at the given rate, then drains.
void run_traffic(Harness& h, const Pool& pool, uint64_t cycles, double remote_rate);
void check_counters(Harness& h, uint64_t r_beats_base, uint64_t w_beats_base);

// Generated traffic for a random stretch of cycles, then a reset of 1 to 20 cycles with `first`
// waiting at the request port. Returns false when the run has stopped.
bool reset_under_traffic(Harness& h, const Pool& pool, int min_cycles, int max_cycles,
                         const std::vector<Request>& first, const TrafficMix& mix = TrafficMix());
// The request waiting at reset end must be accepted in the first ready cycle.
void check_first_accept(Harness& h, const Request& req);

// Queues one request ahead of generated traffic and returns its tag.
int post(Harness& h, int op, int scope, uint64_t addr, uint64_t mask, int id, const uint8_t* data = nullptr);
void memory_chunk(Harness& h, uint64_t addr, uint8_t* out);  // the 64 B chunk in memory now
bool wait_ar(Harness& h, uint64_t count, uint64_t limit = 2000);  // until `count` AXI reads were seen
bool answered(Harness& h, int id, int tag);

// Sends one request and waits for its answer.
Response transact(Harness& h, int op, int scope, uint64_t addr, uint64_t mask, int id,
                  const uint8_t* data = nullptr);
void expect_error(const Response& rsp, bool error, const char* what);
void expect_bytes(const Response& rsp, uint64_t mask, const uint8_t* expected, const char* what);

// Shared steps of the directed tests
Response result(Harness& h, int id, int tag);  // waits for the answer of (id, tag)
void random_chunk(Harness& h, uint8_t* data);
void memory_line(Harness& h, uint64_t line, uint8_t* out);  // the line in memory now
// Writes every byte of a remote line with a value that differs from memory, released at `scope`.
void remote_line(Harness& h, uint64_t line, int scope, uint8_t* written);
// Ticks until the next AR of `line` and returns its id, or -1 after `limit` cycles.
int wait_line_ar(Harness& h, uint64_t line, uint64_t limit = 2000);
// Ticks until `done` holds. False when the run stops, or with an error after `limit` cycles.
bool wait_for(Harness& h, const std::function<bool()>& done, uint64_t limit, const char* what);
// Posts a full-mask write of `line` whose B memory holds, and returns its tag.
int post_held_write(Harness& h, uint64_t line, int scope, int id);
// Writes a whole chunk of each of `lines` lines from `base`, chunk 0 and 1 in turn, through the
// first requester of each of the first `groups` groups in turn, then drains.
void write_dirty_lines(Harness& h, uint64_t base, int lines, int groups);
// Reads CTRL.CLEAN_BUSY every `step` cycles. False when it is still set `limit` cycles on.
bool wait_walk_end(Harness& h, uint64_t limit, uint64_t step = 20);
// Tick until (id, tag) is accepted or answered. False when the run stops or `limit` passes.
bool wait_accepted(Harness& h, int id, int tag, uint64_t limit);
bool wait_answered(Harness& h, int id, int tag, uint64_t limit);
// Memory takes every address and write beat at once and answers OKAY to exclusives
void fast_slave(Harness& h);
// standard_setup with fast_slave, the response port never stalled and memory answering in a
// fixed `cycles`
void fixed_memory_setup(Harness& h, int cycles);
// Sixteen write-through writes with their Bs held, so every write buffer entry is busy.
std::vector<uint64_t> fill_write_buffer(Harness& h, uint64_t first_line);

// FENCE ANSWER TIMING
// A DEVICE read of `line` (id 9) whose fill memory holds, then a DEVICE acquire (id 13) taken
// behind it. False with an error when the port does not take the acquire.
bool acquire_behind_held_fill(Harness& h, uint64_t line, int& read, int& acquire);
// Cycles of the fence answers taken since watch_fence_answers
extern std::vector<uint64_t> fence_answers;
void watch_fence_answers(Harness& h);
// fixed_memory_setup at `cycles` with requests back to back and the fence answers watched
void acquire_bound_setup(Harness& h, int cycles = 20);
// Cycles from acceptance to answer, leaving out those in which another fence answer is taken.
// The fence tests keep i_rsp_ready high, so those are the only cycles left out.
uint64_t counted_delay(Harness& h, int key);

#pragma once

#include <bitset>
#include <map>
#include <memory>
#include <set>
#include <unordered_map>
#include <vector>

#include "axi_mem.h"
#include "common.h"
#include "regs.h"

// REGISTER MIRROR
struct RegionModel {
  bool enable = false;
  int policy = kPolicyWb;
  uint64_t base_page = 0;  // address bits 47:12
  uint64_t limit_page = 0;
  uint32_t staged_base_lo = 0, staged_base_hi = 0, staged_limit_lo = 0, staged_limit_hi = 0;
};

// ONE WRITTEN VALUE OF ONE BYTE
struct Version {
  uint8_t value = 0;
  int writer = -1;  // requester, -1 for the base value, -2 for a remote writer
  uint64_t accept = 0;  // acceptance (local) or write cycle (remote)
  uint64_t ack = 0;  // answer cycle, kNever while the write is outstanding
  bool ok = true;  // answered without error
  int release_scope = kScopeDie;  // remote writes only
  uint64_t serial = 0;
};

// A drop answered at `answer`, accepted at `accept`, of the sectors in `sectors`.
struct DropRecord {
  uint64_t accept = 0;
  uint64_t answer = 0;
  int sectors = 0;
};

struct LineState {
  bool remote = false;  // written by the remote writers only
  bool err_possible = false;  // a fill of the line returned an error
  bool relaxed = false;  // a write of the line was lost, so no lower bound is checked
  uint64_t fwt_since = kNever;
  uint64_t fwt_until = kNever;
  uint64_t poison_since[kSectors] = {kNever, kNever, kNever, kNever};  // a failed fill fetched it
  std::vector<Version> bytes[kLineBytes];
  std::vector<DropRecord> drops;
};

struct ArRecord {
  int id = 0;
  uint64_t line = 0;
  int first_sector = 0;
  int sectors = 0;
  int scope = 0;
  uint64_t cycle = 0;
  uint64_t done = kNever;
  bool error = false;
  bool slverr = false;
};

// A read byte that only writes still outstanding at the read's answer explain. It fails once
// every one of them is answered with an error.
struct ReadClaim {
  int id = 0;
  int tag = 0;
  uint64_t addr = 0;
  uint8_t value = 0;
  uint64_t answer = 0;
  int open = 0;  // candidate writes not yet answered
};

struct CountedWrite {
  uint64_t accept = 0;
  uint64_t addr = 0;
  uint64_t mask = 0;
  bool uncertain = false;
};

class RefModel : public AxiListener {
 public:
  explicit RefModel(AxiMem*& mem) : mem_(mem) {}

  // configuration mirror
  int merge_mode = kModeScoped;
  int default_policy = kPolicyWb;
  uint32_t fair_period = 512;
  uint32_t irq_enable = 0;
  RegionModel regions[kRegions];
  uint64_t last_config_change = 0;
  int policy_of(uint64_t addr) const;
  void note_register_write(uint32_t addr, uint32_t data, uint64_t cycle);
  bool register_readback(uint32_t addr, uint32_t& expected, uint32_t& mask) const;

  // address pool
  void track_line(uint64_t line, bool remote);
  bool tracked(uint64_t line) const { return lines_.count(line) != 0; }
  LineState& line_state(uint64_t line) { return lines_.at(line); }

  // requests and responses
  void on_accept(const Request& req, uint64_t cycle);
  void on_response(const Response& rsp, uint64_t cycle);
  bool pending(int id, int tag) const { return pending_.count(key(id, tag)) != 0; }
  size_t pending_count() const { return pending_.size(); }
  void reset(uint64_t cycle);
  void fwt_cleared(uint64_t cycle);
  void prune(uint64_t cycle);
  void end_of_test_checks();

  // Whether a read at `scope` by `id`, accepted now and answered at `answer`, may return `value`
  // for a byte of a remote line. Tests use it to check the scoreboard's own rule.
  bool remote_read_allowed(uint64_t addr, uint8_t value, int id, int scope, uint64_t answer) const;
  // A local line becomes a remote one once the slice holds none of its writes.
  void hand_over(uint64_t line) { lines_.at(line).remote = true; }

  // AXI events
  void on_ar(uint64_t cycle, int id, uint64_t addr, int beats, int scope) override;
  void on_r_beat(uint64_t cycle, int id, uint64_t addr, int resp, bool last) override;
  void on_aw(uint64_t cycle, int id, uint64_t addr, int beats, int scope) override;
  void on_b(uint64_t cycle, int id, uint64_t line, uint64_t aw_cycle, const bool* written,
            int resp) override;
  void on_remote_write(uint64_t cycle, uint64_t addr, uint8_t value, int scope) override;
  bool read_waiting(uint64_t line, uint64_t cycle) const override;

  // expected counter values since the last counter clear
  uint64_t fill_error_bursts = 0;
  uint64_t write_error_bursts = 0;
  uint64_t ar_in_flight() const { return ar_inflight_.size(); }

  // results
  uint64_t responses = 0;
  uint64_t bytes_checked = 0;
  uint64_t bytes_unchecked = 0;
  uint64_t read_errors_seen = 0;
  uint64_t write_errors_seen = 0;
  uint64_t claims_made = 0;  // read bytes that waited for the answer of their write
  uint64_t claims_failed = 0;
  uint64_t acquires_checked = 0;
  uint64_t releases_checked = 0;
  uint64_t drops_checked = 0;
  uint64_t acquire_wait_cycles = 0;
  bool check_release_order = true;
  bool verbose = false;  // print AXI writes and their responses
  bool expect_no_aw = false;  // no eviction can happen in the test's address pool, and no drop is sent

 private:
  struct Pending {
    Request req;
    uint64_t accept = 0;
    bool bad = false;
    int policy = kPolicyWb;
    bool policy_uncertain = false;
    uint64_t serial = 0;
    uint64_t acquire_accept[3] = {0, 0, 0};
    std::vector<std::shared_ptr<ArRecord>> waits;
    bool wait_all = false;  // conservative at acceptance, or a DIE acquire
    std::vector<CountedWrite> writes;
    std::vector<uint64_t> drops;  // release: serials of the drops it counts
  };
  struct RequesterState {
    uint64_t acquire_accept[3] = {0, 0, 0};  // last answered acquire per scope
    std::vector<CountedWrite> counted;
    std::vector<int> releases;  // outstanding release tags in acceptance order
    std::vector<uint64_t> drops;  // serials of drops that no release has counted yet
  };

  static int key(int id, int tag) { return (id << 8) | tag; }
  bool bad_request(const Request& req) const;
  void check_read(const Pending& p, const Response& rsp, uint64_t cycle);
  void finish_write(const Pending& p, const Response& rsp, uint64_t cycle);
  void check_acquire(const Pending& p, const Response& rsp, uint64_t cycle);
  void check_release(const Pending& p, const Response& rsp, uint64_t cycle);
  void check_drop(const Pending& p, const Response& rsp, uint64_t cycle);
  bool error_allowed(uint64_t line, uint64_t accept) const;
  void settle_claims(uint64_t serial, bool ok, uint64_t cycle);
  static bool binds(const Version& v, uint64_t accept, int group);
  static uint64_t remote_floor(const std::vector<Version>& versions, const uint64_t* acquire_accept,
                               int read_scope);

  AxiMem*& mem_;
  std::map<uint64_t, LineState> lines_;
  std::set<uint64_t> lines_written_;
  std::unordered_map<int, Pending> pending_;
  RequesterState requesters_[kRequesters];
  std::map<int, std::shared_ptr<ArRecord>> ar_inflight_;
  std::unordered_map<uint64_t, uint64_t> byte_written_aw_;  // newest AW cycle per byte with a B
  std::unordered_map<uint64_t, uint64_t> byte_b_error_;  // last B error cycle per byte
  uint64_t serial_ = 0;
  std::unordered_map<uint64_t, bool> drops_answered_;  // serial to error
  uint64_t drops_accepted_ = 0;  // a drop writes back dirty sectors, so AXI writes are expected
  std::unordered_map<uint64_t, ReadClaim> claims_;
  std::unordered_map<uint64_t, std::vector<uint64_t>> claims_by_write_;  // write serial to claims
  uint64_t next_claim_ = 0;
};

#pragma once

#include <deque>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "amo_types.h"
#include "far_mem.h"

struct SliceConfig {
  double req_ready = 0.9;
  double rsp_stall = 0.0;  // chance of holding a response back one more cycle
  int latency_min = 2;  // acceptance to effect
  int latency_max = 24;
  int answer_delay_max = 4;  // effect to answer
  int memory_min = 40;  // write to its B
  int memory_max = 400;
  bool fixed = false;  // every request takes latency_min, answered at once, in order
  double read_error = 0.0;  // per read of a line in error_lines
  uint8_t read_error_data = 0;  // every data byte of a read answered with error
  int fetch_errors = 0;  // the unit's next fetches of lines in error_lines that fail, besides read_error
  double write_error = 0.0;  // per memory write of a line in error_lines
  double drop_error = 0.0;  // per DROP of a line in error_lines
  std::set<uint64_t> error_lines;
  int own_id = kAmoOwnIdDefault;
  std::map<uint64_t, int> line_delay;  // extra latency of passed requests to a line
};

// MODEL OF THE SLICE BEHIND THE UNIT
// Requests of one group to one line take effect in acceptance order; across groups and lines they
// take effect in any order after a random latency, and each is answered after its effect. The
// slice's contents are a cache of sectors over the shared memory. Write-through writes, and dirty
// bytes of dropped sectors, reach memory after a random latency; a DROP and a RELEASE are answered
// only once the writes they wait for are in memory.
class SlicePort {
 public:
  SlicePort(Rng& rng, ByteStore& store) : rng_(rng), store_(store) {}
  SliceConfig config;
  std::function<int(uint64_t addr)> policy_of;  // region policy of the slice's table
  // every accepted request, with the cycle it was first offered
  std::function<void(const AmoRequest&, uint64_t)> on_request;
  // every answer taken by the unit, with the cycle it was first offered
  std::function<void(const AmoRequest&, const AmoResponse&, uint64_t)> on_answer;

  template <class Top>
  void observe(const Top& top, uint64_t cycle);
  template <class Top>
  void drive(Top& top, uint64_t cycle);
  template <class Top>
  void drive_reset(Top& top);
  void reset();

  // In front of the real slice the same checks of the unit's requests run on the monitored port.
  void monitor_request(const AmoRequest& req, uint64_t offered);
  void monitor_answer(int id, int tag, bool error, uint64_t offered);

  uint8_t view(uint64_t addr) const;  // what a read of the slice returns now
  uint8_t memory_view(uint64_t addr) const;  // memory with the slice's writes still on their way
  void hold(bool held) { held_ = held; }  // nothing takes effect while held
  bool idle() const { return requests_.empty() && writes_.empty() && answers_.empty(); }
  bool drop_answered(uint64_t chunk) const;  // no own fetch or write since the chunk's last drop
  int releases_outstanding(int id) const;
  // Writes every dirty sector that `leaves` selects to memory, as the slice's clean walk does
  // when a region leaves write-back.
  void clean_walk(const std::function<bool(uint64_t)>& leaves, uint64_t cycle);

  // every request and answer at the port, in order, for directed checks
  struct Event {
    AmoRequest req;
    bool answer = false;
    bool error = false;
    uint64_t cycle = 0;
  };
  std::vector<Event> events;
  bool keep_events = false;

  // statistics
  uint64_t accepted = 0;
  uint64_t own_fetches = 0, own_writes = 0, own_drops = 0, own_releases = 0;
  uint64_t passed = 0;
  uint64_t stalled_cycles = 0;  // valid offered and ready low
  std::map<uint64_t, uint64_t> accept_cycle;  // by id and tag

 private:
  struct Entry {
    AmoRequest req;
    uint64_t accept = 0;
    uint64_t due = 0;
    int policy = 0;
    bool done = false;  // effect taken
    std::vector<uint64_t> waits;  // memory write serials it waits for (DROP, RELEASE)
    bool error = false;
    uint64_t serial = 0;
  };
  struct MemWrite {
    uint64_t serial = 0;
    int id = 0;
    uint64_t line = 0;
    uint64_t due = 0;
    std::map<uint64_t, uint8_t> bytes;
    bool error = false;
  };
  struct Sector {
    uint8_t data[32] = {};
    uint32_t dirty = 0;
  };

  void accept(const AmoRequest& req, uint64_t cycle);
  void take_effect(Entry& entry, uint64_t cycle);
  bool blocked(const Entry& entry) const;
  uint64_t write_memory(int id, uint64_t line, std::map<uint64_t, uint8_t> bytes, uint64_t cycle);
  void check_own(const AmoRequest& req);
  void step(uint64_t cycle);
  bool offered_ = false;
  uint64_t offer_start_ = 0;
  uint64_t offer_cycle_ = 0;
  AmoRequest offer_;
  std::set<int> pool_tags_;
  std::map<int, int> releases_;  // outstanding per id
  std::multimap<uint64_t, AmoRequest> monitored_;  // by id and tag, oldest first

  Rng& rng_;
  ByteStore& store_;
  std::deque<Entry> requests_;  // in acceptance order
  std::deque<MemWrite> writes_;
  std::map<uint64_t, Sector> cache_;  // by sector address
  std::deque<std::pair<AmoRequest, AmoResponse>> answers_;
  std::map<uint64_t, bool> chunk_clean_;  // chunk: dropped with no own access since
  bool held_ = false;
  bool ready_ = false;
  bool rsp_valid_ = false;
  uint64_t serial_ = 0;
  uint64_t write_serial_ = 0;
};

#include "slice_port_impl.h"

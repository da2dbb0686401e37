#include <algorithm>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kLowSector = 0x00000000FFFFFFFFull;
constexpr uint64_t kHighSector = 0xFFFFFFFF00000000ull;
constexpr uint64_t kStopWindow = 200;  // cycles the older fill is stopped after its first beat

struct Burst {
  int id = 0;
  uint64_t line = 0;
  int scope = 0;
  int beats = 0;
  uint64_t addr = 0;
  uint64_t ar = 0;
  uint64_t last = kNever;
  bool error = false;  // an error was forced on it
  int older = -1;  // index of a burst of the line in flight at its AR
  int newer = -1;  // index of the first burst of the line issued while it was in flight
};

// AXI reads seen at the port, sampled after every clock edge. At most one AR and one R beat
// pass in a cycle, so the memory model's last-event fields are enough.
class ReadTrace {
 public:
  explicit ReadTrace(Harness& h) : h_(h) {
    seen_ar_ = h.mem->ar_count;
    seen_beats_ = h.mem->r_beats;
    h.tick_hook = [this](uint64_t cycle) { sample(cycle); };
  }
  ~ReadTrace() { h_.tick_hook = nullptr; }

  std::vector<Burst> bursts;
  std::vector<uint64_t> beat_cycles;
  std::set<uint64_t> error_armed;  // lines whose next AR carries a forced SLVERR
  std::function<void(int)> on_ar;  // called with the index of every new burst

  void arm_error(uint64_t line) {
    h_.mem->force_read_error(line, kRespSlvErr);
    error_armed.insert(line);
  }

  // First burst of `line` at index `from` or later, or -1.
  int find(uint64_t line, size_t from = 0) const {
    for (size_t i = from; i < bursts.size(); ++i)
      if (bursts[i].line == line) return int(i);
    return -1;
  }

  bool in_flight(int index) const { return bursts[size_t(index)].last == kNever; }

 private:
  void sample(uint64_t cycle) {
    if (h_.mem->ar_count != seen_ar_) {
      seen_ar_ = h_.mem->ar_count;
      Burst burst;
      burst.id = h_.mem->last_ar_id;
      burst.addr = h_.mem->last_ar_addr;
      burst.line = line_of(burst.addr);
      burst.scope = h_.mem->last_ar_scope;
      burst.beats = h_.mem->last_ar_beats;
      burst.ar = h_.mem->last_ar_cycle;
      burst.error = error_armed.erase(burst.line) != 0;
      int index = int(bursts.size());
      for (size_t i = 0; i < bursts.size(); ++i) {
        Burst& other = bursts[i];
        if (other.line != burst.line || other.last != kNever) continue;
        if (burst.older < 0) burst.older = int(i);
        if (other.newer < 0) other.newer = index;
      }
      open_[burst.id] = index;
      bursts.push_back(burst);
      if (on_ar) on_ar(index);
    }
    if (h_.mem->r_beats != seen_beats_) {
      seen_beats_ = h_.mem->r_beats;
      beat_cycles.push_back(cycle);
      if (h_.mem->last_rlast_cycle == cycle) {
        auto it = open_.find(h_.mem->last_rlast_id);
        if (it != open_.end()) {
          bursts[size_t(it->second)].last = cycle;
          open_.erase(it);
        }
      }
    }
  }

  Harness& h_;
  uint64_t seen_ar_ = 0, seen_beats_ = 0;
  std::map<int, int> open_;  // ARID to burst index
};

// Ticks until the trace holds a burst of `line` at index `from` or later; returns it or -1.
int wait_burst(Harness& h, const ReadTrace& trace, uint64_t line, size_t from, uint64_t limit) {
  for (uint64_t start = h.cycle; h.cycle - start <= limit && !h.stop(); h.tick()) {
    int index = trace.find(line, from);
    if (index >= 0) return index;
  }
  return -1;
}

// Reads 32 further write-back lines of the set of `line` at DIE, so the line is evicted.
void evict_set(Harness& h, uint64_t line, int id) {
  for (int k = 1; k <= 32 && !h.stop(); ++k) {
    uint64_t other = line + uint64_t(k) * kSets;
    h.model.track_line(other, false);
    transact(h, kOpRead, kScopeDie, line_addr(other), ~0ull, id);
  }
  h.drain();
}

void expect_memory(Harness& h, uint64_t line, const uint8_t* expected, const char* what) {
  for (int i = 0; i < kLineBytes; ++i)
    if (h.mem->peek(line_addr(line) + uint64_t(i)) != expected[i]) {
      TB_ERROR("%s: memory byte %d of line %llx is %02x, expected %02x", what, i, (unsigned long long)line,
               h.mem->peek(line_addr(line) + uint64_t(i)), expected[i]);
      return;
    }
}

// The older entry: a DIE read of `addr`, whose 4-beat fill is held and then stopped after its
// first beat. Returns the trace index of its burst, or -1.
int start_older(Harness& h, ReadTrace& trace, uint64_t addr, uint64_t mask, int id, int* tag) {
  size_t from = trace.bursts.size();
  *tag = post(h, kOpRead, kScopeDie, addr, mask, id);
  int index = wait_burst(h, trace, line_of(addr), from, 2000);
  if (index < 0) {
    TB_ERROR("no AR for the DIE read of %llx", (unsigned long long)addr);
    return -1;
  }
  const Burst& burst = trace.bursts[size_t(index)];
  h.mem->hold_read_id(burst.id);
  h.mem->stop_read_after(burst.id, 1);
  if (burst.scope != kScopeDie) TB_ERROR("DIE read issued with ARUSER %d", burst.scope);
  return index;
}

// Lets the older burst's first beat out and posts the wide read `delay` cycles from the release,
// so the read is accepted about `delay` cycles after that beat. Returns the beat cycle.
uint64_t release_and_post(Harness& h, ReadTrace& trace, int older_id, int delay, const Request& wide) {
  size_t beats = trace.beat_cycles.size();
  uint64_t beat = kNever;
  bool posted = false;
  for (int step = 0; (!posted || beat == kNever) && step < 60 && !h.stop(); ++step) {
    if (step == std::max(0, -delay)) h.mem->release_read_id(older_id);
    if (step == std::max(0, delay)) {
      h.send(wide);
      posted = true;
    }
    h.tick();
    if (beat == kNever && trace.beat_cycles.size() > beats) beat = trace.beat_cycles[beats];
  }
  if (beat == kNever) TB_ERROR("the DIE fill's first beat did not arrive");
  return beat;
}

// Checks that the wide read issued its own AR while the older burst was stopped, then lets the
// older burst finish. Returns the index of the wide burst, or -1.
int expect_early_ar(Harness& h, ReadTrace& trace, int older, int scope, uint64_t accept, const char* what) {
  uint64_t line = trace.bursts[size_t(older)].line;
  int older_id = trace.bursts[size_t(older)].id;
  int wide = -1;
  for (uint64_t start = h.cycle; h.cycle - start < kStopWindow && wide < 0 && !h.stop(); h.tick())
    wide = trace.find(line, size_t(older) + 1);
  h.mem->resume_read(older_id);
  if (wide < 0) {
    wide = wait_burst(h, trace, line, size_t(older) + 1, 2000);
    if (wide < 0) {
      TB_ERROR("%s: no AR of the line for the %s read", what, scope_name(scope));
      return -1;
    }
  }
  const Burst& burst = trace.bursts[size_t(wide)];
  while (trace.in_flight(older) && !h.stop()) h.tick();
  uint64_t last = trace.bursts[size_t(older)].last;
  if (burst.ar >= last)
    TB_ERROR("%s: %s read accepted @%llu issued its AR @%llu, after the DIE fill's last beat @%llu", what,
             scope_name(scope), (unsigned long long)accept, (unsigned long long)burst.ar,
             (unsigned long long)last);
  if (burst.scope != scope)
    TB_ERROR("%s: AR of the %s read carries ARUSER %d", what, scope_name(scope), burst.scope);
  const Burst& first = trace.bursts[size_t(older)];
  int first_sector = int(first.addr >> 5 & 3), sector = int(burst.addr >> 5 & 3);
  if (sector > first_sector || sector + burst.beats < first_sector + first.beats)
    TB_ERROR("%s: AR of the %s read fetches sectors %d to %d, which leaves out sectors of the DIE fill (%d to %d)",
             what, scope_name(scope), sector, sector + burst.beats - 1, first_sector, first_sector + first.beats - 1);
  return wide;
}

std::string offsets(const std::set<int64_t>& values) {
  std::string text;
  for (int64_t value : values) text += " " + std::to_string(value);
  return text;
}

void expect_offsets(const std::set<int64_t>& reached, const char* what) {
  for (int64_t offset : {1, 2, 3, 8})
    if (!reached.count(offset)) TB_ERROR("%s: no wide read was accepted %lld cycles after the first beat", what, (long long)offset);
  TB_INFO("%s: offsets from the DIE fill's first beat:%s", what, offsets(reached).c_str());
}

// A target of an entry that handed write targets over is answered only after the last beat of
// the entry that carries their bytes into the line.
void expect_answer_after(Harness& h, const ReadTrace& trace, int burst, int id, int tag, const char* target,
                         const char* what) {
  auto it = h.answer_cycle.find(Harness::key(id, tag));
  if (it == h.answer_cycle.end()) return;
  uint64_t last = trace.bursts[size_t(burst)].last;
  if (it->second <= last)
    TB_ERROR("%s: %s answered @%llu, not after the last beat of the %s fill carrying the write-target bytes (%s)",
             what, target, (unsigned long long)it->second, scope_name(trace.bursts[size_t(burst)].scope),
             last == kNever ? "still in flight" : std::to_string(last).c_str());
}

}  // namespace

// WIDE READ AFTER A STARTED DIE FILL
// A DIE read allocates E1 on an absent line, and E1's 4-beat fill sends one beat and then stops
// for 200 cycles. A DEVICE or SYSTEM read of the line is accepted a few cycles after that beat
// and must issue its own AR, with its scope on ARUSER, before E1's last beat. Write-through
// rounds release a remote write at the read's scope first and acquire at that scope, so the wide
// read must return the remote data while E1's targets get E1's own fill, and the later fill stays
// in the array after E1 completes. Write-back rounds check the AR alone.
BZM_TEST(supersede_wide_read_early) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  h.mem->config.snapshot = 1.0;
  h.mem->config.interleave = true;
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 60;
  ReadTrace trace(h);
  const int reader = 0, merger = 4, acquirer = 24, wide_reader = acquirer;
  int index = 0;
  for (int scope : {kScopeDevice, kScopeSystem}) {
    std::set<int64_t> reached;
    for (int delay = -1; delay <= 10 && !h.stop(); ++delay) {
      bool through = (delay & 1) == 0;
      uint64_t line = line_of(through ? kWtBase : kWbBase) + 40 + uint64_t(index++);
      h.model.track_line(line, through);
      uint64_t addr = line_addr(line);
      uint8_t before[kLineBytes];
      memory_line(h, line, before);

      int lower;
      int older = start_older(h, trace, addr, ~0ull, reader, &lower);
      if (older < 0) return;
      int upper = post(h, kOpRead, kScopeDie, addr + 64, ~0ull, merger);
      uint8_t remote[kLineBytes];
      if (through) {
        remote_line(h, line, scope, remote);
        h.tick();
        transact(h, kOpAcquire, scope, 0, 0, acquirer);
      }
      while (h.cycle < trace.bursts[size_t(older)].ar + 70 && !h.stop()) h.tick();

      int tag = h.alloc_tag(wide_reader);
      Request wide = make_request(kOpRead, scope, addr + 64, ~0ull, wide_reader, tag);
      uint64_t beat = release_and_post(h, trace, trace.bursts[size_t(older)].id, delay, wide);
      while (!h.accept_cycle.count(Harness::key(wide_reader, tag)) && !h.stop()) h.tick();
      uint64_t accept = h.accept_cycle[Harness::key(wide_reader, tag)];
      int64_t offset = int64_t(accept) - int64_t(beat);
      reached.insert(offset);
      char what[112];
      std::snprintf(what, sizeof what, "%s line, %s read accepted %lld cycles after the DIE fill's first beat",
                    through ? "write-through" : "write-back", scope_name(scope), (long long)offset);
      expect_early_ar(h, trace, older, scope, accept, what);

      Response rsp = result(h, reader, lower);
      expect_error(rsp, false, what);
      expect_bytes(rsp, ~0ull, before, what);
      rsp = result(h, merger, upper);
      expect_bytes(rsp, ~0ull, before + 64, what);
      rsp = result(h, wide_reader, tag);
      expect_error(rsp, false, what);
      if (through) expect_bytes(rsp, ~0ull, remote + 64, what);

      // the wide fill stays in the array
      h.run(50);
      if (through) {
        int ars = h.mem->ar_per_line[line];
        for (uint64_t half : {uint64_t(0), uint64_t(64)}) {
          Response hit = transact(h, kOpRead, scope, addr + half, ~0ull, acquirer);
          expect_error(hit, false, what);
          expect_bytes(hit, ~0ull, remote + half, what);
        }
        if (h.mem->ar_per_line[line] != ars) TB_ERROR("%s: the line was fetched again after both fills", what);
      }
      h.drain();
    }
    expect_offsets(reached, scope_name(scope));
  }
}

// WIDE READ ON A LINE WITH WRITE TARGETS
// As above on write-back lines, with a partial write to the upper half merged into E1 as a write
// target before E1's first beat (CNT_MERGE counts it, and the write stays unanswered). The wide
// read of the upper half comes from the writer's group, so it must return the written bytes. It
// must issue its AR before E1's last beat. Afterwards every read returns the write, and once the
// line is evicted memory holds it.
BZM_TEST(supersede_with_write_targets) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  h.mem->config.snapshot = 1.0;
  h.mem->config.interleave = true;
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 60;
  ReadTrace trace(h);
  const int reader = 0, writer = 16, wide_reader = 17, checker = 40;
  const uint64_t write_masks[] = {0x0000FFFF00FF0000ull, 0xF0F0F0F000000000ull, 0x00000000000000FFull,
                                  0xFFFFFFFFFFFFFFFEull};
  int index = 0;
  for (int scope : {kScopeDevice, kScopeSystem}) {
    std::set<int64_t> reached;
    for (int delay = -1; delay <= 10 && !h.stop(); ++delay) {
      uint64_t line = line_of(kWbBase) + 120 + uint64_t(index);
      uint64_t write_mask = write_masks[index % 4];
      ++index;
      h.model.track_line(line, false);
      uint64_t addr = line_addr(line);
      uint8_t expected[kLineBytes];
      memory_line(h, line, expected);

      int lower;
      int older = start_older(h, trace, addr, kLowSector, reader, &lower);
      if (older < 0) return;
      uint8_t data[kChunkBytes];
      random_chunk(h, data);
      uint32_t merges = h.apb_read(kRegCntMerge);
      int write = post(h, kOpWrite, kScopeDie, addr + 64, write_mask, writer, data);
      h.run(20);
      uint32_t merged = h.apb_read(kRegCntMerge) - merges;
      char what[112];
      std::snprintf(what, sizeof what, "%s read, write mask %016llx", scope_name(scope), (unsigned long long)write_mask);
      if (merged != 1) TB_ERROR("%s: CNT_MERGE rose by %u for the write, expected 1 (a write target)", what, merged);
      if (answered(h, writer, write)) TB_ERROR("%s: write answered before E1's fill", what);
      for (int i = 0; i < kChunkBytes; ++i)
        if (write_mask >> i & 1) expected[64 + i] = data[i];
      while (h.cycle < trace.bursts[size_t(older)].ar + 70 && !h.stop()) h.tick();

      int tag = h.alloc_tag(wide_reader);
      Request wide = make_request(kOpRead, scope, addr + 64, ~0ull, wide_reader, tag);
      uint64_t beat = release_and_post(h, trace, trace.bursts[size_t(older)].id, delay, wide);
      while (!h.accept_cycle.count(Harness::key(wide_reader, tag)) && !h.stop()) h.tick();
      uint64_t accept = h.accept_cycle[Harness::key(wide_reader, tag)];
      int64_t offset = int64_t(accept) - int64_t(beat);
      reached.insert(offset);
      std::snprintf(what, sizeof what, "%s read accepted %lld cycles after the first beat, write mask %016llx",
                    scope_name(scope), (long long)offset, (unsigned long long)write_mask);
      expect_early_ar(h, trace, older, scope, accept, what);

      expect_error(result(h, writer, write), false, what);
      Response rsp = result(h, reader, lower);
      expect_error(rsp, false, what);
      expect_bytes(rsp, kLowSector, expected, what);
      rsp = result(h, wide_reader, tag);
      expect_error(rsp, false, what);
      expect_bytes(rsp, ~0ull, expected + 64, what);
      h.run(50);
      for (int read_scope = kScopeDie; read_scope <= scope; ++read_scope)
        for (uint64_t half : {uint64_t(0), uint64_t(64)}) {
          rsp = transact(h, kOpRead, read_scope, addr + half, ~0ull, checker);
          expect_error(rsp, false, what);
          expect_bytes(rsp, ~0ull, expected + half, what);
        }
      h.drain();
      evict_set(h, line, checker);
      expect_memory(h, line, expected, what);
    }
    expect_offsets(reached, scope_name(scope));
  }
}

// WIDE READ ON A LINE WITH A DIRTY SECTOR
// A whole-sector write makes one sector of an absent write-back line dirty (1 or 3), and a DIE
// read of the other half allocates E1 for the rest of the line. A DEVICE or SYSTEM read of the
// half with the dirty sector is accepted before E1's first beat, or 2 or 8 cycles after it. It
// must return the dirty bytes, and the dirty sector must be written back whole when the line is
// evicted. Reads after E1's first beat must issue their AR before E1's last beat.
BZM_TEST(supersede_dirty_sector) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  h.mem->config.snapshot = 1.0;
  h.mem->config.interleave = true;
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 60;
  ReadTrace trace(h);
  const int reader = 0, writer = 16, wide_reader = 20, checker = 40;
  int index = 0;
  for (int scope : {kScopeDevice, kScopeSystem})
    for (int dirty : {1, 3})
      for (int delay : {-8, 2, 8}) {
        if (h.stop()) return;
        uint64_t line = line_of(kWbBase) + 160 + uint64_t(index++);
        h.model.track_line(line, false);
        uint64_t addr = line_addr(line);
        uint64_t dirty_half = uint64_t(dirty / 2) * 64;
        uint8_t expected[kLineBytes];
        memory_line(h, line, expected);
        uint8_t data[kChunkBytes];
        random_chunk(h, data);
        uint64_t dirty_mask = dirty & 1 ? kHighSector : kLowSector;
        int ars = h.mem->ar_per_line[line];
        expect_error(transact(h, kOpWrite, kScopeDie, addr + dirty_half, dirty_mask, writer, data), false,
                     "whole-sector write");
        if (h.mem->ar_per_line[line] != ars) TB_ERROR("a whole-sector write-back write fetched the line");
        for (int i = 0; i < kChunkBytes; ++i)
          if (dirty_mask >> i & 1) expected[dirty_half + uint64_t(i)] = data[i];

        int lower;
        int older = start_older(h, trace, addr + 64 - dirty_half, ~0ull, reader, &lower);
        if (older < 0) return;
        while (h.cycle < trace.bursts[size_t(older)].ar + 70 && !h.stop()) h.tick();
        int tag = h.alloc_tag(wide_reader);
        Request wide = make_request(kOpRead, scope, addr + dirty_half, ~0ull, wide_reader, tag);
        uint64_t beat = release_and_post(h, trace, trace.bursts[size_t(older)].id, delay, wide);
        while (!h.accept_cycle.count(Harness::key(wide_reader, tag)) && !h.stop()) h.tick();
        int64_t offset = int64_t(h.accept_cycle[Harness::key(wide_reader, tag)]) - int64_t(beat);
        char what[112];
        std::snprintf(what, sizeof what, "%s read accepted %lld cycles from the first beat, dirty sector %d",
                      scope_name(scope), (long long)offset, dirty);
        if (offset > 0) {
          expect_early_ar(h, trace, older, scope, h.accept_cycle[Harness::key(wide_reader, tag)], what);
        } else {
          h.mem->resume_read(trace.bursts[size_t(older)].id);
          if (wait_burst(h, trace, line, size_t(older) + 1, 2000) < 0)
            TB_ERROR("%s: no AR for the read accepted before the first beat", what);
        }

        Response rsp = result(h, wide_reader, tag);
        expect_error(rsp, false, what);
        expect_bytes(rsp, ~0ull, expected + dirty_half, what);
        rsp = result(h, reader, lower);
        expect_error(rsp, false, what);
        expect_bytes(rsp, ~0ull, expected + 64 - dirty_half, what);
        h.run(50);
        for (int read_scope = kScopeDie; read_scope <= scope; ++read_scope) {
          rsp = transact(h, kOpRead, read_scope, addr + dirty_half, ~0ull, checker);
          expect_bytes(rsp, ~0ull, expected + dirty_half, what);
        }
        h.drain();
        uint64_t aws = h.mem->aw_count;
        evict_set(h, line, checker);
        if (h.mem->aw_count == aws) TB_ERROR("%s: no write-back when the line was evicted", what);
        expect_memory(h, line, expected, what);
      }
}

// RANDOM TRAFFIC ON COLLIDING LINES
// Every requester sends reads, writes, acquires and releases at all three scopes to 8 write-back
// and 4 write-through lines in 2 sets, with fills of 40 to 400 cycles out of order. At each AR of
// a line the next AR of that line is given an SLVERR with a chance of one in four, so the error
// falls on the older or the newer of two fills of a superseded line. The scoreboard judges every
// response. The run fails unless both kinds of error and 20 superseded fills took place, and the
// error counters must match the bursts with an error.
BZM_TEST(supersede_random_errors) {
  standard_setup(h);
  Pool pool;
  add_lines(h, pool, kWbBase, 8, 2, false, 30);
  add_lines(h, pool, kWtBase, 4, 1, false, 30);
  TrafficMix mix;
  mix.read = 55;
  mix.write = 25;
  mix.acquire = 12;
  mix.release = 8;
  mix.bad = 0.0;
  mix.max_outstanding = 3;
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();
  ReadTrace trace(h);
  trace.on_ar = [&](int index) {
    uint64_t line = trace.bursts[size_t(index)].line;
    if (!trace.error_armed.count(line) && h.rng.chance(0.25)) trace.arm_error(line);
  };

  uint64_t r_beats = h.mem->r_beats, w_beats = h.mem->w_beats;
  run_traffic(h, pool, h.options.cycles / 2, 0.0);

  int superseding = 0, older_errors = 0, newer_errors = 0, errors = 0;
  for (const Burst& burst : trace.bursts) {
    if (burst.older >= 0) ++superseding;
    if (!burst.error) continue;
    ++errors;
    if (burst.newer >= 0) ++older_errors;
    if (burst.older >= 0) ++newer_errors;
  }
  TB_INFO("%zu fills, %d issued while an older fill of their line was in flight; %d with SLVERR, of "
          "them %d the older and %d the newer of such a pair",
          trace.bursts.size(), superseding, errors, older_errors, newer_errors);
  if (superseding < 20) TB_ERROR("only %d fills were issued past an older fill of their line", superseding);
  if (older_errors == 0) TB_ERROR("no SLVERR fell on the older fill of a superseded line");
  if (newer_errors == 0) TB_ERROR("no SLVERR fell on the newer fill of a superseded line");
  if (h.mem->read_errors_injected != uint64_t(errors))
    TB_ERROR("the memory model injected %llu read errors, the trace saw %d", (unsigned long long)h.mem->read_errors_injected, errors);
  check_counters(h, r_beats, w_beats);
  uint32_t status = h.apb_read(kRegErrStatus);
  if (bool(status & kErrRd) != (errors > 0)) TB_ERROR("ERR_STATUS.RD_ERR is %d after %d fills with SLVERR", int(status & kErrRd), errors);
}

// ERRORS ON EITHER FILL
// E1 (DIE, held after its first beat) is superseded by a DEVICE read 2 cycles after that beat,
// and SLVERR is forced on E1 or on the newer entry E2. On write-through lines E1 has read
// targets on both halves. On write-back lines E1 has a read target on sector 0 and a partial
// write to the upper half as a write target. An error on E1 gives E1's targets an error and
// poisons nothing. An error on E2 gives E2's target an error, answers E1's read targets with
// their data and no error, and poisons the whole line until whole-sector writes clear it.
// E1's write reaches the line only through E2, so it is answered after E2's last beat, with
// E2's status alone, and E1's read target waits for E2 as well. CNT_RD_ERR counts one burst per
// round.
BZM_TEST(supersede_fill_error) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  h.mem->config.snapshot = 1.0;
  h.mem->config.interleave = true;
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 60;
  h.mem->config.exokay = 0.0;
  ReadTrace trace(h);
  const int reader = 0, merger = 4, writer = 16, wide_reader = 17, checker = 40;
  int index = 0;
  for (int round = 0; round < 8 && !h.stop(); ++round) {
    bool write_back = round & 1;
    bool newer_fails = round & 2;
    int scope = round & 4 ? kScopeSystem : kScopeDevice;
    uint64_t line = line_of(write_back ? kWbBase : kWtBase) + 200 + uint64_t(index++);
    h.model.track_line(line, false);
    uint64_t addr = line_addr(line);
    uint8_t expected[kLineBytes];
    memory_line(h, line, expected);
    char what[112];
    std::snprintf(what, sizeof what, "%s line, %s read, SLVERR on the %s fill", write_back ? "write-back" : "write-through",
                  scope_name(scope), newer_fails ? "newer" : "older");
    uint32_t errors_before = h.apb_read(kRegCntRdErr);

    if (!newer_fails) h.mem->force_read_error(line, kRespSlvErr);
    int lower;
    int older = start_older(h, trace, addr, write_back ? kLowSector : ~0ull, reader, &lower);
    if (older < 0) return;
    int upper = -1, write = -1;
    if (write_back) {
      uint8_t data[kChunkBytes];
      random_chunk(h, data);
      write = post(h, kOpWrite, kScopeDie, addr + 64, 0x00FFFF0000FFFF00ull, writer, data);
      for (int i = 0; i < kChunkBytes; ++i)
        if (0x00FFFF0000FFFF00ull >> i & 1) expected[64 + i] = data[i];
    } else {
      upper = post(h, kOpRead, kScopeDie, addr + 64, ~0ull, merger);
    }
    h.run(20);
    if (newer_fails) h.mem->force_read_error(line, kRespSlvErr);
    while (h.cycle < trace.bursts[size_t(older)].ar + 70 && !h.stop()) h.tick();
    int tag = h.alloc_tag(wide_reader);
    Request wide = make_request(kOpRead, scope, addr + 64, ~0ull, wide_reader, tag);
    release_and_post(h, trace, trace.bursts[size_t(older)].id, 2, wide);
    while (!h.accept_cycle.count(Harness::key(wide_reader, tag)) && !h.stop()) h.tick();
    int newer = expect_early_ar(h, trace, older, scope, h.accept_cycle[Harness::key(wide_reader, tag)], what);

    Response rsp = result(h, reader, lower);
    expect_error(rsp, !newer_fails, what);
    if (newer_fails) expect_bytes(rsp, write_back ? kLowSector : ~0ull, expected, what);
    if (upper >= 0) {
      rsp = result(h, merger, upper);
      expect_error(rsp, !newer_fails, what);
      if (newer_fails) expect_bytes(rsp, ~0ull, expected + 64, what);
    }
    if (write >= 0) {
      expect_error(result(h, writer, write), newer_fails, what);
      if (newer >= 0) {
        expect_answer_after(h, trace, newer, writer, write, "E1's write", what);
        expect_answer_after(h, trace, newer, reader, lower, "E1's read", what);
      }
    }
    rsp = result(h, wide_reader, tag);
    expect_error(rsp, newer_fails, what);
    if (!newer_fails) expect_bytes(rsp, ~0ull, expected + 64, what);
    h.drain();

    uint32_t counted = h.apb_read(kRegCntRdErr) - errors_before;
    if (counted != 1) TB_ERROR("%s: CNT_RD_ERR rose by %u, expected 1", what, counted);
    if (!(h.apb_read(kRegErrStatus) & kErrRd)) TB_ERROR("%s: ERR_STATUS.RD_ERR clear", what);
    h.apb_write(kRegErrStatus, 0xF);

    // poison left by the newer fill only
    for (int read_scope = kScopeDie; read_scope <= scope; ++read_scope)
      for (uint64_t half : {uint64_t(0), uint64_t(64)}) {
        rsp = transact(h, kOpRead, read_scope, addr + half, ~0ull, checker);
        expect_error(rsp, newer_fails, what);
        if (!newer_fails) expect_bytes(rsp, ~0ull, expected + half, what);
      }
    if (newer_fails) {
      for (uint64_t half : {uint64_t(0), uint64_t(64)}) {
        random_chunk(h, expected + half);
        expect_error(transact(h, kOpWrite, kScopeDie, addr + half, ~0ull, checker, expected + half), false, what);
      }
      for (uint64_t half : {uint64_t(0), uint64_t(64)}) {
        rsp = transact(h, kOpRead, kScopeDie, addr + half, ~0ull, checker);
        expect_error(rsp, false, "read after whole-sector writes cleared the poison");
        expect_bytes(rsp, ~0ull, expected + half, "read after whole-sector writes cleared the poison");
      }
    }
    h.drain();
  }
}

// PROTOCOL MODEL CASES
// The three cases below are counterexamples of the pipeline model, each found with one part of
// the superseding rule switched off. Every burst of the case's line is held as it is issued and
// let go in the order the case names.
namespace {

class HeldLine {
 public:
  HeldLine(Harness& h, ReadTrace& trace, uint64_t line) : h_(h), trace_(trace), line_(line) {
    trace.on_ar = [this, line](int index) {
      if (trace_.bursts[size_t(index)].line == line) h_.mem->hold_read_id(trace_.bursts[size_t(index)].id);
    };
  }
  ~HeldLine() { trace_.on_ar = nullptr; }

  void stop_holding() { trace_.on_ar = nullptr; }

  // Lets every burst of the line go, also those issued while waiting, and drains.
  void finish_all() {
    uint64_t line = line_;
    for (int pass = 0; pass < 4 && !h_.stop(); ++pass) {
      for (size_t i = 0; i < trace_.bursts.size(); ++i)
        if (trace_.bursts[i].line == line && trace_.in_flight(int(i))) finish(int(i));
      h_.run(300);
    }
    h_.drain();
  }

  // Lets a burst go and waits for its last beat.
  void finish(int index) {
    const Burst& burst = trace_.bursts[size_t(index)];
    h_.mem->resume_read(burst.id);
    h_.mem->release_read_id(burst.id);
    for (uint64_t start = h_.cycle; trace_.in_flight(index) && !h_.stop(); h_.tick())
      if (h_.cycle - start > 2000) {
        TB_ERROR("burst of ARID %d did not finish", burst.id);
        return;
      }
  }

 private:
  Harness& h_;
  ReadTrace& trace_;
  uint64_t line_;
};

void setup_case(Harness& h) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  h.mem->config.snapshot = 1.0;
  h.mem->config.interleave = true;
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 60;
}

// A burst of `line` issued at index `from` or later while `older` is still in flight.
int expect_ar_before_last(Harness& h, ReadTrace& trace, int older, size_t from, int scope, const char* what) {
  int index = wait_burst(h, trace, trace.bursts[size_t(older)].line, from, kStopWindow);
  if (index < 0) {
    TB_ERROR("%s: no AR of the line for the %s read within %llu cycles while the older fill waits", what,
             scope_name(scope), (unsigned long long)kStopWindow);
    return -1;
  }
  if (!trace.in_flight(older)) TB_ERROR("%s: AR of the %s read after the older fill's last beat", what, scope_name(scope));
  if (trace.bursts[size_t(index)].scope != scope)
    TB_ERROR("%s: AR of the %s read carries ARUSER %d", what, scope_name(scope), trace.bursts[size_t(index)].scope);
  return index;
}

// A fresh chunk `data` for the partial write W of bytes 0 to 7 of the tracked write-back line,
// and the line as W leaves it in `expected`.
void partial_write_line(Harness& h, uint64_t line, uint8_t* expected, uint8_t* data) {
  h.model.track_line(line, false);
  memory_line(h, line, expected);
  random_chunk(h, data);
  for (int i = 0; i < 8; ++i) expected[i] = data[i];
}

// Once the line is idle, reads of it at every scope return `expected`, and so does memory once
// its set is evicted.
void expect_line_end(Harness& h, uint64_t line, const uint8_t* expected, int checker, const char* what) {
  h.drain();
  for (int scope = kScopeDie; scope <= kScopeSystem; ++scope) {
    Response rsp = transact(h, kOpRead, scope, line_addr(line), ~0ull, checker);
    expect_bytes(rsp, ~0ull, expected, what);
  }
  h.drain();
  evict_set(h, line, checker);
  expect_memory(h, line, expected, what);
}

}  // namespace

// P4: R1 reads sector 0 at DIE and E0 fetches the whole line. After E0's first beat, a remote
// write released at DEVICE and a DEVICE acquire, R0 reads sector 1 at DEVICE 1, 2, 3 or 8
// cycles after that beat. R0 must issue its own AR before E0's last beat. E0 and the new fill
// end in either order. R1 gets E0's sector 0, R0 the remote data, and a later DEVICE read of
// sector 0 is served from the newer fill without an AR.
BZM_TEST(supersede_case_p4) {
  setup_case(h);
  ReadTrace trace(h);
  const int reader = 0, acquirer = 24;
  std::set<int64_t> reached;
  int index = 0;
  int64_t shift = 1;  // offset less delay, corrected from each round
  for (int64_t target : {1, 2, 3, 8})
    for (bool older_first : {true, false})
      for (int attempt = 0; attempt < 3 && !h.stop(); ++attempt) {
        uint64_t line = line_of(kWtBase) + 230 + uint64_t(index++);
        h.model.track_line(line, true);
        uint64_t addr = line_addr(line);
        uint8_t before[kLineBytes];
        memory_line(h, line, before);
        HeldLine held(h, trace, line);
        int r1;
        int older = start_older(h, trace, addr, kLowSector, reader, &r1);
        if (older < 0) return;
        uint8_t remote[kLineBytes];
        remote_line(h, line, kScopeDevice, remote);
        h.tick();
        transact(h, kOpAcquire, kScopeDevice, 0, 0, acquirer);
        while (h.cycle < trace.bursts[size_t(older)].ar + 70 && !h.stop()) h.tick();

        int tag = h.alloc_tag(acquirer);
        Request r0 = make_request(kOpRead, kScopeDevice, addr, kHighSector, acquirer, tag);
        int delay = int(target - shift);
        uint64_t beat = release_and_post(h, trace, trace.bursts[size_t(older)].id, delay, r0);
        while (!h.accept_cycle.count(Harness::key(acquirer, tag)) && !h.stop()) h.tick();
        int64_t offset = int64_t(h.accept_cycle[Harness::key(acquirer, tag)]) - int64_t(beat);
        reached.insert(offset);
        shift = offset - delay;
        char what[96];
        std::snprintf(what, sizeof what, "P4, R0 %lld cycles after E0's first beat, %s fill first", (long long)offset,
                      older_first ? "E0's" : "the newer");
        int newer = expect_ar_before_last(h, trace, older, size_t(older) + 1, kScopeDevice, what);
        if (newer < 0) {
          held.finish_all();
          break;
        }
        held.finish(older_first ? older : newer);
        held.finish(older_first ? newer : older);
        held.stop_holding();

        Response rsp = result(h, reader, r1);
        expect_error(rsp, false, what);
        expect_bytes(rsp, kLowSector, before, what);
        rsp = result(h, acquirer, tag);
        expect_error(rsp, false, what);
        expect_bytes(rsp, kHighSector, remote, what);
        h.run(20);
        int ars = h.mem->ar_per_line[line];
        rsp = transact(h, kOpRead, kScopeDevice, addr, kLowSector, acquirer);
        expect_bytes(rsp, kLowSector, remote, what);
        if (h.mem->ar_per_line[line] != ars) TB_ERROR("%s: DEVICE read of sector 0 fetched the line again", what);
        h.drain();
        if (offset == target) break;
      }
  expect_offsets(reached, "P4");
}

// P5: a partial write-back write W to sector 0 of an absent line allocates E0 with W as its
// write target, and a DEVICE read R1 of sector 0 follows before E0's fill ends (before E0's
// first beat, and after it). R1 must issue its own AR while E0 is in flight. W's bytes reach the
// line only through E1, so W is answered after E1's last beat, without error. E0 ends first and
// the writer reads sector 0 at DIE while W waits for E1, or the newer fill ends first and the
// writer reads after W's answer. Every read returns W in bytes 0 to 7, and memory holds W once
// the line is evicted.
BZM_TEST(supersede_case_p5) {
  setup_case(h);
  ReadTrace trace(h);
  const int writer = 16, device_reader = 8, checker = 40;
  const uint64_t write_mask = 0xFFull;
  int index = 0;
  for (bool after_beat : {false, true})
    for (bool older_first : {true, false}) {
      if (h.stop()) return;
      uint64_t line = line_of(kWbBase) + 240 + uint64_t(index++);
      uint64_t addr = line_addr(line);
      uint8_t expected[kLineBytes], data[kChunkBytes];
      partial_write_line(h, line, expected, data);
      char what[96];
      std::snprintf(what, sizeof what, "P5, R1 %s E0's first beat, %s fill first", after_beat ? "after" : "before",
                    older_first ? "E0's" : "the newer");
      HeldLine held(h, trace, line);

      size_t from = trace.bursts.size();
      int write = post(h, kOpWrite, kScopeDie, addr, write_mask, writer, data);
      int older = wait_burst(h, trace, line, from, 2000);
      if (older < 0) {
        TB_ERROR("%s: the partial write to an absent sector fetched nothing", what);
        return;
      }
      int r1;
      if (after_beat) {
        h.mem->stop_read_after(trace.bursts[size_t(older)].id, 1);
        while (h.cycle < trace.bursts[size_t(older)].ar + 70 && !h.stop()) h.tick();
        int tag = h.alloc_tag(device_reader);
        release_and_post(h, trace, trace.bursts[size_t(older)].id, 3,
                         make_request(kOpRead, kScopeDevice, addr, kLowSector, device_reader, tag));
        r1 = tag;
      } else {
        h.run(10);
        r1 = post(h, kOpRead, kScopeDevice, addr, kLowSector, device_reader);
      }
      int newer = expect_ar_before_last(h, trace, older, size_t(older) + 1, kScopeDevice, what);
      if (newer < 0) {
        held.finish_all();
        continue;
      }

      int own = -1;
      if (older_first) {
        // W cannot be answered before E1's last beat, so the writer's read follows W unanswered
        // and sees W by the merge rule.
        held.finish(older);
        h.run(30);
        if (h.answers.count(Harness::key(writer, write)))
          TB_ERROR("%s: W answered while E1 still held its bytes", what);
        own = post(h, kOpRead, kScopeDie, addr, kLowSector, writer);
        h.run(30);
        held.finish(newer);
        expect_error(result(h, writer, write), false, what);
      } else {
        held.finish(newer);
        held.finish(older);
        expect_error(result(h, writer, write), false, what);
        own = post(h, kOpRead, kScopeDie, addr, kLowSector, writer);
      }
      held.stop_holding();
      expect_answer_after(h, trace, newer, writer, write, "W", what);
      Response rsp = result(h, writer, own);
      expect_error(rsp, false, what);
      expect_bytes(rsp, kLowSector, expected, what);
      rsp = result(h, device_reader, r1);
      expect_error(rsp, false, what);
      expect_bytes(rsp, kLowSector, expected, what);
      expect_line_end(h, line, expected, checker, what);
    }
}

// P6: as P5, then E0 ends and a SYSTEM read of sector 0 by the writer, which follows W
// unanswered, supersedes the DEVICE entry E1 before E1's fill ends. E1 and the SYSTEM entry E2
// end in either order. E2 carries W's bytes into the line, so W and R1 wait for E2's last beat,
// and W is answered without error. R1 and the SYSTEM read both return W in bytes 0 to 7, and
// the line ends with W, which the eviction writes to memory.
BZM_TEST(supersede_case_p6) {
  setup_case(h);
  ReadTrace trace(h);
  const int writer = 16, device_reader = 8, checker = 40;
  int index = 0;
  for (bool first_newer_first : {false, true}) {
    if (h.stop()) return;
    uint64_t line = line_of(kWbBase) + 250 + uint64_t(index++);
    uint64_t addr = line_addr(line);
    uint8_t expected[kLineBytes], data[kChunkBytes];
    partial_write_line(h, line, expected, data);
    char what[96];
    std::snprintf(what, sizeof what, "P6, %s fill ends first", first_newer_first ? "the SYSTEM" : "the DEVICE");
    HeldLine held(h, trace, line);

    size_t from = trace.bursts.size();
    int write = post(h, kOpWrite, kScopeDie, addr, 0xFFull, writer, data);
    int e0 = wait_burst(h, trace, line, from, 2000);
    if (e0 < 0) {
      TB_ERROR("%s: the partial write to an absent sector fetched nothing", what);
      return;
    }
    h.run(10);
    int r1 = post(h, kOpRead, kScopeDevice, addr, kLowSector, device_reader);
    int e1 = expect_ar_before_last(h, trace, e0, size_t(e0) + 1, kScopeDevice, what);
    if (e1 < 0) {
      held.finish_all();
      continue;
    }
    // "When a third entry N2 supersedes N in turn, O and N both wait for N2's last beat."
    held.finish(e0);
    h.run(30);
    if (h.answers.count(Harness::key(writer, write))) TB_ERROR("%s: W answered while E1 still held its bytes", what);
    int system = post(h, kOpRead, kScopeSystem, addr, kLowSector, writer);
    int e2 = expect_ar_before_last(h, trace, e1, size_t(e1) + 1, kScopeSystem, what);
    if (e2 < 0) {
      held.finish_all();
      continue;
    }
    held.finish(first_newer_first ? e2 : e1);
    held.finish(first_newer_first ? e1 : e2);
    held.stop_holding();

    expect_error(result(h, writer, write), false, what);
    expect_answer_after(h, trace, e2, writer, write, "W", what);
    Response rsp = result(h, device_reader, r1);
    expect_answer_after(h, trace, e2, device_reader, r1, "R1", what);
    expect_error(rsp, false, what);
    expect_bytes(rsp, kLowSector, expected, what);
    rsp = result(h, writer, system);
    expect_error(rsp, false, what);
    expect_bytes(rsp, kLowSector, expected, what);
    expect_line_end(h, line, expected, checker, what);
  }
}

// WIDE READ AROUND THE OLDER FILL'S LAST BEAT
// E0 is a DIE fill of a write-through line whose four beats come back to back. After a remote
// write and an acquire at DEVICE, a DEVICE read of the line is accepted from about 6 cycles
// before to 4 cycles after E0's last beat, so its point of order meets that beat in the same
// cycle and in the cycles on either side. E0's targets get E0's fill, the DEVICE read gets the
// remote data, and the line is then fresh at DEVICE with the remote data. Offsets -2 to +2 from
// the last beat must all be reached.
BZM_TEST(supersede_around_last_beat) {
  setup_case(h);
  ReadTrace trace(h);
  const int reader = 0, acquirer = 24;
  std::set<int64_t> reached;
  int index = 0;
  for (int delay = -4; delay <= 6 && !h.stop(); ++delay)
    for (int scope : {kScopeDevice, kScopeSystem}) {
      uint64_t line = line_of(kWtBase) + 270 + uint64_t(index++);
      h.model.track_line(line, true);
      uint64_t addr = line_addr(line);
      uint8_t before[kLineBytes];
      memory_line(h, line, before);
      size_t from = trace.bursts.size();
      int lower = post(h, kOpRead, kScopeDie, addr, ~0ull, reader);
      int older = wait_burst(h, trace, line, from, 2000);
      if (older < 0) {
        TB_ERROR("no AR for the DIE read");
        return;
      }
      h.mem->hold_read_id(trace.bursts[size_t(older)].id);
      uint8_t remote[kLineBytes];
      remote_line(h, line, scope, remote);
      h.tick();
      transact(h, kOpAcquire, scope, 0, 0, acquirer);
      while (h.cycle < trace.bursts[size_t(older)].ar + 70 && !h.stop()) h.tick();

      int tag = -1;
      for (int step = 0; (tag < 0 || step <= -delay) && !h.stop(); ++step) {
        if (step == std::max(0, -delay)) h.mem->release_read_id(trace.bursts[size_t(older)].id);
        if (step == std::max(0, delay)) tag = post(h, kOpRead, scope, addr + 64, ~0ull, acquirer);
        h.tick();
      }
      while ((!h.accept_cycle.count(Harness::key(acquirer, tag)) || trace.in_flight(older)) && !h.stop()) h.tick();
      int64_t offset = int64_t(h.accept_cycle[Harness::key(acquirer, tag)]) - int64_t(trace.bursts[size_t(older)].last);
      reached.insert(offset);
      char what[96];
      std::snprintf(what, sizeof what, "%s read accepted %lld cycles from E0's last beat", scope_name(scope), (long long)offset);

      Response rsp = result(h, reader, lower);
      expect_error(rsp, false, what);
      expect_bytes(rsp, ~0ull, before, what);
      rsp = result(h, acquirer, tag);
      expect_error(rsp, false, what);
      expect_bytes(rsp, ~0ull, remote + 64, what);
      h.run(20);
      int ars = h.mem->ar_per_line[line];
      for (uint64_t half : {uint64_t(0), uint64_t(64)}) {
        rsp = transact(h, kOpRead, scope, addr + half, ~0ull, acquirer);
        expect_bytes(rsp, ~0ull, remote + half, what);
      }
      if (h.mem->ar_per_line[line] != ars) TB_ERROR("%s: the line was fetched again after both fills", what);
      h.drain();
    }
  for (int64_t offset = -2; offset <= 2; ++offset)
    if (!reached.count(offset)) TB_ERROR("no wide read was accepted %lld cycles from E0's last beat", (long long)offset);
  TB_INFO("offsets from E0's last beat:%s", offsets(reached).c_str());
}

#include <algorithm>
#include <vector>

#include "tests.h"
#include "traffic.h"

namespace {

// Acceptance cycles of every request, for counting accepts per cycle.
class AcceptLog {
 public:
  explicit AcceptLog(Harness& h) : h_(h) {
    h.accept_hook = [this](const Request&, uint64_t cycle) { cycles.push_back(cycle); };
  }
  ~AcceptLog() { h_.accept_hook = nullptr; }

  std::vector<uint64_t> cycles;

  uint64_t count(uint64_t from, uint64_t to) const {
    return uint64_t(std::count_if(cycles.begin(), cycles.end(), [&](uint64_t c) { return c >= from && c < to; }));
  }

 private:
  Harness& h_;
};

// Whole-line writes make the lines valid and dirty without a fetch, so every later read at any
// scope and every whole-chunk write hits.
void make_hit_lines(Harness& h, const std::vector<uint64_t>& lines) {
  for (size_t i = 0; i < lines.size() && !h.stop(); ++i)
    for (uint64_t half : {uint64_t(0), uint64_t(64)}) {
      int id = int(i % 48);
      int tag;
      while (((tag = h.alloc_tag(id)) < 0 || h.outstanding(id) >= 4) && !h.stop()) h.tick();
      Request req = make_request(kOpWrite, kScopeDie, line_addr(lines[i]) + half, ~0ull, id, tag);
      fill_random(h, req);
      h.send(req);
      while (h.queued() > 8 && !h.stop()) h.tick();
    }
  h.drain();
}

// A hit: a read at any scope or a whole-chunk write by a requester of the line's own group, so
// each read sees the writes before it.
Request hit_request(Harness& h, const std::vector<uint64_t>& lines) {
  size_t pick = size_t(h.rng.range(0, int(lines.size()) - 1));
  int id = int(pick % 16) * 4 + h.rng.range(0, 3);
  int tag;
  while ((tag = h.alloc_tag(id)) < 0 && !h.stop()) h.tick();
  bool write = h.rng.chance(0.3);
  Request req = make_request(write ? kOpWrite : kOpRead, h.rng.range(0, 2),
                             line_addr(lines[pick]) + (h.rng.chance(0.5) ? 64 : 0), ~0ull, id, tag);
  if (write) fill_random(h, req);
  return req;
}

// Keeps at least `depth` requests queued behind the one on the port, so valid never drops.
void keep_offered(Harness& h, const std::vector<uint64_t>& lines, size_t depth) {
  while (h.queued() < depth + 1 && !h.stop()) h.send(hit_request(h, lines));
}

// The regions of the standard setup, without its reset.
void program_regions(Harness& h) {
  h.program_region(0, kWbBase, kWbBase + kRegionSpan - 1, kPolicyWb);
  h.program_region(1, kWtBase, kWtBase + kRegionSpan - 1, kPolicyWt);
  h.program_region(2, kStreamBase, kStreamBase + kRegionSpan - 1, kPolicyStream);
  h.program_region(3, kUcBase, kUcBase + kRegionSpan - 1, kPolicyUc);
}

std::vector<uint64_t> hit_lines(Harness& h, int count) {
  std::vector<uint64_t> lines;
  for (int i = 0; i < count; ++i) {
    uint64_t line = line_of(kWbBase) + uint64_t(i % 64) + uint64_t(i / 64) * kSets;
    h.model.track_line(line, false);
    lines.push_back(line);
  }
  return lines;
}

}  // namespace

// BACK TO BACK REQUESTS
// All-hit traffic (reads at every scope and whole-chunk writes on 128 dirty write-back lines)
// is offered in every cycle for 20,000 cycles with the response port always ready. Every cycle
// of the window must accept exactly one request. Then the slice is reset with 64 reads of
// absent lines in different sets waiting, and they must be accepted in 64 consecutive cycles
// from the first cycle o_req_ready is high. The fills of those reads take 200 cycles, so none
// returns during the stream.
BZM_TEST(port_back_to_back) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  h.model.expect_no_aw = true;
  std::vector<uint64_t> lines = hit_lines(h, 128);
  make_hit_lines(h, lines);
  uint64_t ars = h.mem->ar_count;

  AcceptLog log(h);
  const uint64_t window = 20000;
  for (int i = 0; i < 200 && !h.stop(); ++i) {
    keep_offered(h, lines, 4);
    h.tick();
  }
  uint64_t start = h.cycle;
  while (h.cycle < start + window && !h.stop()) {
    keep_offered(h, lines, 4);
    h.tick();
  }
  uint64_t accepted = log.count(start, start + window);
  uint64_t longest_gap = 0, previous = start;
  for (uint64_t c : log.cycles)
    if (c >= start && c < start + window) {
      longest_gap = std::max(longest_gap, c - previous);
      previous = c;
    }
  TB_INFO("%llu requests accepted in %llu cycles with valid held, longest gap %llu cycles",
          (unsigned long long)accepted, (unsigned long long)window, (unsigned long long)longest_gap);
  if (accepted != window)
    TB_ERROR("%llu requests accepted in %llu cycles of back-to-back hits, expected one per cycle",
             (unsigned long long)accepted, (unsigned long long)window);
  h.drain();
  if (h.mem->ar_count != ars) TB_ERROR("hits on dirty lines fetched %llu times", (unsigned long long)(h.mem->ar_count - ars));

  // misses back to back from the first ready cycle
  h.model.expect_no_aw = false;
  std::vector<Request> first;
  for (int i = 0; i < 64; ++i) {
    uint64_t line = line_of(kWtBase) + uint64_t(100 + i);
    h.model.track_line(line, false);
    first.push_back(make_request(kOpRead, i % 3, line_addr(line) + uint64_t(i & 1) * 64, ~0ull, i, 1));
  }
  // No AR backpressure and no fill during the stream, so nothing else needs S0's cycles.
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = 200;
  h.reset_slice(4, first);
  for (const Request& req : first) h.wait_response(req.id, req.tag);
  for (size_t i = 0; i < first.size(); ++i) {
    uint64_t cycle = h.accept_cycle[Harness::key(first[i].id, first[i].tag)];
    if (cycle != h.first_ready_cycle + i) {
      TB_ERROR("read %zu waiting at reset end accepted @%llu, expected @%llu (one per cycle from the first ready cycle)",
               i, (unsigned long long)cycle, (unsigned long long)(h.first_ready_cycle + i));
      break;
    }
  }
  h.drain();
}

// READY LOW WITH VALID HELD
// The request port is kept busy while o_req_ready is driven low, first by a response port held
// not ready for 600 cycles under hit traffic, then by misses that queue behind 128 held fills
// until the replay queue is full. In each phase acceptance must stop (so ready was low with a
// request held), and once the cause ends every request is accepted once, answered once, and
// judged by the scoreboard. A partial write queued behind the held requests and a read of its
// group behind it check that payloads held at the port are taken intact.
BZM_TEST(port_ready_held) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  std::vector<uint64_t> lines = hit_lines(h, 65);
  make_hit_lines(h, lines);
  uint64_t line = lines.back();
  lines.pop_back();
  AcceptLog log(h);

  for (int round = 0; round < 6 && !h.stop(); ++round) {
    // response port held
    keep_offered(h, lines, 16);
    h.run(uint64_t(h.rng.range(5, 50)));
    h.response_stall = 1.0;
    uint64_t stalled = h.cycle;
    while (h.cycle < stalled + 600 && !h.stop()) {
      keep_offered(h, lines, 16);
      h.tick();
    }
    uint64_t late = log.count(stalled + 300, stalled + 600);
    if (late) TB_ERROR("round %d: %llu requests accepted 300 to 600 cycles into a response stall", round, (unsigned long long)late);
    uint64_t total = log.count(stalled, stalled + 600);
    uint8_t data[kChunkBytes];
    random_chunk(h, data);
    int writer = 4 * h.rng.range(0, 15);
    int write = post(h, kOpWrite, kScopeDie, line_addr(line), 0x00FF00FF00FF00FFull, writer, data);
    int read = post(h, kOpRead, kScopeDevice, line_addr(line), ~0ull, writer + 1);
    h.run(uint64_t(h.rng.range(1, 40)));
    h.response_stall = 0.0;
    uint64_t resumed = h.cycle;
    Response rsp;
    h.wait_response(writer + 1, read, &rsp);
    h.wait_response(writer, write);
    expect_bytes(rsp, 0x00FF00FF00FF00FFull, data, "read behind a write held at the port during a response stall");
    TB_INFO("round %d: %llu accepted in a 600-cycle response stall, first accept %llu cycles after it ended", round,
            (unsigned long long)total,
            (unsigned long long)(*std::lower_bound(log.cycles.begin(), log.cycles.end(), resumed) - resumed));
    h.drain();
  }

  // every entry held, misses fill the replay queue
  std::vector<uint64_t> held;
  for (int i = 0; i < kEntries; ++i) {
    uint64_t line = line_of(kWtBase) + 300 + uint64_t(i);
    h.model.track_line(line, false);
    h.mem->hold_line(line);
    held.push_back(line);
  }
  std::vector<std::pair<int, int>> reads;
  for (size_t i = 0; i < held.size() + 60 && !h.stop(); ++i) {
    uint64_t miss = i < held.size() ? held[i] : line_of(kWtBase) + 600 + uint64_t(i);
    h.model.track_line(miss, false);
    int id = int(i % kRequesters);
    int tag;
    while ((tag = h.alloc_tag(id)) < 0 && !h.stop()) h.tick();
    Request req = make_request(kOpRead, kScopeDie, line_addr(miss), ~0ull, id, tag);
    h.send(req);
    reads.push_back({id, tag});
  }
  uint64_t queued_at = h.cycle;
  h.run(1500);
  uint64_t late = log.count(h.cycle - 500, h.cycle);
  if (late) TB_ERROR("%llu misses accepted with every entry held and the replay queue full", (unsigned long long)late);
  if (h.queued() == 0) TB_ERROR("every miss was accepted with every entry held; the port never held a request");
  TB_INFO("with every entry held: %llu misses accepted, %zu waiting at the port",
          (unsigned long long)log.count(queued_at, h.cycle), h.queued());
  for (uint64_t miss : held) h.mem->release_line(miss);
  for (auto& read : reads) h.wait_response(read.first, read.second);
  h.drain();
}

// RESET BEHIND AN ACCEPTED REQUEST
// A read miss, a write-back write, a write-through write and a DEVICE acquire are each accepted 0
// to 3 cycles before reset is asserted. None of them may be answered or reach the AXI port after
// reset, and the line keeps its memory value. The requester ids before and after the reset
// differ, so a late answer shows as one without a request.
BZM_TEST(port_reset_after_accept) {
  for (int round = 0; round < 16 && !h.stop(); ++round) {
    standard_setup(h);
    h.response_stall = 0.0;
    int kind = round % 4;
    int delay = round / 4;
    uint64_t line = line_of(kind == 1 ? kWbBase : kWtBase) + 20 + uint64_t(round);
    h.model.track_line(line, false);
    int ops[] = {kOpRead, kOpWrite, kOpWrite, kOpAcquire};
    int tag = post(h, ops[kind], kind == 3 ? kScopeDevice : kScopeDie, line_addr(line), ~0ull, 50);
    while (!h.accept_cycle.count(Harness::key(50, tag)) && !h.stop()) h.tick();
    h.run(uint64_t(delay));
    int ars = h.mem->ar_per_line[line];
    uint64_t aws = h.mem->aw_count;
    h.reset_slice(h.rng.range(1, 8));
    program_regions(h);
    h.run(1000);
    if (h.mem->ar_per_line[line] != ars || h.mem->aw_count != aws)
      TB_ERROR("round %d: a request accepted %d cycles before reset reached the AXI port after it", round, delay);
    uint8_t expected[kChunkBytes];
    memory_chunk(h, line_addr(line), expected);
    Response rsp = transact(h, kOpRead, kScopeDie, line_addr(line), ~0ull, 8);
    expect_error(rsp, false, "read after reset");
    expect_bytes(rsp, ~0ull, expected, "read after reset of a line written just before it");
    h.drain();
  }
}

// FIRST CYCLES AFTER RESET
// The slice is reset after random traffic for 1 to 20 cycles with an ACQUIRE and seven reads of
// absent lines waiting at the request port. Counting the first cycle with i_rst_n high as cycle
// 0, o_req_ready must first be high in cycle 257, the acquire must be accepted then and answered
// in cycle 262 with the response port free, and the reads must follow one per cycle. The harness
// starts an APB read of ID in cycle 0, whose access phase in cycle 1 must see PREADY.
BZM_TEST(port_first_cycle_after_reset) {
  for (int round = 0; round < 6 && !h.stop(); ++round) {
    standard_setup(h);
    Pool pool;
    add_lines(h, pool, kWbBase, 24, 6, false, 10);
    add_lines(h, pool, kWtBase, 12, 6, false, 10);
    RandomTraffic traffic(h, pool, TrafficMix());
    traffic.attach();
    h.generate = true;
    h.run(uint64_t(h.rng.range(200, 2000)));
    h.generate = false;
    h.generator = nullptr;

    std::vector<Request> first;
    first.push_back(make_request(kOpAcquire, round % 2 ? kScopeSystem : kScopeDevice, 0, 0, 9, 7));
    for (int i = 0; i < 7; ++i) {
      uint64_t line = line_of(kWtBase) + 40 + uint64_t(round * 8 + i);
      h.model.track_line(line, false);
      first.push_back(make_request(kOpRead, i % 3, line_addr(line), ~0ull, 10 + i, 7));
    }
    h.response_stall = 0.0;
    int reset_cycles = h.rng.range(1, 20);
    uint64_t cycle0 = h.cycle + 1 + uint64_t(reset_cycles);
    h.reset_slice(reset_cycles, first);
    for (const Request& req : first) h.wait_response(req.id, req.tag);

    if (h.first_ready_cycle != cycle0 + 257)
      TB_ERROR("round %d: o_req_ready first high in cycle %lld after reset, expected 257", round,
               (long long)(h.first_ready_cycle - cycle0));
    uint64_t accepted = h.accept_cycle[Harness::key(9, 7)];
    uint64_t answer = h.answer_cycle[Harness::key(9, 7)];
    if (accepted != cycle0 + 257 || answer != cycle0 + 262)
      TB_ERROR("round %d: acquire waiting at reset end accepted in cycle %lld and answered in cycle %lld, expected 257 and 262",
               round, (long long)(accepted - cycle0), (long long)(answer - cycle0));
    for (size_t i = 1; i < first.size(); ++i) {
      uint64_t cycle = h.accept_cycle[Harness::key(first[i].id, first[i].tag)];
      if (cycle != cycle0 + 257 + i)
        TB_ERROR("round %d: read %zu waiting at reset end accepted in cycle %lld, expected %llu", round, i,
                 (long long)(cycle - cycle0), (unsigned long long)(257 + i));
    }
    h.drain();
  }
}

// THE PORT STAGE BEHIND A FOURTH RELEASE
// Requester 20 has three releases waiting on write-through writes whose B is held. A fourth
// release is offered with requests behind it, valid held throughout:
// - reads: the release and the read behind it are accepted in consecutive cycles, then nothing
//   for 300 cycles, and the read is not answered;
// - an ACQUIRE right behind the release: the acquire leaves the stage first and is answered
//   within 8 cycles, then one more read enters and the port stops;
// - a write to a write-through region that becomes write-back while the write sits in the stage:
//   the write keeps the policy of its acceptance and reaches memory.
// Once the B responses return, everything is answered and the releases in order.
BZM_TEST(port_release_stage) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.request_idle = 0.0;
  const uint64_t spare_base = 0x000000500000ull;
  h.program_region(5, spare_base, spare_base + kRegionSpan - 1, kPolicyWt);
  const int releaser = 20;
  AcceptLog log(h);
  for (int round = 0; round < 3 && !h.stop(); ++round) {
    std::vector<uint64_t> written;
    for (int k = 0; k < 3; ++k) {
      uint64_t line = line_of(kWtBase) + 500 + uint64_t(round * 4 + k);
      h.model.track_line(line, false);
      h.mem->hold_b(line);
      written.push_back(line);
      expect_error(transact(h, kOpWrite, kScopeDevice, line_addr(line), ~0ull, releaser), false, "write-through write");
      post(h, kOpRelease, kScopeDevice, 0, 0, releaser);
    }
    while (h.queued() && !h.stop()) h.tick();
    h.run(20);

    uint64_t hit = line_of(kWtBase) + 520 + uint64_t(round);
    h.model.track_line(hit, false);
    uint64_t target = line_of(spare_base) + 7 + uint64_t(round);
    h.model.track_line(target, false);
    uint8_t data[kChunkBytes];
    random_chunk(h, data);
    std::vector<std::pair<int, int>> behind;
    int fourth = post(h, kOpRelease, kScopeDevice, 0, 0, releaser);
    int acquire = -1;
    if (round == 1) acquire = post(h, kOpAcquire, kScopeDevice, 0, 0, 33);
    if (round == 2) behind.push_back({34, post(h, kOpWrite, kScopeDie, line_addr(target), ~0ull, 34, data)});
    for (int k = 0; k < 3; ++k) behind.push_back({40 + k, post(h, kOpRead, kScopeDie, line_addr(hit), ~0ull, 40 + k)});
    while (!h.accept_cycle.count(Harness::key(releaser, fourth)) && !h.stop()) h.tick();
    uint64_t at = h.accept_cycle[Harness::key(releaser, fourth)];
    if (round == 2) h.program_region(5, spare_base, spare_base + kRegionSpan - 1, kPolicyWb);
    h.run(300);

    char what[64];
    std::snprintf(what, sizeof what, "round %d", round);
    size_t taken = 1;
    if (acquire >= 0) {
      uint64_t acquire_at = h.accept_cycle.count(Harness::key(33, acquire)) ? h.accept_cycle[Harness::key(33, acquire)] : kNever;
      if (acquire_at != at + 1) TB_ERROR("%s: acquire behind the fourth release accepted @%lld, expected @%llu", what,
                                         acquire_at == kNever ? -1ll : (long long)acquire_at, (unsigned long long)(at + 1));
      if (!answered(h, 33, acquire))
        TB_ERROR("%s: acquire behind a waiting fourth release not answered", what);
      else if (h.answer_cycle[Harness::key(33, acquire)] - acquire_at > 8)
        TB_ERROR("%s: acquire answered %llu cycles after acceptance, limit 8", what,
                 (unsigned long long)(h.answer_cycle[Harness::key(33, acquire)] - acquire_at));
      ++taken;
    } else if (!h.accept_cycle.count(Harness::key(behind[0].first, behind[0].second)) ||
               h.accept_cycle[Harness::key(behind[0].first, behind[0].second)] != at + 1) {
      TB_ERROR("%s: the request behind the fourth release was not accepted in the next cycle", what);
    }
    uint64_t total = log.count(at, h.cycle);
    if (total != taken + 1)
      TB_ERROR("%s: %llu requests accepted from the fourth release on while it waits, expected %zu", what,
               (unsigned long long)total, taken + 1);
    for (auto& request : behind)
      if (answered(h, request.first, request.second)) TB_ERROR("%s: a request behind the waiting release was answered", what);
    if (answered(h, releaser, fourth)) TB_ERROR("%s: fourth release answered while three wait on B", what);

    uint64_t aws = h.mem->aw_count;
    for (uint64_t line : written) h.mem->release_b(line);
    for (auto& request : behind) h.wait_response(request.first, request.second);
    h.wait_response(releaser, fourth);
    h.drain();
    if (round == 2) {
      if (h.mem->aw_count == aws) TB_ERROR("%s: the write accepted as write-through never reached AW", what);
      uint8_t memory[kChunkBytes];
      memory_chunk(h, line_addr(target), memory);
      for (int i = 0; i < kChunkBytes; ++i)
        if (memory[i] != data[i]) {
          TB_ERROR("%s: memory byte %d is %02x after a write accepted as write-through, expected %02x", what, i, memory[i], data[i]);
          break;
        }
    }
  }
}

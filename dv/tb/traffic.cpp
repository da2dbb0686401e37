#include "traffic.h"

#include "regs.h"

uint64_t policy_base(int policy) {
  switch (policy) {
    case kPolicyWt: return kWtBase;
    case kPolicyStream: return kStreamBase;
    case kPolicyUc: return kUcBase;
    default: return kWbBase;
  }
}

void standard_setup(Harness& h, int mode, int default_policy) {
  h.reset_slice();
  h.program_region(0, kWbBase, kWbBase + kRegionSpan - 1, kPolicyWb);
  h.program_region(1, kWtBase, kWtBase + kRegionSpan - 1, kPolicyWt);
  h.program_region(2, kStreamBase, kStreamBase + kRegionSpan - 1, kPolicyStream);
  h.program_region(3, kUcBase, kUcBase + kRegionSpan - 1, kPolicyUc);
  h.program_region(4, kHighBase, kHighBase + kRegionSpan - 1, kPolicyWt);
  h.apb_write(kRegCtrl, uint32_t(mode) | uint32_t(default_policy) << 4);
  h.apb_write(kRegCntCtrl, 1);
}

void add_lines(Harness& h, Pool& pool, uint64_t base, int lines, int sets, bool remote, int first_set) {
  for (int i = 0; i < lines; ++i) {
    int set = first_set + i % sets;
    int way = i / sets;
    uint64_t line = line_of(base) + uint64_t(set) + uint64_t(way) * kSets;
    h.model.track_line(line, remote);
    (remote ? pool.remote : pool.local).push_back(line);
  }
}

Request make_request(int op, int scope, uint64_t addr, uint64_t mask, int id, int tag) {
  Request req;
  req.op = op;
  req.scope = scope;
  req.addr = addr;
  req.mask = mask;
  req.id = id;
  req.tag = tag;
  return req;
}

void fill_random(Harness& h, Request& req) {
  for (int i = 0; i < kChunkBytes; i += 8) {
    uint64_t word = h.rng.next();
    std::memcpy(&req.data[i], &word, 8);
  }
}

uint64_t RandomTraffic::random_mask(bool partial) {
  if (!partial) return ~0ull;
  switch (h_.rng.range(0, 4)) {
    case 0: return 0xFFFFFFFFull << (32 * h_.rng.range(0, 1));  // one whole sector
    case 1: return 1ull << h_.rng.range(0, 63);
    case 2: {
      int start = h_.rng.range(0, 63);
      int length = h_.rng.range(1, 64 - start);
      return (length == 64 ? ~0ull : ((1ull << length) - 1)) << start;
    }
    default: {
      uint64_t mask = h_.rng.next() & h_.rng.next();
      return mask ? mask : 1;
    }
  }
}

bool RandomTraffic::next(Request& req) {
  int id = -1;
  for (int attempt = 0; attempt < 8 && id < 0; ++attempt) {
    int candidate = h_.rng.range(0, mix_.requesters - 1);
    if (h_.outstanding(candidate) < mix_.max_outstanding && !h_.acquire_open(candidate)) id = candidate;
  }
  if (id < 0) return false;
  int tag = h_.alloc_tag(id);
  if (tag < 0) return false;

  int total = mix_.read + mix_.write + mix_.acquire + mix_.release + mix_.drop;
  int roll = h_.rng.range(0, total - 1);
  int op = roll < mix_.read                                              ? kOpRead
           : roll < mix_.read + mix_.write                               ? kOpWrite
           : roll < mix_.read + mix_.write + mix_.acquire                 ? kOpAcquire
           : roll < mix_.read + mix_.write + mix_.acquire + mix_.release ? kOpRelease
                                                                          : kOpDrop;
  int scope = h_.rng.range(0, mix_.scope_max);
  uint64_t line;
  if ((op == kOpRead || op == kOpDrop) && !pool_.remote.empty() && (pool_.local.empty() || h_.rng.chance(0.3)))
    line = h_.rng.pick(pool_.remote);
  else
    line = pool_.local.empty() ? h_.rng.pick(pool_.remote) : h_.rng.pick(pool_.local);
  if (op == kOpWrite && pool_.local.empty()) op = kOpRead;
  uint64_t addr = line_addr(line) + (h_.rng.chance(0.5) ? 64 : 0);
  uint64_t mask;
  if (op == kOpRead && mix_.sector_reads)
    mask = 0xFFFFFFFFull << (32 * h_.rng.range(0, 1));
  else if (op == kOpRead)
    mask = random_mask(h_.rng.chance(0.5));
  else
    mask = random_mask(h_.rng.chance(mix_.partial));
  req = make_request(op, scope, addr, mask, id, tag);
  fill_random(h_, req);
  if (op == kOpAcquire || op == kOpRelease) req.mask = h_.rng.next();  // ignored by fences

  // malformed requests
  if (h_.rng.chance(mix_.bad)) {
    switch (h_.rng.range(0, 2)) {
      case 0: req.op = h_.rng.range(kOpDrop + 1, 7); break;
      case 1: req.scope = kScopeReserved; break;
      default:
        req.op = h_.rng.chance(0.5) ? kOpRead : kOpWrite;
        req.mask = 0;
        break;
    }
  }
  return true;
}

void remote_write(Harness& h, const Pool& pool) {
  if (pool.remote.empty()) return;
  uint64_t line = h.rng.pick(pool.remote);
  int scope = h.rng.chance(0.5) ? kScopeDevice : kScopeSystem;
  int start = h.rng.range(0, kLineBytes - 1);
  int length = h.rng.range(1, 32);
  for (int b = start; b < start + length && b < kLineBytes; ++b)
    h.mem->remote_write(h.cycle, line_addr(line) + uint64_t(b), uint8_t(h.rng.next()), scope);
}

void run_traffic(Harness& h, const Pool& pool, uint64_t cycles, double remote_rate) {
  h.generate = true;
  uint64_t end = h.cycle + cycles;
  while (h.cycle < end && !h.stop()) {
    if (remote_rate > 0 && h.rng.chance(remote_rate)) remote_write(h, pool);
    h.tick();
  }
  h.drain();
}

bool reset_under_traffic(Harness& h, const Pool& pool, int min_cycles, int max_cycles,
                         const std::vector<Request>& first, const TrafficMix& mix) {
  RandomTraffic traffic(h, pool, mix);
  traffic.attach();
  h.generate = true;
  uint64_t stop = h.cycle + uint64_t(h.rng.range(min_cycles, max_cycles));
  while (h.cycle < stop && !h.stop()) {
    if (h.rng.chance(0.01)) remote_write(h, pool);
    h.tick();
  }
  h.generate = false;
  h.generator = nullptr;
  if (h.stop()) return false;
  h.reset_slice(h.rng.range(1, 20), first);
  return !h.stop();
}

void check_first_accept(Harness& h, const Request& req) {
  auto accepted = h.accept_cycle.find(Harness::key(req.id, req.tag));
  if (accepted == h.accept_cycle.end()) {
    TB_ERROR("request waiting at reset end (id %d tag %d) never accepted", req.id, req.tag);
    return;
  }
  if (accepted->second != h.first_ready_cycle)
    TB_ERROR("request waiting at reset end (id %d op %d) accepted @%llu, first ready cycle @%llu", req.id,
             req.op, (unsigned long long)accepted->second, (unsigned long long)h.first_ready_cycle);
}

// Counters against the harness's own count since the last counter clear.
void check_counters(Harness& h, uint64_t r_beats_base, uint64_t w_beats_base) {
  uint64_t rd_bytes = h.read_counter64(kRegCntRdBytesLo);
  uint64_t wr_bytes = h.read_counter64(kRegCntWrBytesLo);
  uint64_t expect_rd = 32 * (h.mem->r_beats - r_beats_base);
  uint64_t expect_wr = 32 * (h.mem->w_beats - w_beats_base);
  if (rd_bytes != expect_rd)
    TB_ERROR("CNT_RD_BYTES %llu, expected %llu (32 per R beat)", (unsigned long long)rd_bytes,
             (unsigned long long)expect_rd);
  if (wr_bytes != expect_wr)
    TB_ERROR("CNT_WR_BYTES %llu, expected %llu (32 per W beat, %llu beats without strobes)",
             (unsigned long long)wr_bytes, (unsigned long long)expect_wr,
             (unsigned long long)h.mem->w_empty_beats);
  uint32_t rd_err = h.apb_read(kRegCntRdErr);
  uint32_t wr_err = h.apb_read(kRegCntWrErr);
  if (rd_err != h.model.fill_error_bursts)
    TB_ERROR("CNT_RD_ERR %u, expected %llu fills ended in error", rd_err,
             (unsigned long long)h.model.fill_error_bursts);
  if (wr_err != h.model.write_error_bursts)
    TB_ERROR("CNT_WR_ERR %u, expected %llu B errors", wr_err, (unsigned long long)h.model.write_error_bursts);
}

// DIRECTED REQUESTS
int post(Harness& h, int op, int scope, uint64_t addr, uint64_t mask, int id, const uint8_t* data) {
  int tag = h.alloc_tag(id);
  Request req = make_request(op, scope, addr, mask, id, tag);
  if (data)
    std::memcpy(req.data, data, kChunkBytes);
  else
    fill_random(h, req);
  h.send(req);
  return tag;
}

void memory_chunk(Harness& h, uint64_t addr, uint8_t* out) {
  for (int i = 0; i < kChunkBytes; ++i) out[i] = h.mem->peek((addr & ~63ull) + uint64_t(i));
}

bool wait_ar(Harness& h, uint64_t count, uint64_t limit) {
  uint64_t start = h.cycle;
  while (h.mem->ar_count < count) {
    if (h.stop()) return false;
    if (h.cycle - start > limit) {
      TB_ERROR("no AXI read within %llu cycles, %llu seen of %llu expected", (unsigned long long)limit,
               (unsigned long long)h.mem->ar_count, (unsigned long long)count);
      return false;
    }
    h.tick();
  }
  return true;
}

bool answered(Harness& h, int id, int tag) {
  return h.answers.count(Harness::key(id, tag)) && !h.model.pending(id, tag);
}

// Sends one request and waits for its answer.
Response transact(Harness& h, int op, int scope, uint64_t addr, uint64_t mask, int id,
                  const uint8_t* data) {
  int tag = post(h, op, scope, addr, mask, id, data);
  Response rsp;
  h.wait_response(id, tag, &rsp);
  return rsp;
}

void expect_error(const Response& rsp, bool error, const char* what) {
  if (rsp.error != error)
    TB_ERROR("%s: answered %s, expected %s", what, rsp.error ? "with error" : "without error",
             error ? "an error" : "no error");
}

void expect_bytes(const Response& rsp, uint64_t mask, const uint8_t* expected, const char* what) {
  for (int i = 0; i < kChunkBytes; ++i)
    if ((mask >> i & 1) && rsp.data[i] != expected[i]) {
      TB_ERROR("%s: byte %d is %02x, expected %02x", what, i, rsp.data[i], expected[i]);
      return;
    }
}

// SHARED TEST STEPS
Response result(Harness& h, int id, int tag) {
  Response rsp;
  h.wait_response(id, tag, &rsp);
  return rsp;
}

void random_chunk(Harness& h, uint8_t* data) {
  for (int i = 0; i < kChunkBytes; ++i) data[i] = uint8_t(h.rng.next());
}

void memory_line(Harness& h, uint64_t line, uint8_t* out) {
  for (int i = 0; i < kLineBytes; ++i) out[i] = h.mem->peek(line_addr(line) + uint64_t(i));
}

void remote_line(Harness& h, uint64_t line, int scope, uint8_t* written) {
  for (int i = 0; i < kLineBytes; ++i) {
    uint64_t addr = line_addr(line) + uint64_t(i);
    written[i] = uint8_t(h.mem->peek(addr) ^ uint8_t(h.rng.range(1, 255)));
    h.mem->remote_write(h.cycle, addr, written[i], scope);
  }
}

int wait_line_ar(Harness& h, uint64_t line, uint64_t limit) {
  uint64_t seen = h.mem->ar_count;
  for (uint64_t start = h.cycle; h.cycle - start <= limit && !h.stop();) {
    h.tick();
    if (h.mem->ar_count != seen) {
      seen = h.mem->ar_count;
      if (line_of(h.mem->last_ar_addr) == line) return h.mem->last_ar_id;
    }
  }
  return -1;
}

bool wait_for(Harness& h, const std::function<bool()>& done, uint64_t limit, const char* what) {
  for (uint64_t start = h.cycle; !done(); h.tick()) {
    if (h.stop()) return false;
    if (h.cycle - start > limit) {
      TB_ERROR("%s: not seen within %llu cycles", what, (unsigned long long)limit);
      return false;
    }
  }
  return true;
}

int post_held_write(Harness& h, uint64_t line, int scope, int id) {
  h.model.track_line(line, false);
  h.mem->hold_write_line(line);
  return post(h, kOpWrite, scope, line_addr(line), ~0ull, id);
}

void write_dirty_lines(Harness& h, uint64_t base, int lines, int groups) {
  for (int i = 0; i < lines && !h.stop(); ++i) {
    uint64_t line = line_of(base) + uint64_t(i);
    h.model.track_line(line, false);
    post(h, kOpWrite, kScopeDie, line_addr(line) + uint64_t(i & 1) * kChunkBytes, ~0ull, 4 * (i % groups));
  }
  h.drain();
}

bool wait_walk_end(Harness& h, uint64_t limit, uint64_t step) {
  for (uint64_t start = h.cycle; (h.apb_read(kRegCtrl) & kCtrlCleanBusy) && !h.stop(); h.run(step))
    if (h.cycle - start > limit) return false;
  return true;
}

bool wait_accepted(Harness& h, int id, int tag, uint64_t limit) {
  for (uint64_t start = h.cycle; !h.accept_cycle.count(Harness::key(id, tag)); h.tick())
    if (h.stop() || h.cycle - start > limit) return false;
  return true;
}

bool wait_answered(Harness& h, int id, int tag, uint64_t limit) {
  for (uint64_t start = h.cycle; !answered(h, id, tag); h.tick())
    if (h.stop() || h.cycle - start > limit) return false;
  return true;
}

void fast_slave(Harness& h) {
  h.mem->config.ar_ready = 1.0;
  h.mem->config.aw_ready = 1.0;
  h.mem->config.w_ready = 1.0;
  h.mem->config.exokay = 0.0;
}

void fixed_memory_setup(Harness& h, int cycles) {
  standard_setup(h);
  h.response_stall = 0.0;
  fast_slave(h);
  h.mem->config.fixed_latency = true;
  h.mem->config.fixed_cycles = cycles;
}

std::vector<uint64_t> fill_write_buffer(Harness& h, uint64_t first_line) {
  std::vector<uint64_t> held;
  for (int k = 0; k < kWriteBuffers; ++k) {
    uint64_t line = first_line + uint64_t(k);
    h.model.track_line(line, false);
    h.mem->hold_write_line(line);
    held.push_back(line);
    expect_error(transact(h, kOpWrite, kScopeDie, line_addr(line), ~0ull, 16 + k), false, "write-through write");
  }
  h.run(50);
  if (h.mem->writes_in_flight() != kWriteBuffers)
    TB_ERROR("%d AXI writes awaiting B, expected %d", h.mem->writes_in_flight(), kWriteBuffers);
  return held;
}

bool acquire_behind_held_fill(Harness& h, uint64_t line, int& read, int& acquire) {
  h.model.track_line(line, false);
  h.mem->hold_line(line);
  read = post(h, kOpRead, kScopeDevice, line_addr(line), ~0ull, 9);
  wait_line_ar(h, line, 500);
  acquire = post(h, kOpAcquire, kScopeDevice, 0, 0, 13);
  if (!wait_accepted(h, 13, acquire, 500)) {
    TB_ERROR("acquire not accepted");
    return false;
  }
  return true;
}

std::vector<uint64_t> fence_answers;

void watch_fence_answers(Harness& h) {
  fence_answers.clear();
  h.response_hook = [](const Response& rsp, uint64_t cycle) {
    if (rsp.op == kRspAcquireAck || rsp.op == kRspReleaseAck) fence_answers.push_back(cycle);
  };
}

void acquire_bound_setup(Harness& h, int cycles) {
  fixed_memory_setup(h, cycles);
  h.request_idle = 0.0;
  watch_fence_answers(h);
}

uint64_t counted_delay(Harness& h, int key) {
  uint64_t accepted = h.accept_cycle[key], answer = h.answer_cycle[key];
  uint64_t others = 0;
  for (uint64_t cycle : fence_answers) others += cycle > accepted && cycle < answer;
  return answer - accepted - others;
}

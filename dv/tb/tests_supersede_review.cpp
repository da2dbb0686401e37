#include <cstdio>
#include <cstring>

#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kFirstBytes = 0xFFull;  // bytes 0-7, inside sector 0
constexpr uint64_t kRegionBase = 0x000000700000ull;
constexpr int kWriter = 16;
constexpr int kReader = 8;

// Runs up to `limit` cycles and returns whether the request was answered in them.
bool answered_within(Harness& h, int id, int tag, int limit) {
  for (int i = 0; i < limit && !h.stop(); ++i) {
    if (answered(h, id, tag)) return true;
    h.tick();
  }
  return answered(h, id, tag);
}

void wait_clean_done(Harness& h) {
  uint64_t start = h.cycle;
  while (!h.stop() && (h.apb_read(kRegCtrl) & kCtrlCleanBusy) && h.cycle - start < 50000) h.run(30);
  if (h.apb_read(kRegCtrl) & kCtrlCleanBusy) TB_ERROR("CLEAN_BUSY still set 50000 cycles after the region change");
}

struct Handover {
  int write = -1;   // tag of the partial write W
  int read = -1;    // tag of the DEVICE read that supersedes W's entry
  int older = -1;   // AR id of W's entry O
  int newer = -1;   // AR id of the superseding entry N
};

// W allocates O, whose fill is held, and a DEVICE read of the line allocates N, which takes
// over O's write-target mask. N's fill is held as well. Returns false if an entry is missing.
bool hand_over_write(Harness& h, uint64_t addr, const uint8_t* data, Handover* out) {
  uint64_t line = line_of(addr);
  out->write = post(h, kOpWrite, kScopeDie, addr, kFirstBytes, kWriter, data);
  out->older = wait_line_ar(h, line, 2000);
  if (out->older < 0) {
    TB_ERROR("the partial write to line %llx allocated no entry", (unsigned long long)line);
    return false;
  }
  h.mem->hold_read_id(out->older);
  h.run(5);
  out->read = post(h, kOpRead, kScopeDevice, addr, ~0ull, kReader);
  out->newer = wait_line_ar(h, line, 300);
  if (out->newer < 0) {
    TB_ERROR("the DEVICE read of line %llx allocated no entry past the write's entry", (unsigned long long)line);
    return false;
  }
  h.mem->hold_read_id(out->newer);
  h.run(10);
  return true;
}

}  // namespace

// REGION CHANGE UNDER A HANDOVER
// The write-back region loses its policy while W's bytes ride only on N. O's fill is released
// first. W must not be answered while N is held, and the drain of the change must not end
// before N has completed, so the clean walk writes W's bytes back. A remote write and an
// acquire follow, after which a DEVICE read must see the remote bytes, and evicting the set
// must not write stale bytes over them.
BZM_TEST(supersede_wt_region_change) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  h.program_region(7, kRegionBase, kRegionBase + kRegionSpan - 1, kPolicyWb);
  uint64_t line = line_of(kRegionBase) + 1;
  h.model.track_line(line, false);
  uint64_t addr = line_addr(line);
  uint8_t data[kChunkBytes];
  for (int i = 0; i < kChunkBytes; ++i) data[i] = uint8_t(h.rng.next());

  Handover hand;
  if (!hand_over_write(h, addr, data, &hand)) return;
  h.mem->release_read_id(hand.older);
  if (answered_within(h, kWriter, hand.write, 300))
    TB_ERROR("the handed-over write was answered while the superseding entry was held");

  h.program_region(7, kRegionBase, kRegionBase + kRegionSpan - 1, kPolicyUc);
  h.run(300);
  if (!(h.apb_read(kRegCtrl) & kCtrlCleanBusy))
    TB_ERROR("the region change finished while the superseding entry held the write's bytes");
  h.mem->release_read_id(hand.newer);
  expect_error(result(h, kWriter, hand.write), false, "handed-over write");
  Response rsp = result(h, kReader, hand.read);
  expect_error(rsp, false, "superseding DEVICE read");
  expect_bytes(rsp, kFirstBytes, data, "superseding DEVICE read");
  wait_clean_done(h);
  h.drain();
  int written = 0;
  for (int i = 0; i < 8; ++i) written += h.mem->peek(addr + uint64_t(i)) == data[i];
  if (written != 8) TB_ERROR("after the clean walk only %d of the write's 8 bytes are in memory", written);

  // remote write, acquire, then the set is evicted
  h.model.hand_over(line);
  uint8_t remote[kLineBytes];
  for (int b = 0; b < kLineBytes; ++b) {
    remote[b] = uint8_t(h.mem->peek(addr + uint64_t(b)) ^ uint8_t(h.rng.range(1, 255)));
    h.mem->remote_write(h.cycle, addr + uint64_t(b), remote[b], kScopeDevice);
  }
  h.tick();
  transact(h, kOpAcquire, kScopeDevice, 0, 0, 0);
  Response after = transact(h, kOpRead, kScopeDevice, addr, ~0ull, 0);
  expect_error(after, false, "DEVICE read after the remote write");
  expect_bytes(after, ~0ull, remote, "DEVICE read after the remote write");
  for (int k = 1; k <= 20 && !h.stop(); ++k) {
    uint64_t other = line_of(kWbBase) + 1 + uint64_t(k) * kSets;
    h.model.track_line(other, false);
    post(h, kOpRead, kScopeDie, line_addr(other), ~0ull, 8 + (k & 3));
  }
  h.drain();
  int overwritten = 0;
  for (int b = 0; b < kLineBytes; ++b) overwritten += h.mem->peek(addr + uint64_t(b)) != remote[b];
  if (overwritten != 0) TB_ERROR("evicting the set overwrote %d remote bytes in memory", overwritten);
}

// WRITER'S OWN READ AFTER A HANDOVER
// O's fill is released while N is held, the region then leaves write-back, and the writer reads
// its bytes as uncached, streaming and write-through. W must not be answered while N is held.
// A read accepted after W's answer must return W's bytes, which the scoreboard checks too.
BZM_TEST(supersede_wt_uncached_read) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  int round = 0;
  for (int policy : {int(kPolicyUc), int(kPolicyStream), int(kPolicyWt)}) {
    uint64_t base = kRegionBase + uint64_t(round) * kRegionSpan;
    h.program_region(7, base, base + kRegionSpan - 1, kPolicyWb);
    uint64_t line = line_of(base) + 1;
    h.model.track_line(line, false);
    uint64_t addr = line_addr(line);
    uint8_t data[kChunkBytes];
    for (int i = 0; i < kChunkBytes; ++i) data[i] = uint8_t(h.rng.next());
    char what[96];

    Handover hand;
    if (!hand_over_write(h, addr, data, &hand)) return;
    h.mem->release_read_id(hand.older);
    bool acked = answered_within(h, kWriter, hand.write, 100);
    if (acked) TB_ERROR("policy %d: the handed-over write was answered while the superseding entry was held", policy);

    h.program_region(7, base, base + kRegionSpan - 1, policy);
    int own = post(h, kOpRead, kScopeDie, addr, ~0ull, kWriter);
    h.run(300);
    h.mem->release_read_id(hand.newer);
    std::snprintf(what, sizeof what, "policy %d: handed-over write", policy);
    expect_error(result(h, kWriter, hand.write), false, what);
    Response rsp = result(h, kWriter, own);
    std::snprintf(what, sizeof what, "policy %d: writer's read after the change", policy);
    expect_error(rsp, false, what);
    if (acked) expect_bytes(rsp, kFirstBytes, data, what);
    result(h, kReader, hand.read);
    wait_clean_done(h);

    // read again now that W is answered
    rsp = transact(h, kOpRead, kScopeDie, addr, ~0ull, kWriter);
    std::snprintf(what, sizeof what, "policy %d: writer's read after the write's answer", policy);
    expect_error(rsp, false, what);
    expect_bytes(rsp, kFirstBytes, data, what);
    h.drain();
    ++round;
  }
}

// FILL ERROR UNDER A HANDOVER
// SLVERR on N's fill (rounds 0 and 1) or on O's fill (rounds 2 and 3), with either fill
// released first. W's bytes reach the line only by N's fill, so W takes N's status alone.
// The DEVICE read takes N's error, and the writer's later read takes the poison of N's error.
BZM_TEST(supersede_wt_fill_error) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  for (int round = 0; round < 4 && !h.stop(); ++round) {
    bool error_on_newer = round < 2;
    bool newer_first = round & 1;
    uint64_t line = line_of(kWbBase) + 400 + uint64_t(round);
    h.model.track_line(line, false);
    uint64_t addr = line_addr(line);
    uint8_t data[kChunkBytes];
    for (int i = 0; i < kChunkBytes; ++i) data[i] = uint8_t(h.rng.next());
    char what[96];

    if (!error_on_newer) h.mem->force_read_error(line, kRespSlvErr);
    int write = post(h, kOpWrite, kScopeDie, addr, kFirstBytes, kWriter, data);
    int older = wait_line_ar(h, line, 2000);
    if (older < 0) {
      TB_ERROR("round %d: the partial write allocated no entry", round);
      break;
    }
    h.mem->hold_read_id(older);
    h.run(5);
    if (error_on_newer) h.mem->force_read_error(line, kRespSlvErr);
    int read = post(h, kOpRead, kScopeDevice, addr, ~0ull, kReader);
    int newer = wait_line_ar(h, line, 300);
    if (newer < 0) {
      TB_ERROR("round %d: the DEVICE read allocated no entry past the write's entry", round);
      break;
    }
    h.mem->hold_read_id(newer);
    h.run(20);
    h.mem->release_read_id(newer_first ? newer : older);
    h.run(600);
    h.mem->release_read_id(newer_first ? older : newer);

    std::snprintf(what, sizeof what, "round %d: handed-over write", round);
    expect_error(result(h, kWriter, write), error_on_newer, what);
    std::snprintf(what, sizeof what, "round %d: superseding DEVICE read", round);
    Response rsp = result(h, kReader, read);
    expect_error(rsp, error_on_newer, what);
    if (!error_on_newer) expect_bytes(rsp, kFirstBytes, data, what);
    h.run(50);
    std::snprintf(what, sizeof what, "round %d: writer's later read", round);
    rsp = transact(h, kOpRead, kScopeDie, addr, ~0ull, kWriter);
    expect_error(rsp, error_on_newer, what);
    if (!error_on_newer) expect_bytes(rsp, kFirstBytes, data, what);
    h.drain();
  }
}

// ANSWER OF A HANDED-OVER WRITE
// W allocates O, a DIE read R of W's sector joins O as a read target after W, and a DEVICE read
// supersedes O with N, which carries W's bytes. SLVERR falls on O (rounds 0 and 1) or on N
// (rounds 2 and 3), with either fill released first. W is answered OKAY exactly when N's fill
// succeeds, and R, whose data holds W's bytes, is answered with an error in every round. Reads
// of another group and of the writer then see W or get N's poison, and once the set is
// evicted, memory holds W's bytes when W was answered OKAY and the old bytes when it was not.
BZM_TEST(supersede_wt_answer_follows_fill) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  const int merger = 24, checker = 40;
  for (int round = 0; round < 4 && !h.stop(); ++round) {
    bool error_on_newer = round & 2;
    bool newer_first = round & 1;
    uint64_t line = line_of(kWbBase) + 420 + uint64_t(round);
    h.model.track_line(line, false);
    uint64_t addr = line_addr(line);
    uint8_t before[kChunkBytes];
    memory_chunk(h, addr, before);
    uint8_t data[kChunkBytes];
    for (int i = 0; i < kChunkBytes; ++i) data[i] = uint8_t(before[i] ^ uint8_t(h.rng.range(1, 255)));
    char what[96];

    if (!error_on_newer) h.mem->force_read_error(line, kRespSlvErr);
    int write = post(h, kOpWrite, kScopeDie, addr, kFirstBytes, kWriter, data);
    int older = wait_line_ar(h, line, 2000);
    if (older < 0) {
      TB_ERROR("round %d: the partial write allocated no entry", round);
      break;
    }
    h.mem->hold_read_id(older);
    h.run(5);
    int merged = post(h, kOpRead, kScopeDie, addr, 0xFFFFFFFFull, merger);
    if (wait_line_ar(h, line, 25) >= 0) TB_ERROR("round %d: the DIE read did not join the write's entry", round);
    if (error_on_newer) h.mem->force_read_error(line, kRespSlvErr);
    int read = post(h, kOpRead, kScopeDevice, addr, ~0ull, kReader);
    int newer = wait_line_ar(h, line, 300);
    if (newer < 0) {
      TB_ERROR("round %d: the DEVICE read allocated no entry past the write's entry", round);
      break;
    }
    h.mem->hold_read_id(newer);
    h.run(20);
    h.mem->release_read_id(newer_first ? newer : older);
    h.run(600);
    h.mem->release_read_id(newer_first ? older : newer);

    std::snprintf(what, sizeof what, "round %d: handed-over write", round);
    expect_error(result(h, kWriter, write), error_on_newer, what);
    std::snprintf(what, sizeof what, "round %d: read target of the older entry after the write", round);
    expect_error(result(h, merger, merged), true, what);
    std::snprintf(what, sizeof what, "round %d: superseding DEVICE read", round);
    Response rsp = result(h, kReader, read);
    expect_error(rsp, error_on_newer, what);
    if (!error_on_newer) expect_bytes(rsp, kFirstBytes, data, what);
    h.run(50);
    for (int reader : {checker, kWriter}) {
      std::snprintf(what, sizeof what, "round %d: later read of requester %d", round, reader);
      rsp = transact(h, kOpRead, kScopeDie, addr, ~0ull, reader);
      expect_error(rsp, error_on_newer, what);
      if (!error_on_newer) expect_bytes(rsp, kFirstBytes, data, what);
    }

    // the line leaves the cache: written back, or dropped with its poison
    for (int k = 1; k <= 32 && !h.stop(); ++k) {
      uint64_t other = line + uint64_t(k) * kSets;
      h.model.track_line(other, false);
      transact(h, kOpRead, kScopeDie, line_addr(other), ~0ull, checker);
    }
    h.drain();
    int landed = 0;
    for (int i = 0; i < 8; ++i) landed += h.mem->peek(addr + uint64_t(i)) == data[i];
    if (error_on_newer && landed != 0)
      TB_ERROR("round %d: %d bytes of the write answered with an error reached memory", round, landed);
    if (!error_on_newer && landed != 8)
      TB_ERROR("round %d: only %d of the 8 bytes of the write answered OKAY reached memory", round, landed);
    std::snprintf(what, sizeof what, "round %d: read after the eviction", round);
    rsp = transact(h, kOpRead, kScopeDie, addr, ~0ull, checker);
    expect_error(rsp, false, what);
    expect_bytes(rsp, kFirstBytes, error_on_newer ? before : data, what);
    h.drain();
  }
}

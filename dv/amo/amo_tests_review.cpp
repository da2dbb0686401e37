#include <cinttypes>

#include "amo_steps.h"
#include "amo_tests.h"
#include "bzm_amo_regs.h"

namespace {

uint32_t memory_word(AmoHarness& h, uint64_t addr) { return uint32_t(h.store.read(addr, 4)); }

}  // namespace

// DESIGN REVIEW FINDINGS
// A1: a plain write waits in the slice while an atomic of the same group on its word follows.
// The unit's fetch must wait for the write's answer, so the atomic sees the write.
AMO_TEST(amo_review_a1_write) {
  setup(h);
  uint64_t word = kRegionBase[0] + 0x500 + 8;
  h.slice.config.line_delay[word >> 7] = 300;
  auto write = plain(kReqWrite, word, 0xFull << (word & 63), 0, 12, h.alloc_tag(12));
  uint32_t five = 5;
  std::memcpy(write.data + (word & 63), &five, 4);
  h.send(write);
  auto rsp = add_one(h, 13, word, 1, 0);
  if (rsp.error) TB_ERROR("atomic answered with error");
  if (old_value(rsp, word) != 5) TB_ERROR("atomic after a same-group write returned %u, expected 5", old_value(rsp, word));
  h.wait_idle();
  h.check_words_final(0);
}

// A1, drop case: a plain read waits in the slice when a far atomic drops its chunk. The drop
// must follow the read, or the read puts the old value back into the slice after the drop.
AMO_TEST(amo_review_a1_drop) {
  setup(h);
  uint64_t word = kRegionBase[kPolicyWriteThrough] + 0x600 + 4;
  // The far atomic takes the longest memory latency, so a read that the drop does not wait for
  // lands between the drop and the atomic and copies the old value into the slice.
  h.far.config.latency_min = h.far.config.latency_max;
  h.slice.config.line_delay[word >> 7] = 150;
  auto read = plain(kReqRead, word, ~0ull, 0, 8, h.alloc_tag(8));
  h.send(read);
  auto rsp = add_one(h, 9, word, 1, 1);
  if (rsp.error) TB_ERROR("far atomic answered with error");
  h.wait_response(8, read.tag);
  h.slice.config.line_delay.clear();
  h.wait_idle();
  AmoResponse after;
  h.read_chunk(9, word, &after);
  if (old_value(after, word) != old_value(rsp, word) + 1)
    TB_ERROR("DIE read after the far atomic sees %u, expected %u", old_value(after, word), old_value(rsp, word) + 1);
  h.check_words_final(0);
}

// A2: the fences the unit sends for an atomic with release and acquire semantics are answered
// to the unit, never upstream, and a requester with three releases outstanding gets no fourth.
AMO_TEST(amo_review_a2) {
  setup(h);
  uint64_t word = kRegionBase[0] + 0x700;
  h.slice.keep_events = true;
  for (int sem : {kSemRelease, kSemAcquire, kSemAcqRel}) {
    size_t first = h.slice.events.size();
    auto rsp = add_one(h, 5, word, 1, 1, sem);
    if (rsp.error) TB_ERROR("atomic with semantics %d answered with error", sem);

    // the fences of the atomic reach the slice under its requester's id and scope
    bool release = false, acquire = false, acquire_answered = false;
    for (size_t k = first; k < h.slice.events.size(); ++k) {
      const auto& event = h.slice.events[k];
      if (event.req.id != 5 || event.req.scope != 1) continue;
      if (!event.answer && event.req.op == kReqRelease) release = true;
      if (!event.answer && event.req.op == kReqAcquire) acquire = true;
      if (event.answer && event.req.op == kReqAcquire) acquire_answered = true;
    }
    bool wants_release = sem == kSemRelease || sem == kSemAcqRel;
    bool wants_acquire = sem == kSemAcquire || sem == kSemAcqRel;
    if (release != wants_release) TB_ERROR("semantics %d: RELEASE of the requester %s", sem, release ? "sent" : "missing");
    if (acquire != wants_acquire) TB_ERROR("semantics %d: ACQUIRE of the requester %s", sem, acquire ? "sent" : "missing");
    if (wants_acquire && !acquire_answered) TB_ERROR("semantics %d: atomic answered before its ACQUIRE", sem);
  }

  // three plain releases held in the slice, then an atomic with release semantics
  // The releases are at DIE scope, because a wider one waits for the unit's own release first.
  h.slice.hold(true);
  std::vector<int> tags;
  for (int k = 0; k < 3; ++k) {
    auto release = plain(kReqRelease, 0, 0, 0, 5, h.alloc_tag(5));
    h.send(release);
    tags.push_back(release.tag);
  }
  h.run(100);
  if (h.slice.releases_outstanding(5) != 3)
    TB_ERROR("%d releases of id 5 at the slice, expected 3", h.slice.releases_outstanding(5));
  auto req = atomic(kReqAtomic, kAmoAdd, kTypeU32, word, 0xF, 1, kSemRelease, 5, h.alloc_tag(5));
  req.set_operand(0, 1);
  h.send(req);
  h.run(400);
  if (h.slice.releases_outstanding(5) > 3) TB_ERROR("four releases of one id at the slice");
  if (h.answers.count(AmoHarness::key(5, req.tag))) TB_ERROR("atomic with release answered before the earlier releases");
  h.slice.hold(false);
  for (int tag : tags) h.wait_response(5, tag);
  h.wait_response(5, req.tag);
  h.wait_idle();
  h.check_words_final(0);
}

// A3: a DIE atomic leaves the word dirty in the buffer; a DEVICE atomic on it then goes far. The
// buffer's bytes must reach memory before the far atomic, and never overwrite it later.
AMO_TEST(amo_review_a3) {
  setup(h);
  uint64_t word = kRegionBase[kPolicyWriteThrough] + 0x800 + 12;
  for (int round = 0; round < 4; ++round) {
    add_one(h, 3, word, 1, 0);
    add_one(h, 4, word, 1, 1);
  }
  h.wait_idle();
  h.run(2000);  // past the age limit, so a late write of the buffer would show
  h.wait_idle();
  h.check_words_final(0);
  uint32_t memory = memory_word(h, word);
  AmoResponse read;
  h.read_chunk(4, word, &read);
  if (old_value(read, word) != memory) TB_ERROR("memory holds %u, the slice %u", memory, old_value(read, word));
}

// A4: local DIE reductions on bins of a write-through region, then an EXCH with release at
// DEVICE on a far flag. Memory must hold the bins when the flag is performed.
AMO_TEST(amo_review_a4) {
  setup(h);
  uint64_t bins = kRegionBase[kPolicyWriteThrough] + 0x900;
  uint64_t flag = kRegionBase[kPolicyWriteThrough] + 0xA00;
  std::map<uint64_t, uint32_t> expected;
  for (int k = 0; k < 4; ++k) expected[bins + uint64_t(k) * 4] = memory_word(h, bins + uint64_t(k) * 4);
  for (int n = 0; n < 20; ++n) {
    uint64_t addr = bins + uint64_t(n % 4) * 4;
    add_one(h, 1 + n % 8, addr, 1, 0, kSemRelaxed, kReqReduce);
    expected[addr] += 1;
  }
  bool checked = false;
  h.far.on_perform = [&](const FarRecord& record) {
    if (record.addr != flag) return;
    checked = true;
    for (auto& bin : expected)
      if (memory_word(h, bin.first) != bin.second)
        TB_ERROR("flag performed while memory holds %u for a bin, expected %u", memory_word(h, bin.first), bin.second);
  };
  auto req = atomic(kReqAtomic, kAmoExch, kTypeU32, flag, 0xF, 1, kSemRelease, 20, h.alloc_tag(20));
  req.set_operand(0, 1);
  auto rsp = one(h, req);
  if (rsp.error) TB_ERROR("flag exchange answered with error");
  if (!checked) TB_ERROR("the flag was not performed far");
  h.wait_idle();
  h.check_words_final(0);
}

// A4, error case: the unit's write of the bins fails at memory, so its own release fails and the
// atomic with release is answered with error.
AMO_TEST(amo_review_a4_error) {
  setup(h);
  uint64_t bins = kRegionBase[kPolicyWriteThrough] + 0xB00;
  uint64_t flag = kRegionBase[kPolicyWriteThrough] + 0xC00;
  h.board.error_lines.insert(flag >> 7);
  add_one(h, 1, bins, 1, 0, kSemRelaxed, kReqReduce);
  h.slice.config.error_lines.insert(bins >> 7);
  h.slice.config.write_error = 1.0;
  auto req = atomic(kReqAtomic, kAmoExch, kTypeU32, flag, 0xF, 1, kSemRelease, 20, h.alloc_tag(20));
  req.set_operand(0, 1);
  auto rsp = one(h, req);
  if (!rsp.error) TB_ERROR("atomic whose release waited on a failed write answered without error");
  h.slice.config.write_error = 0;
  h.wait_idle();
  uint32_t status = h.apb_read(BZM_AMO_ERR_STATUS_OFFSET);
  if (!(status & BZM_AMO_ERR_STATUS_REL_ERR_MASK)) TB_ERROR("ERR_STATUS.REL_ERR not set");
  if (h.apb_read(BZM_AMO_CNT_REL_ERR_OFFSET) < 1) TB_ERROR("CNT_REL_ERR not counted");
}

// A5: with a short age limit the hot chunk is written again and again; atomics never wait for
// those writes, so each is answered within 6 cycles.
AMO_TEST(amo_review_a5) {
  setup(h);
  h.response_stall = 0;
  h.apb_write(BZM_AMO_AGE_LIMIT_OFFSET, 2);
  h.slice.config.latency_min = 6;
  h.slice.config.latency_max = 12;
  uint64_t chunk = kRegionBase[0] + 0xD00;
  add_one(h, 1, chunk, 1, 0);  // fetch
  h.accept_cycle.clear();
  h.answer_cycle.clear();
  for (int n = 0; n < 200 && !h.hung; ++n) add_one(h, 2 + n % 40, chunk + uint64_t(n % 16) * 4, 1, 0);
  uint64_t worst = 0;
  for (auto& entry : h.answer_cycle) {
    auto accept = h.accept_cycle.find(entry.first);
    if (accept != h.accept_cycle.end() && entry.second >= accept->second)
      worst = std::max(worst, entry.second - accept->second);
  }
  std::printf("A5: %" PRIu64 " unit writes of the chunk, worst %" PRIu64 " cycles\n", h.slice.own_writes, worst);
  if (h.slice.own_writes < 10) TB_ERROR("the age limit caused only %" PRIu64 " writes", h.slice.own_writes);
  if (worst > 6) TB_ERROR("an atomic waited %" PRIu64 " cycles on a chunk with writes in flight", worst);
  h.wait_idle();
  h.check_words_final(0);
}

// ORDERING OF PLAIN REQUESTS AND THE BUFFER
// A plain write to a buffered chunk frees its entry, so the next atomic fetches the chunk again
// and sees the write; a plain read leaves the entry valid.
AMO_TEST(amo_plain_meets_buffer) {
  setup(h);
  uint64_t chunk = kRegionBase[0] + 0xF00;
  add_one(h, 1, chunk, 1, 0);
  uint64_t fetches = h.slice.own_fetches;
  if (fetches != 1) TB_ERROR("%" PRIu64 " fetches for the first atomic of a chunk", fetches);

  AmoResponse read;
  h.read_chunk(20, chunk, &read);
  add_one(h, 1, chunk, 1, 0);
  if (h.slice.own_fetches != fetches) TB_ERROR("a plain read freed the buffer entry");

  AmoRequest write;
  write.op = kReqWrite;
  write.addr = chunk;
  write.mask = 0xFull << 8;
  std::memset(write.data, 0x5C, sizeof write.data);
  write.id = 24;
  one(h, write);
  auto rsp = add_one(h, 1, chunk + 8, 1, 0);
  if (h.slice.own_fetches != fetches + 1) TB_ERROR("the atomic after a plain write did not fetch the chunk again");
  if (old_value(rsp, chunk + 8) != 0x5C5C5C5C) TB_ERROR("the atomic after a plain write returned %08x", old_value(rsp, chunk + 8));
  h.wait_idle();
  h.check_words_final(0);
}

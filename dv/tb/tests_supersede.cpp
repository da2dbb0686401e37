#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kFirstBytes = 0xFFull;  // bytes 0-7, inside sector 0

}  // namespace

// WRITE TARGETS UNDER A SUPERSEDE
// A partial write-back write to an absent line allocates E0 with itself as the write target, and
// E0's fill is held before its first beat or stopped after 1 to 3 beats. A DEVICE read of the
// written sector must allocate E1 at once, which takes over E0's write target. In half of the
// rounds E1 is held too and a SYSTEM read supersedes it with E2. The fills are released oldest
// or newest first. Every read of the sector returns the write's bytes, and so do later reads.
BZM_TEST(supersede_write_targets) {
  standard_setup(h);
  h.response_stall = 0.0;
  h.mem->config.snapshot = 1.0;
  const int writer = 16, device_reader = 8, system_reader = 0;
  for (int round = 0; round < 16 && !h.stop(); ++round) {
    uint64_t line = line_of(kWbBase) + 300 + uint64_t(round);
    h.model.track_line(line, false);
    uint64_t addr = line_addr(line);
    uint8_t data[kChunkBytes];
    for (int i = 0; i < kChunkBytes; ++i) data[i] = uint8_t(h.rng.next());
    char what[96];

    int write = post(h, kOpWrite, kScopeDie, addr, kFirstBytes, writer, data);
    int first = wait_line_ar(h, line, 2000);
    if (first < 0) {
      TB_ERROR("round %d: the partial write allocated no entry", round);
      break;
    }
    int beats = round % 4;
    if (beats == 0) {
      h.mem->hold_read_id(first);
    } else {
      h.mem->stop_read_after(first, beats);
      uint64_t r_beats = h.mem->r_beats;
      for (int i = 0; i < 600 && h.mem->r_beats < r_beats + uint64_t(beats) && !h.stop(); ++i) h.tick();
    }
    h.run(1 + round % 3);

    int device = post(h, kOpRead, kScopeDevice, addr, ~0ull, device_reader);
    int second = wait_line_ar(h, line, 300);
    if (second < 0) TB_ERROR("round %d: DEVICE read allocated no entry while E0 held %d beats", round, beats);
    bool third_entry = round & 4;
    int system = -1;
    if (third_entry && second >= 0) {
      h.mem->hold_read_id(second);
      system = post(h, kOpRead, kScopeSystem, addr, ~0ull, system_reader);
      if (wait_line_ar(h, line, 300) < 0) TB_ERROR("round %d: SYSTEM read allocated no entry past E1", round);
    }
    h.run(40);

    bool oldest_first = round & 8;
    if (!oldest_first && second >= 0) h.mem->release_read_id(second);
    h.run(150);
    h.mem->release_read_id(first);
    h.mem->resume_read(first);
    h.run(150);
    if (second >= 0) h.mem->release_read_id(second);

    std::snprintf(what, sizeof what, "round %d: write target under a supersede", round);
    expect_error(result(h, writer, write), false, what);
    std::snprintf(what, sizeof what, "round %d: DEVICE read that took over a write target", round);
    Response rsp = result(h, device_reader, device);
    expect_error(rsp, false, what);
    expect_bytes(rsp, kFirstBytes, data, what);
    if (system >= 0) {
      std::snprintf(what, sizeof what, "round %d: SYSTEM read past the DEVICE entry", round);
      rsp = result(h, system_reader, system);
      expect_error(rsp, false, what);
      expect_bytes(rsp, kFirstBytes, data, what);
    }

    h.run(50);
    std::snprintf(what, sizeof what, "round %d: later read of the written bytes", round);
    expect_bytes(transact(h, kOpRead, kScopeDie, addr, ~0ull, writer), kFirstBytes, data, what);
    expect_bytes(transact(h, kOpRead, kScopeDevice, addr, ~0ull, device_reader), kFirstBytes, data, what);
    h.drain();
  }
}

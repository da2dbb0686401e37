#include "tests.h"
#include "traffic.h"

namespace {

constexpr uint64_t kFirstSector = 0xFFFFFFFFull;  // sector 0 of the low half, sector 2 of the high one
constexpr int kReader = 0;
constexpr int kFirstWriter = 1;

enum class Hold { kB, kArReady };

// AXI events of one line, taken after every edge
struct LineEvents {
  uint64_t line = 0;
  std::vector<uint64_t> ar_cycles;
  std::vector<int> ar_ids;
  std::vector<uint64_t> rlast_cycles;
  std::vector<uint64_t> aw_cycles;
  std::vector<uint64_t> b_cycles;
  std::vector<int> b_resps;
  uint64_t ar_seen = 0, aw_seen = 0, b_seen = 0, rlast_seen = kNever;

  LineEvents(Harness& h, uint64_t watched) : line(watched) {
    ar_seen = h.mem->ar_count;
    aw_seen = h.mem->aw_count;
    b_seen = h.mem->b_count;
    rlast_seen = h.mem->last_rlast_cycle;
  }

  void update(Harness& h) {
    AxiMem& mem = *h.mem;
    if (mem.ar_count != ar_seen) {
      ar_seen = mem.ar_count;
      if (line_of(mem.last_ar_addr) == line) {
        ar_cycles.push_back(mem.last_ar_cycle);
        ar_ids.push_back(mem.last_ar_id);
        rlast_cycles.push_back(kNever);
      }
    }
    if (mem.last_rlast_cycle != rlast_seen) {
      rlast_seen = mem.last_rlast_cycle;
      if (line_of(mem.last_rlast_addr) == line)
        for (size_t i = 0; i < ar_ids.size(); ++i)
          if (ar_ids[i] == mem.last_rlast_id && rlast_cycles[i] == kNever) {
            rlast_cycles[i] = mem.last_rlast_cycle;
            break;
          }
    }
    if (mem.aw_count != aw_seen) {
      aw_seen = mem.aw_count;
      if (line_of(mem.last_aw_addr) == line) aw_cycles.push_back(h.cycle - 1);
    }
    if (mem.b_count != b_seen) {
      b_seen = mem.b_count;
      if (mem.last_b_line == line) {
        b_cycles.push_back(mem.last_b_cycle);
        b_resps.push_back(mem.last_b_resp);
      }
    }
  }
};

const char* writer_name(int writer) {
  if (writer == kReader) return "own";
  return (writer >> 2) == (kReader >> 2) ? "same group" : "other group";
}

// ONE ROUND
// Requester 1 writes sector 2 of the line and its B is held, or it completes and ARREADY is
// held low instead. Requester 0 reads half 0 (sectors 0 and 1), and then `writer` writes
// sector 0 while the read's fill cannot start.
void run_round(Harness& h, int policy, Hold hold, bool b_error, int writer, bool full, uint64_t line) {
  char what[160];
  std::snprintf(what, sizeof what, "%s line %llx, %s write, %s mask, %s%s", policy_name(policy),
                (unsigned long long)line, writer_name(writer), full ? "full" : "partial",
                hold == Hold::kB ? "B held" : "ARREADY low", b_error ? " with error" : "");
  h.model.track_line(line, false);
  uint64_t low = line_addr(line);
  LineEvents events(h, line);
  h.tick_hook = [&](uint64_t) { events.update(h); };
  struct Restore {
    Harness& h;
    ~Restore() {
      h.tick_hook = nullptr;
      h.mem->config.ar_ready = 0.8;
    }
  } restore{h};

  // earlier write of another sector
  if (hold == Hold::kB) {
    h.mem->hold_b(line);
    if (b_error) h.mem->force_write_error(line, h.rng.chance(0.5) ? kRespSlvErr : kRespDecErr);
  }
  int first = post(h, kOpWrite, kScopeDie, low + 64, kFirstSector, kFirstWriter);
  expect_error(result(h, kFirstWriter, first), false, what);
  if (!wait_for(h, [&] { return !events.aw_cycles.empty(); }, 3000, what)) return;
  if (hold == Hold::kArReady) {
    if (!wait_for(h, [&] { return !events.b_cycles.empty(); }, 3000, what)) return;
    h.mem->config.ar_ready = 0.0;
  }

  // read of half 0, held
  uint8_t before[kChunkBytes];
  memory_chunk(h, low, before);
  int read = post(h, kOpRead, kScopeDie, low, ~0ull, kReader);
  h.run(80);
  if (!events.ar_cycles.empty())
    TB_ERROR("%s: AR of the read @%llu while the earlier write's B is held", what,
             (unsigned long long)events.ar_cycles[0]);
  if (answered(h, kReader, read)) TB_ERROR("%s: read answered before its fill could start", what);

  // later write to sector 0
  uint8_t data[kChunkBytes];
  random_chunk(h, data);
  uint64_t mask = full ? kFirstSector : ((h.rng.next() & 0x7FFFFFFFull) | 1);
  int write = post(h, kOpWrite, kScopeDie, low, mask, writer, data);
  h.run(150);
  bool same_group = (writer >> 2) == (kReader >> 2);
  if (same_group && answered(h, writer, write))
    TB_ERROR("%s: later write answered @%llu while the read's fill is held", what,
             (unsigned long long)h.answer_cycle[Harness::key(writer, write)]);

  if (hold == Hold::kB)
    h.mem->release_b(line);
  else
    h.mem->config.ar_ready = 0.8;
  Response read_rsp = result(h, kReader, read);
  Response write_rsp = result(h, writer, write);
  if (!h.wait_idle()) return;
  uint64_t read_answer = h.answer_cycle[Harness::key(kReader, read)];
  uint64_t write_answer = h.answer_cycle[Harness::key(writer, write)];
  uint64_t fill_end = events.rlast_cycles.empty() ? kNever : events.rlast_cycles[0];
  TB_INFO("%s: first B @%llu, read AR @%lld last R @%lld answered @%llu, write answered @%llu AW @%lld",
          what, (unsigned long long)(events.b_cycles.empty() ? 0 : events.b_cycles[0]),
          events.ar_cycles.empty() ? -1ll : (long long)events.ar_cycles[0],
          fill_end == kNever ? -1ll : (long long)fill_end, (unsigned long long)read_answer,
          (unsigned long long)write_answer,
          events.aw_cycles.size() > 1 ? (long long)events.aw_cycles[1] : -1ll);

  // answers
  expect_error(write_rsp, false, what);
  if (b_error) {
    expect_error(read_rsp, true, what);
    if (!events.ar_cycles.empty())
      TB_ERROR("%s: AR of the read @%llu after the earlier write's B error", what,
               (unsigned long long)events.ar_cycles[0]);
    if (same_group && !events.b_cycles.empty() && write_answer <= events.b_cycles[0])
      TB_ERROR("%s: later write answered @%llu, not after the failed B @%llu that ends the read", what,
               (unsigned long long)write_answer, (unsigned long long)events.b_cycles[0]);
  } else {
    expect_error(read_rsp, false, what);
    if (events.ar_cycles.empty() || fill_end == kNever) {
      TB_ERROR("%s: no complete downstream read of the line", what);
    } else {
      if (hold == Hold::kB && events.ar_cycles[0] <= events.b_cycles[0])
        TB_ERROR("%s: AR of the read @%llu before the earlier write's B @%llu", what,
                 (unsigned long long)events.ar_cycles[0], (unsigned long long)events.b_cycles[0]);
      if (same_group && write_answer <= fill_end)
        TB_ERROR("%s: later write answered @%llu, before the read's last R beat @%llu", what,
                 (unsigned long long)write_answer, (unsigned long long)fill_end);
      if (same_group && events.aw_cycles.size() > 1 && events.aw_cycles[1] <= fill_end)
        TB_ERROR("%s: AW of the later write @%llu, before the read's last R beat @%llu", what,
                 (unsigned long long)events.aw_cycles[1], (unsigned long long)fill_end);
    }

    // returned bytes
    for (int i = 0; i < kChunkBytes; ++i) {
      bool newer = (mask >> i & 1) && read_rsp.data[i] == data[i];
      if (read_rsp.data[i] == before[i] || (!same_group && newer)) continue;
      TB_ERROR("%s: read byte %d is %02x, expected %02x from before the write%s", what, i,
               read_rsp.data[i], before[i], same_group ? "" : " or its own value");
      break;
    }
  }
  if (events.aw_cycles.size() != 2)
    TB_ERROR("%s: %zu AWs of the line, expected the two writes", what, events.aw_cycles.size());

  // a read after the answer sees the write
  if (b_error && policy == kPolicyWt) {
    h.apb_write(kRegFwtCtrl, 1);
  } else {
    if (b_error) h.apb_write(kRegFwtCtrl, 1);
    Response after = transact(h, kOpRead, kScopeDie, low, ~0ull, kReader);
    uint8_t expected[kChunkBytes];
    for (int i = 0; i < kChunkBytes; ++i) expected[i] = (mask >> i & 1) ? data[i] : before[i];
    expect_error(after, false, what);
    expect_bytes(after, ~0ull, expected, what);
  }
  h.wait_idle();
}

void run_rounds(Harness& h, int policy, Hold hold, bool b_error) {
  standard_setup(h);
  uint64_t line = line_of(policy_base(policy)) + 96;
  for (int writer : {kReader, 2, 4})
    for (bool full : {false, true}) {
      if (h.stop()) return;
      run_round(h, policy, hold, b_error, writer, full, line++);
    }
  h.drain();
}

}  // namespace

// A NO-ALLOCATE READ AND A LATER WRITE OF ITS REQUESTER
BZM_TEST(own_order_stream_b_held) { run_rounds(h, kPolicyStream, Hold::kB, false); }
BZM_TEST(own_order_stream_ar_held) { run_rounds(h, kPolicyStream, Hold::kArReady, false); }
BZM_TEST(own_order_stream_b_error) { run_rounds(h, kPolicyStream, Hold::kB, true); }
BZM_TEST(own_order_uc_b_held) { run_rounds(h, kPolicyUc, Hold::kB, false); }
BZM_TEST(own_order_uc_ar_held) { run_rounds(h, kPolicyUc, Hold::kArReady, false); }
BZM_TEST(own_order_uc_b_error) { run_rounds(h, kPolicyUc, Hold::kB, true); }
BZM_TEST(own_order_wt_b_held) { run_rounds(h, kPolicyWt, Hold::kB, false); }
BZM_TEST(own_order_wt_ar_held) { run_rounds(h, kPolicyWt, Hold::kArReady, false); }
BZM_TEST(own_order_wt_b_error) { run_rounds(h, kPolicyWt, Hold::kB, true); }

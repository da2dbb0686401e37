#include <cinttypes>

#include "amo_steps.h"
#include "amo_tests.h"
#include "bzm_amo_regs.h"

namespace {

// Runs random atomics of one placement cell and checks that they went where the table puts them.
void placement_run(AmoHarness& h, int policy, int scope, uint64_t cycles) {
  setup(h);
  h.board.acceptance_order = true;
  Mix mix;
  mix.base = kRegionBase[policy];
  mix.scope = scope;
  uint64_t fetches = h.slice.own_fetches;
  random_run(h, mix, cycles);
  bool far = far_placed(policy, scope);
  uint64_t fetched = h.slice.own_fetches - fetches;
  std::printf("placement %s at %s: %" PRIu64 " fetches, %" PRIu64 " AXI atomics\n",
              policy == 0 ? "WB" : policy == 1 ? "WT" : policy == 2 ? "STREAM" : "UC", scope_name(scope), fetched,
              h.far.aw_count);
  // The final reads are plain and fetch nothing, so any fetch came from an atomic.
  if (far && fetched) TB_ERROR("far cell: %" PRIu64 " fetches of the buffer", fetched);
  if (far && h.far.aw_count == 0) TB_ERROR("far cell: no AXI atomic issued");
  if (!far && h.far.aw_count) TB_ERROR("local cell: %" PRIu64 " AXI atomics", h.far.aw_count);
  if (!far && fetched == 0) TB_ERROR("local cell: no fetch");
}

// Every operation and type answered with some lanes, and CAS both matching and failing.
void require_every_operation(AmoHarness& h) {
  auto& board = h.board;
  for (int type = 0; type < kAmoTypes; ++type)
    for (int op = 0; op < kAmoOps; ++op)
      if (amo_legal(op, type, false) && board.lane_counts[type][op] == 0)
        TB_ERROR("no lane of %s.%s answered", amo_op_name(op), amo_type_name(type));
  if (board.cas_matched == 0 || board.cas_failed == 0)
    TB_ERROR("CAS lanes: %" PRIu64 " matched and %" PRIu64 " failed, both are needed", board.cas_matched, board.cas_failed);
}

}  // namespace

// OPERATIONS AND TYPES AGAINST THE MODEL
AMO_TEST(amo_ops_local) {
  placement_run(h, kPolicyWriteBack, 0, 20000);
  require_every_operation(h);
}

AMO_TEST(amo_ops_far) {
  placement_run(h, kPolicyWriteThrough, 1, 60000);
  require_every_operation(h);
}

AMO_TEST(amo_ops_lanes_hot) {
  setup(h);
  h.board.acceptance_order = true;
  Mix mix;
  mix.chunks = 2;
  mix.max_outstanding = 3;
  mix.release = mix.acquire = 0;
  random_run(h, mix, 20000);
}

// Every cell of the placement table.
AMO_TEST(amo_placement) {
  for (int policy = 0; policy < 4; ++policy)
    for (int scope = 0; scope < 3; ++scope) {
      h.far.aw_count = 0;
      placement_run(h, policy, scope, 3000);
      if (h.hung) return;
    }
}

// ERRORS
AMO_TEST(amo_errors_refused) {
  setup(h);
  std::vector<AmoRequest> bad;
  uint64_t addr = kRegionBase[0];
  for (int op = 10; op < 16; ++op) bad.push_back(atomic(kReqAtomic, op, kTypeU32, addr, 0xF, 0, 0, 1, -1));
  for (int type = 5; type < 8; ++type) bad.push_back(atomic(kReqAtomic, kAmoAdd, type, addr, 0xF, 0, 0, 1, -1));
  for (int op = 1; op < kAmoOps; ++op) bad.push_back(atomic(kReqAtomic, op, kTypeF32, addr, 0xF, 0, 0, 2, -1));
  bad.push_back(atomic(kReqReduce, kAmoExch, kTypeU32, addr, 0xF, 0, 0, 3, -1));
  bad.push_back(atomic(kReqReduce, kAmoCas, kTypeU64, addr, 0xFF, 0, 0, 3, -1));
  bad.push_back(atomic(kReqAtomic, kAmoAdd, kTypeU32, addr, 0xF, 3, 0, 4, -1));
  bad.push_back(atomic(kReqReduce, kAmoAdd, kTypeU32, addr, 0xF, 3, 0, 4, -1));
  bad.push_back(atomic(kReqAtomic, kAmoAdd, kTypeU32, addr, 0, 0, 0, 5, -1));
  bad.push_back(atomic(kReqAtomic, kAmoAdd, kTypeU32, addr, 0x7, 0, 0, 5, -1));
  bad.push_back(atomic(kReqAtomic, kAmoAdd, kTypeU64, addr, 0xF, 0, 0, 5, -1));
  bad.push_back(atomic(kReqReduce, kAmoAdd, kTypeU64, addr, 0xFFF0, 0, 0, 5, -1));
  bad.push_back(atomic(kReqAtomic, kAmoAdd, kTypeU32, addr, 0xF, 0, 0, 63, -1));
  AmoRequest own_read;
  own_read.op = kReqRead;
  own_read.addr = addr;
  own_read.mask = ~0ull;
  own_read.id = 63;
  own_read.tag = -1;
  bad.push_back(own_read);
  AmoRequest unknown = own_read;
  unknown.op = kReqUnknown;
  unknown.id = 6;
  bad.push_back(unknown);
  for (auto& req : bad) {
    req.set_operand(0, 1);
    auto rsp = one(h, req);
    if (!rsp.error) TB_ERROR("%s op %d type %d mask %016" PRIx64 " id %d not refused", req_op_name(req.op), req.amo_op,
                             req.amo_type, req.mask, req.id);
  }

  // ATOMIC and REDUCE while the unit is disabled
  h.set_control(false, 0);
  uint64_t refused = bad.size();
  for (int op : {kReqAtomic, kReqReduce}) {
    auto req = atomic(op, kAmoAdd, kTypeU32, addr, 0xF, 0, 0, 7, -1);
    auto rsp = one(h, req);
    if (!rsp.error) TB_ERROR("%s accepted while CTRL.ENABLE is 0", req_op_name(op));
    ++refused;
  }
  h.set_control(true, 0);
  h.wait_idle();
  uint32_t status = h.apb_read(BZM_AMO_ERR_STATUS_OFFSET);
  uint32_t count = h.apb_read(BZM_AMO_CNT_REFUSED_OFFSET);
  if (!(status & BZM_AMO_ERR_STATUS_REFUSED_MASK)) TB_ERROR("ERR_STATUS.REFUSED not set");
  if (count != refused) TB_ERROR("CNT_REFUSED reads %u, expected %" PRIu64, count, refused);
  h.check_words_final(0);
}

// A fetch answered with error fails the waiting atomics without effect.
AMO_TEST(amo_errors_fetch) {
  setup(h);
  uint64_t addr = kRegionBase[0] + 0x400;
  h.slice.config.error_lines.insert(addr >> 7);
  h.slice.config.read_error = 1.0;
  h.board.error_lines.insert(addr >> 7);
  uint32_t before = 0;
  for (int b = 0; b < 4; ++b) before |= uint32_t(h.slice.view(addr + uint64_t(b))) << (8 * b);
  auto rsp = add_one(h, 1, addr, 5, 0);
  if (!rsp.error) TB_ERROR("atomic on a failing fetch answered without error");
  h.slice.config.read_error = 0;
  h.wait_idle();
  AmoResponse read;
  h.read_chunk(2, addr, &read);
  if (old_value(read, addr) != before) TB_ERROR("failed atomic had an effect: %08x, was %08x", old_value(read, addr), before);
  if (!(h.apb_read(BZM_AMO_ERR_STATUS_OFFSET) & BZM_AMO_ERR_STATUS_FETCH_ERR_MASK)) TB_ERROR("ERR_STATUS.FETCH_ERR not set");
  if (h.apb_read(BZM_AMO_CNT_FETCH_ERR_OFFSET) < 1) TB_ERROR("CNT_FETCH_ERR not counted");
}

// SLVERR and DECERR on far lanes: the request fails, the other lanes may keep their effect.
AMO_TEST(amo_errors_far) {
  setup(h);
  Mix mix;
  mix.base = kRegionBase[kPolicyUncached];
  mix.chunks = 8;
  h.far.config.error_all = true;
  h.far.config.error_rate = 0.2;
  h.board.all_errors_allowed = true;
  h.generator = [&h, mix](AmoRequest& req) { return random_atomic(h, mix, req); };
  h.generate = true;
  h.run(15000);
  h.wait_idle();
  h.far.config.error_rate = 0;
  h.check_words_final(0);
  uint32_t counted = h.apb_read(BZM_AMO_CNT_FAR_ERR_OFFSET);
  std::printf("far errors injected %" PRIu64 ", counted %u\n", h.far.errors_injected, counted);
  if (h.far.errors_injected == 0) TB_ERROR("no far error injected");
  if (counted != h.far.errors_injected) TB_ERROR("CNT_FAR_ERR reads %u, %" PRIu64 " injected", counted, h.far.errors_injected);
  if (!(h.apb_read(BZM_AMO_ERR_STATUS_OFFSET) & BZM_AMO_ERR_STATUS_FAR_ERR_MASK)) TB_ERROR("ERR_STATUS.FAR_ERR not set");
}

// A drop answered with error fails the far atomics that wait for it, without effect.
AMO_TEST(amo_errors_drop) {
  setup(h);
  uint64_t word = kRegionBase[kPolicyWriteThrough] + 0xE00 + 8;
  h.slice.config.error_lines.insert(word >> 7);
  h.slice.config.drop_error = 1.0;
  h.board.error_lines.insert(word >> 7);
  uint32_t before = uint32_t(h.store.read(word, 4));
  auto rsp = add_one(h, 2, word, 3, 1);
  if (!rsp.error) TB_ERROR("far atomic behind a failed drop answered without error");
  h.wait_idle();
  if (uint32_t(h.store.read(word, 4)) != before) TB_ERROR("far atomic behind a failed drop reached memory");
  if (!(h.apb_read(BZM_AMO_ERR_STATUS_OFFSET) & BZM_AMO_ERR_STATUS_DROP_ERR_MASK)) TB_ERROR("ERR_STATUS.DROP_ERR not set");
  h.slice.config.drop_error = 0;
  auto again = add_one(h, 2, word, 3, 1);
  if (again.error) TB_ERROR("far atomic after the failed drop answered with error");
  h.wait_idle();
  h.check_words_final(0);
}

// REGISTERS
AMO_TEST(amo_registers) {
  setup(h);
  bool slverr = false;
  auto expect_read = [&](uint32_t addr, uint32_t value, const char* name) {
    uint32_t got = h.apb_read(addr, &slverr);
    if (got != value || slverr) TB_ERROR("%s reads %08x (slverr %d), expected %08x", name, got, int(slverr), value);
  };
  expect_read(BZM_AMO_ID_OFFSET, BZM_AMO_ID_VALUE, "ID");
  expect_read(BZM_AMO_CTRL_OFFSET, BZM_AMO_CTRL_RESET, "CTRL");
  expect_read(BZM_AMO_AGE_LIMIT_OFFSET, BZM_AMO_AGE_LIMIT_RESET, "AGE_LIMIT");
  expect_read(BZM_AMO_ERR_STATUS_OFFSET, 0, "ERR_STATUS");
  expect_read(BZM_AMO_IRQ_ENABLE_OFFSET, 0, "IRQ_ENABLE");
  expect_read(BZM_AMO_CNT_CTRL_OFFSET, 0, "CNT_CTRL");
  for (uint32_t counter = BZM_AMO_CNT_LOCAL_OFFSET; counter <= BZM_AMO_CNT_REFUSED_OFFSET; counter += 4)
    expect_read(counter, 0, "a counter after reset");

  // read-write fields, and bits outside them
  h.apb_write(BZM_AMO_AGE_LIMIT_OFFSET, 0xFFFFFFFF, &slverr);
  if (slverr) TB_ERROR("AGE_LIMIT write refused");
  expect_read(BZM_AMO_AGE_LIMIT_OFFSET, BZM_AMO_AGE_LIMIT_CYCLES_MASK, "AGE_LIMIT after writing ones");
  h.apb_write(BZM_AMO_IRQ_ENABLE_OFFSET, 0xFFFFFFFF);
  expect_read(BZM_AMO_IRQ_ENABLE_OFFSET, BZM_AMO_ERR_STATUS_ALL_MASK, "IRQ_ENABLE after writing ones");
  // FLUSH_BUSY may be set for a while, since the write moves the default policy out of write-back
  h.apb_write(BZM_AMO_CTRL_OFFSET, 0xFFFFFFFF);
  uint32_t ctrl = h.apb_read(BZM_AMO_CTRL_OFFSET) & ~BZM_AMO_CTRL_FLUSH_BUSY_MASK;
  if (ctrl != (BZM_AMO_CTRL_ENABLE_MASK | BZM_AMO_CTRL_DEFAULT_POLICY_MASK))
    TB_ERROR("CTRL after writing ones reads %08x", ctrl);
  h.apb_write(BZM_AMO_CTRL_OFFSET, BZM_AMO_CTRL_RESET);

  // unmapped offsets and read-only registers
  for (uint32_t addr : {0x014u, 0x04Cu, 0x0FCu, 0x114u + 0x20u * 7, 0x200u, 0xFFCu}) {
    uint32_t got = h.apb_read(addr, &slverr);
    if (!slverr || got != 0) TB_ERROR("read of unmapped %03x gives %08x, slverr %d", addr, got, int(slverr));
  }
  for (uint32_t addr : {uint32_t(BZM_AMO_ID_OFFSET), uint32_t(BZM_AMO_CNT_LOCAL_OFFSET), 0x014u}) {
    uint32_t before = h.apb_read(addr);
    h.apb_write(addr, 0x5A5A5A5A, &slverr);
    if (!slverr) TB_ERROR("write to %03x not refused", addr);
    if (h.apb_read(addr) != before) TB_ERROR("refused write to %03x changed it", addr);
  }

  // an error status bit raises the interrupt only while enabled, and clears by writing one
  auto bad = atomic(kReqAtomic, 12, kTypeU32, kRegionBase[0], 0xF, 0, 0, 3, -1);
  one(h, bad);
  h.run(4);
  if (!(h.apb_read(BZM_AMO_ERR_STATUS_OFFSET) & BZM_AMO_ERR_STATUS_REFUSED_MASK)) TB_ERROR("REFUSED not set");
  h.apb_write(BZM_AMO_IRQ_ENABLE_OFFSET, 0);
  h.run(2);
  if (h.irq()) TB_ERROR("o_irq high with IRQ_ENABLE clear");
  h.apb_write(BZM_AMO_IRQ_ENABLE_OFFSET, BZM_AMO_ERR_STATUS_REFUSED_MASK);
  h.run(2);
  if (!h.irq()) TB_ERROR("o_irq low with REFUSED set and enabled");
  h.apb_write(BZM_AMO_ERR_STATUS_OFFSET, BZM_AMO_ERR_STATUS_REFUSED_MASK);
  h.run(2);
  if (h.irq()) TB_ERROR("o_irq high after REFUSED was cleared");
  expect_read(BZM_AMO_ERR_STATUS_OFFSET, 0, "ERR_STATUS after the write of one");

  // counters and their clear
  h.apb_write(BZM_AMO_CNT_CTRL_OFFSET, BZM_AMO_CNT_CTRL_CLEAR_MASK);
  uint64_t aw_before = h.far.aw_count;
  add_one(h, 1, kRegionBase[0] + 0x40, 1, 0);  // miss
  add_one(h, 1, kRegionBase[0] + 0x44, 1, 0);  // hit
  add_one(h, 1, kRegionBase[0] + 0x48, 1, 0, kSemRelaxed, kReqReduce);  // hit
  auto far = atomic(kReqAtomic, kAmoAdd, kTypeU32, kRegionBase[kPolicyUncached], 0xFF, 0, 0, 1, -1);
  one(h, far);  // two lanes
  h.wait_idle();
  h.run(4);
  expect_read(BZM_AMO_CNT_LOCAL_OFFSET, 3, "CNT_LOCAL");
  expect_read(BZM_AMO_CNT_REDUCE_OFFSET, 1, "CNT_REDUCE");
  expect_read(BZM_AMO_CNT_BUF_MISS_OFFSET, 1, "CNT_BUF_MISS");
  expect_read(BZM_AMO_CNT_BUF_HIT_OFFSET, 2, "CNT_BUF_HIT");
  // The specification counts far atomics "issued"; the AXI transactions are taken as the count,
  // since CNT_FAR_PENDING over CNT_FAR is their mean latency.
  expect_read(BZM_AMO_CNT_FAR_OFFSET, uint32_t(h.far.aw_count - aw_before), "CNT_FAR");
  if (h.apb_read(BZM_AMO_CNT_FAR_PENDING_OFFSET) < 2 * 40) TB_ERROR("CNT_FAR_PENDING below two lanes of 40 cycles");
  h.check_words_final(0);
}

// RESET UNDER TRAFFIC
// Traffic of every kind is cut by a reset at a random cycle; a request offered before the reset
// ends must be taken in the first cycle the port takes one, and an APB read set up in cycle 0
// ends in cycle 1.
AMO_TEST(amo_reset_traffic) {
  setup(h);
  Mix mix;
  mix.chunks = 8;
  mix.plain = 0.2;
  mix.max_outstanding = 6;
  for (int round = 0; round < 3 && !h.hung; ++round) {
    mix.base = kRegionBase[round == 1 ? kPolicyWriteThrough : 0];
    mix.scope = round == 1 ? 1 : 0;
    h.generator = [&h, mix](AmoRequest& req) { return random_atomic(h, mix, req); };
    h.generate = true;
    h.run(uint64_t(h.rng.range(500, 3000)));
    h.generate = false;
    auto req = atomic(kReqAtomic, kAmoAdd, kTypeU32, mix.base, 0xF, mix.scope, 0, 1, h.alloc_tag(1));
    req.set_operand(0, 1);
    h.send(req);
    h.reset_unit(4, true);
    auto accepted = h.accept_cycle.find(AmoHarness::key(1, req.tag));
    if (accepted == h.accept_cycle.end() || accepted->second != h.first_ready_cycle)
      TB_ERROR("request offered in the first cycle after reset not taken in that cycle");
    h.wait_response(1, req.tag);
    program_regions(h);
  }
  random_run(h, mix, 3000);
}

// TARGETS
// 63 requesters (every id but the unit's own) send 32-bit ADD reductions at DIE scope to 8 words.
AMO_TEST(amo_target_hot_reduce) {
  ready_setup(h);
  uint64_t words[8];
  for (int k = 0; k < 8; ++k) words[k] = kRegionBase[0] + 0x1000 + uint64_t(k) * 64 + uint64_t(k % 16) * 4;
  int next_id = 0;
  h.generator = [&](AmoRequest& req) {
    for (int tries = 0; tries < kRequesterIds; ++tries) {
      int id = next_id;
      next_id = (next_id + 1) % kRequesterIds;
      int tag = h.alloc_tag(id);
      if (tag < 0) continue;
      uint64_t addr = words[h.rng.range(0, 7)];
      int lane = int((addr & 63) / 4);
      req = atomic(kReqReduce, kAmoAdd, kTypeU32, addr, lane_mask(kTypeU32, lane), 0, 0, id, tag);
      req.set_operand(lane, 1);
      return true;
    }
    return false;
  };
  h.generate = true;
  h.run(2000);
  uint64_t start = h.cycle, accepted = h.accepted;
  h.run(100000);
  double rate = double(h.accepted - accepted) / double(h.cycle - start);
  h.wait_idle();
  h.check_words_final(0);
  figure("hot reductions, requests per cycle", rate, ">=", 0.95, rate >= 0.95);
}

void hot_atomic(AmoHarness& h, int type, uint64_t operand, int chunks, const char* name, double target) {
  ready_setup(h);
  h.board.acceptance_order = true;
  int next_id = 0, next_chunk = 0;
  uint64_t word = kRegionBase[0] + 0x2000 + 0x24;
  h.generator = [&](AmoRequest& req) {
    for (int tries = 0; tries < kRequesterIds; ++tries) {
      int id = next_id;
      next_id = (next_id + 1) % kRequesterIds;
      int tag = h.alloc_tag(id);
      if (tag < 0) continue;
      if (chunks == 1) {
        int lane = int((word & 63) / 4);
        req = atomic(kReqAtomic, kAmoAdd, type, word, lane_mask(type, lane), 0, 0, id, tag);
        req.set_operand(lane, operand);
      } else {
        uint64_t chunk = kRegionBase[0] + 0x3000 + uint64_t(next_chunk) * 64;
        next_chunk = (next_chunk + 1) % chunks;
        req = atomic(kReqAtomic, kAmoAdd, type, chunk, ~0ull, 0, 0, id, tag);
        for (int lane = 0; lane < 16; ++lane) req.set_operand(lane, operand);
      }
      return true;
    }
    return false;
  };
  // Atomics to one chunk are performed in acceptance order, so on one word each old value follows
  // from the one accepted before it.
  std::map<int, size_t> sequence;  // outstanding request to its place in acceptance order
  std::vector<uint64_t> olds;
  std::vector<bool> answered;
  if (chunks == 1) {
    h.accept_hook = [&](const AmoRequest& req, uint64_t) {
      sequence[AmoHarness::key(req.id, req.tag)] = olds.size();
      olds.push_back(0);
      answered.push_back(false);
    };
    h.response_hook = [&](const AmoResponse& rsp, uint64_t) {
      auto it = sequence.find(AmoHarness::key(rsp.id, rsp.tag));
      if (it == sequence.end() || rsp.error) return;
      std::memcpy(&olds[it->second], rsp.data + (word & 63), size_t(type_bytes(type)));
      answered[it->second] = true;
      sequence.erase(it);
    };
  }
  h.generate = true;
  h.run(2000);
  uint64_t start = h.cycle, accepted = h.accepted;
  h.run(20000);
  double rate = double(h.accepted - accepted) / double(h.cycle - start);
  h.wait_idle();
  h.check_words_final(0);
  h.accept_hook = nullptr;
  h.response_hook = nullptr;
  size_t out_of_order = 0;
  for (size_t k = 1; k < olds.size(); ++k)
    if (answered[k] && answered[k - 1] && olds[k] != amo_apply(kAmoAdd, type, olds[k - 1], operand, 0)) ++out_of_order;
  if (chunks == 1 && olds.size() < 1000) TB_ERROR("only %zu atomics on the hot word", olds.size());
  if (out_of_order) TB_ERROR("%zu atomics on one word not performed in acceptance order", out_of_order);
  figure(name, rate, ">=", target, rate >= target);
}

AMO_TEST(amo_target_hot_atomic) { hot_atomic(h, kTypeU32, 1, 1, "hot atomics on one word, requests per cycle", 0.95); }
AMO_TEST(amo_target_f32_word) { hot_atomic(h, kTypeF32, 0x3F800000, 1, "F32 ADD on one word, requests per cycle", 0.45); }
AMO_TEST(amo_target_f32_chunks) { hot_atomic(h, kTypeF32, 0x3F800000, 16, "F32 ADD on 16 chunks, requests per cycle", 0.95); }

// Far atomics at DEVICE scope in a write-through region, while a remote agent adds to the same
// words. Even chunks take reductions and odd chunks atomics with return, one word each.
AMO_TEST(amo_target_far) {
  setup(h);
  h.response_stall = 0;
  constexpr int kChunks = 64;
  for (int k = 0; k < kChunks; ++k) h.far.config.remote_words.push_back({kRegionBase[1] + uint64_t(k) * 64 + 8, kTypeU32});
  h.far.config.remote_rate = 0.02;
  h.generator = [&](AmoRequest& req) {
    int id = free_id(h);
    if (id < 0) return false;
    int chunk = h.rng.range(0, kChunks - 1);
    req = atomic(chunk & 1 ? kReqAtomic : kReqReduce, kAmoAdd, kTypeU32, kRegionBase[1] + uint64_t(chunk) * 64,
                 lane_mask(kTypeU32, 2), 1, 0, id, h.alloc_tag(id));
    req.set_operand(2, 1);
    return true;
  };
  h.generate = true;
  h.run(5000);
  uint64_t sum = h.far.outstanding_sum, start = h.cycle;
  int peak = h.far.max_outstanding;
  h.far.max_outstanding = 0;
  h.run(40000);
  double mean = double(h.far.outstanding_sum - sum) / double(h.cycle - start);
  h.far.config.remote_rate = 0;
  h.wait_idle(100000);
  h.check_words_final(0, 1);
  std::printf("far: %" PRIu64 " AXI atomics, %" PRIu64 " remote adds, peak %d outstanding (warm-up %d)\n", h.far.aw_count,
              h.far.remote_adds, h.far.max_outstanding, peak);
  figure("far atomics, peak outstanding", h.far.max_outstanding, ">=", 32, h.far.max_outstanding >= 32);
  figure("far atomics, mean outstanding", mean, ">=", 0.95 * 32, mean >= 0.95 * 32);
}

// A local atomic on a buffered chunk, one at a time, with the age limit forcing writes of the
// chunk while atomics go on.
AMO_TEST(amo_target_local_latency) {
  setup(h);
  h.response_stall = 0;
  h.apb_write(BZM_AMO_AGE_LIMIT_OFFSET, 16);
  uint64_t worst = 0, samples = 0;
  uint64_t spread[16] = {};
  std::vector<std::pair<uint64_t, int>> slow;  // acceptance cycle and op of the first slow atomics
  uint64_t chunk = kRegionBase[0] + 0x4000;
  add_one(h, 1, chunk, 1, 0);  // fetch
  for (int n = 0; n < 400 && !h.hung; ++n) {
    uint64_t addr = chunk + uint64_t(h.rng.range(0, 15)) * 4;
    int id = h.rng.range(0, kRequesterIds - 1);
    auto req = atomic(h.rng.chance(0.5) ? kReqAtomic : kReqReduce, kAmoAdd, kTypeU32, addr,
                      lane_mask(kTypeU32, int((addr & 63) / 4)), 0, 0, id, h.alloc_tag(id));
    req.set_operand(int((addr & 63) / 4), 1);
    h.send(req);
    h.wait_response(id, req.tag);
    uint64_t latency = h.answer_cycle[AmoHarness::key(id, req.tag)] - h.accept_cycle[AmoHarness::key(id, req.tag)];
    worst = std::max(worst, latency);
    ++spread[std::min<uint64_t>(latency, 15)];
    if (latency > 6 && slow.size() < 4) slow.push_back({h.accept_cycle[AmoHarness::key(id, req.tag)], req.op});
    ++samples;
    h.run(uint64_t(h.rng.range(0, 12)));
  }
  std::printf("local latency: %" PRIu64 " samples, %" PRIu64 " unit writes of the chunk; cycles:", samples, h.slice.own_writes);
  for (int k = 0; k < 16; ++k)
    if (spread[k]) std::printf(" %d x%" PRIu64, k, spread[k]);
  std::printf("\n");
  for (auto& entry : slow) std::printf("slow: %s accepted in cycle %" PRIu64 "\n", req_op_name(entry.second), entry.first);
  if (h.slice.own_writes == 0) TB_ERROR("the age limit caused no write of the chunk");
  h.wait_idle();
  h.check_words_final(0);
  figure("local atomic on a buffered chunk, worst cycles", double(worst), "<=", 6, worst <= 6);
}

// All-hit plain traffic through the unit, 25% partial writes, as the slice's use case 5.
AMO_TEST(amo_target_pass_through) {
  ready_setup(h);
  h.slice.config.fixed = true;
  h.slice.config.latency_min = 3;
  h.generator = [&](AmoRequest& req) {
    int id = free_id(h);
    if (id < 0) return false;
    req = AmoRequest();
    req.id = id;
    req.tag = h.alloc_tag(id);
    req.addr = kRegionBase[0] + 0x8000 + uint64_t(h.rng.range(0, 63)) * 64;
    req.op = h.rng.chance(0.25) ? kReqWrite : kReqRead;
    req.mask = ~0ull;
    if (req.op == kReqWrite) {
      req.mask = uint64_t(h.rng.next());
      if (req.mask == 0) req.mask = 1;
      for (auto& byte : req.data) byte = uint8_t(h.rng.next());
    }
    return true;
  };
  h.generate = true;
  h.run(2000);
  uint64_t start = h.cycle, accepted = h.accepted;
  h.run(20000);
  double rate = double(h.accepted - accepted) / double(h.cycle - start);
  h.wait_idle();
  std::printf("pass-through: %" PRIu64 " requests and %" PRIu64 " answers timed\n", h.pass_requests, h.pass_answers);
  if (h.pass_requests < 1000 || h.pass_answers < 1000) TB_ERROR("too few passed requests timed to give the figures");
  figure("pass-through, requests per cycle", rate, ">=", 0.95, rate >= 0.95);
  figure("pass-through, cycles added to a request", double(h.pass_request_worst), "<=", 2, h.pass_request_worst <= 2);
  figure("pass-through, cycles added to a response", double(h.pass_answer_worst), "<=", 1, h.pass_answer_worst <= 1);
}

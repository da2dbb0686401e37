#include "far_mem.h"

// BACKING STORE
namespace {

uint64_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdull;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ull;
  x ^= x >> 33;
  return x;
}

}  // namespace

uint8_t ByteStore::peek(uint64_t addr) const {
  auto it = bytes_.find(addr);
  if (it != bytes_.end()) return it->second;
  return uint8_t(mix(seed_ ^ mix(addr >> 3)) >> (8 * (addr & 7)));
}

uint64_t ByteStore::read(uint64_t addr, int bytes) const {
  uint64_t value = 0;
  for (int b = 0; b < bytes; ++b) value |= uint64_t(peek(addr + uint64_t(b))) << (8 * b);
  return value;
}

void ByteStore::write(uint64_t addr, int bytes, uint64_t value) {
  for (int b = 0; b < bytes; ++b) poke(addr + uint64_t(b), uint8_t(value >> (8 * b)));
}

// FAR MEMORY
FarMem::Txn* FarMem::find(uint64_t serial) {
  for (auto& txn : txns_)
    if (txn.serial == serial) return &txn;
  TB_ERROR("far: transaction %" PRIu64 " lost", serial);
  static Txn none;
  return &none;
}

void FarMem::reset() {
  txns_.clear();
  w_waiting_.clear();
  aw_ready_ = w_ready_ = false;
  aw_open_ = false;
  aw_waited_ = 0;
  b_valid_ = r_valid_ = false;
  outstanding = 0;
}

bool FarMem::check_aw(const Txn& txn, int len, int burst, int cache, int prot) {
  bool ok = true;
  auto fail = [&](const char* what) {
    TB_ERROR("far: AW id %d addr %" PRIx64 " atop 0x%02x: %s", txn.id, txn.addr, txn.atop, what);
    ok = false;
  };
  if (len != 0) fail("AWLEN is not 0");
  if (burst != 1) fail("AWBURST is not INCR");
  if (cache != 2) fail("AWCACHE is not 0b0010");
  if (prot != 2) fail("AWPROT is not 0b010");
  if ((txn.user & 3) == 3) fail("AWUSER carries the reserved scope");
  int kind = txn.atop & 0x30;
  bool compare = txn.atop == kAtopCompare;
  if (kind == 0) fail("not an atomic transaction");
  if (kind == 0x30 && txn.atop != kAtopSwap && !compare) fail("reserved AWATOP");
  if ((kind == kAtopStore || kind == kAtopLoad) && (txn.atop & 8)) fail("big-endian atomic");
  int lane = compare ? txn.size - 1 : txn.size;
  if (lane != 2 && lane != 3) fail("AWSIZE is no lane size");
  if (txn.addr & ((1ull << lane) - 1)) fail("AWADDR not aligned to the lane");
  int user_op = (txn.user >> 2) & 3;
  if (user_op != kUserNone && (kind == 0x30 || (txn.atop & 7) != kAtopAdd)) fail("AWUSER operation without ADD");
  if (user_op == kUserFadd && txn.size != 2) fail("F32 ADD of more than 4 bytes");
  return ok;
}

void FarMem::pair_w() {
  for (auto& txn : txns_) {
    if (w_waiting_.empty()) return;
    if (txn.has_data) continue;
    Beat beat = w_waiting_.front();
    w_waiting_.pop_front();
    std::memcpy(txn.data, beat.data, 32);
    txn.strobe = beat.strobe;
    txn.has_data = true;
    int total = 1 << txn.size;
    uint64_t window = txn.addr & ~uint64_t(total - 1);
    uint32_t want = uint32_t(((1ull << total) - 1) << (window & 31));
    if (txn.strobe != want)
      TB_ERROR("far: W of id %d addr %" PRIx64 " has strobe %08x, expected %08x", txn.id, txn.addr, txn.strobe, want);
    txn.due = txn.aw_cycle + uint64_t(rng_.range(config.latency_min, config.latency_max));
  }
}

void FarMem::perform(Txn& txn, uint64_t cycle) {
  FarRecord record;
  record.cycle = cycle;
  record.id = txn.id;
  record.addr = txn.addr;
  record.atop = txn.atop;
  record.user = txn.user;
  bool compare = txn.atop == kAtopCompare;
  int bytes = compare ? (1 << txn.size) / 2 : (1 << txn.size);
  record.bytes = bytes;
  auto bus_value = [&](uint64_t addr) {
    uint64_t value = 0;
    for (int b = 0; b < bytes; ++b) value |= uint64_t(txn.data[(addr + uint64_t(b)) & 31]) << (8 * b);
    return value;
  };

  // operation in the unit's terms
  int kind = txn.atop & 0x30;
  int user_op = (txn.user >> 2) & 3;
  bool user_signed = (txn.user >> 4) & 1;
  bool wide = bytes == 8;
  record.amo_type = wide ? kTypeU64 : kTypeU32;
  record.operand = bus_value(txn.addr);
  if (txn.atop == kAtopSwap) {
    record.amo_op = kAmoExch;
  } else if (compare) {
    record.amo_op = kAmoCas;
    record.compare = record.operand;
    record.operand = bus_value(txn.addr ^ uint64_t(bytes));
  } else if (user_op == kUserInc || user_op == kUserDec) {
    record.amo_op = user_op == kUserInc ? kAmoInc : kAmoDec;
    if (user_signed) record.amo_type = wide ? kTypeS64 : kTypeS32;
  } else if (user_op == kUserFadd) {
    record.amo_op = kAmoAdd;
    record.amo_type = kTypeF32;
  } else {
    static const int ops[8] = {kAmoAdd, kAmoAnd, kAmoXor, kAmoOr, kAmoMax, kAmoMin, kAmoMax, kAmoMin};
    record.amo_op = ops[txn.atop & 7];
    if ((txn.atop & 7) == kAtopSmax || (txn.atop & 7) == kAtopSmin) record.amo_type = wide ? kTypeS64 : kTypeS32;
    if ((txn.atop & 7) == kAtopClr) record.operand = ~record.operand & (wide ? ~0ull : 0xFFFFFFFFull);
  }

  // error injection: a failed transaction has no effect, also when only one of its B and R fails
  int resp = kRespOkay, rresp = kRespOkay;
  auto forced = forced_error_.find(txn.addr);
  if (forced != forced_error_.end()) {
    resp = forced->second.first;
    rresp = forced->second.second;
    forced_error_.erase(forced);
  } else if ((config.error_all || config.error_lines.count(txn.addr >> 7)) && rng_.chance(config.error_rate)) {
    resp = rng_.chance(config.decerr_share) ? kRespDecErr : kRespSlvErr;
    rresp = resp;
  }
  if (kind == kAtopStore) rresp = kRespOkay;
  bool failed = resp >= kRespSlvErr || rresp >= kRespSlvErr;
  record.old = store_.read(txn.addr, bytes);
  if (!failed) {
    record.value = amo_apply(record.amo_op, record.amo_type, record.old, record.operand, record.compare);
    store_.write(txn.addr, bytes, record.value);
  } else {
    record.value = record.old;
    ++errors_injected;
  }
  record.resp = resp >= kRespSlvErr ? resp : rresp;
  txn.resp = resp;
  txn.rresp = rresp;
  txn.old = record.old;
  txn.performed = true;
  txn.needs_r = kind != kAtopStore;
  txn.b_at = cycle + uint64_t(rng_.range(config.b_delay_min, config.b_delay_max));
  txn.r_at = cycle + uint64_t(rng_.range(config.r_delay_min, config.r_delay_max));
  ++performed;
  (void)kind;
  log.push_back(record);
  if (on_perform) on_perform(record);
}

void FarMem::remote_step(uint64_t cycle) {
  if (config.remote_words.empty() || !rng_.chance(config.remote_rate)) return;
  auto& word = config.remote_words[rng_.next() % config.remote_words.size()];
  int bytes = type_bytes(word.second);
  uint64_t operand = uint64_t(rng_.range(1, int(config.remote_operand_max)));
  uint64_t old = store_.read(word.first, bytes);
  if (on_remote) on_remote(word.first, word.second, operand, cycle);
  store_.write(word.first, bytes, amo_apply(kAmoAdd, word.second, old, operand, 0));
  ++remote_adds;
}

#pragma once

#include <functional>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <unordered_map>
#include <vector>

#include "amo_types.h"

// ONE ORDER OF THE ATOMICS ON ONE WORD
// Each hypothesis is a state the word can be in after some order of the operations seen so far.
// Operations with equal operation, type and operands are interchangeable, so a hypothesis keeps
// only how many of each kind are applied and the old values the applied ones will return.
class WordOrder {
 public:
  static constexpr int kStore = 100;  // plain write, compare holds the byte mask
  static constexpr size_t kMaxStates = 60000;

  struct Kind {
    int op = kAmoAdd;
    int type = kTypeU32;
    uint64_t operand = 0;
    uint64_t compare = 0;
    bool returns = false;
    bool operator<(const Kind& o) const {
      return std::tie(op, type, operand, compare, returns) < std::tie(o.op, o.type, o.operand, o.compare, o.returns);
    }
  };

  WordOrder() = default;
  WordOrder(int bytes, const std::vector<uint64_t>& initial);

  int bytes() const { return bytes_; }
  void accept(const Kind& kind);
  // Each returns false, with a reason, when no order of the operations explains the event.
  bool answer_without_effect(const Kind& kind, std::string& why);
  bool answer(const Kind& kind, std::string& why);  // REDUCE, plain write, remote agent
  bool answer_old(const Kind& kind, uint64_t old, std::string& why);  // ATOMIC
  bool lose(const Kind& kind, std::string& why);  // ended by a reset, with or without effect
  // A plain read may return any value the word holds between its acceptance and its answer.
  void open_read(uint64_t serial);
  bool readable(uint64_t serial, uint64_t value, uint64_t byte_mask, std::string& why);
  std::set<uint64_t> values() const;  // with no operation pending, the final values allowed
  size_t pending() const;
  size_t states() const { return states_.size(); }
  size_t peak_states = 0;
  bool overflow = false;
  // After the first unexplained event the word is no longer checked; that event has failed the run.
  bool failed = false;

 private:
  struct State {
    uint64_t value = 0;
    std::vector<int> applied;
    std::vector<std::multiset<uint64_t>> olds;
    std::string key() const;
  };
  int kind_index(const Kind& kind);
  uint64_t apply(const Kind& kind, uint64_t old) const;
  static bool commute(const Kind& a, const Kind& b);
  std::vector<State> closure(const Kind* only = nullptr);
  bool commit(std::vector<State> next, std::string& why, const char* event);
  std::string describe() const;

  int bytes_ = 4;
  std::vector<Kind> kinds_;
  std::map<Kind, int> index_;
  std::vector<int> pending_;
  std::vector<State> states_;
  std::map<uint64_t, std::set<uint64_t>> reads_;  // values seen by each open read
};

// SCOREBOARD OF THE UNIT'S PORT
class AmoBoard {
 public:
  int own_id = kAmoOwnIdDefault;
  bool unit_enabled = true;  // CTRL.ENABLE; atomics are refused while it is 0
  // Value of a byte before the test touched it, read from the memory model.
  std::function<uint8_t(uint64_t)> initial_byte;
  // Value of a byte in memory; a word that the remote agent touches first starts from it.
  std::function<uint8_t(uint64_t)> memory_byte;
  // Lines where an error answer to an atomic or plain request is allowed (injected errors).
  std::set<uint64_t> error_lines;
  bool all_errors_allowed = false;
  bool fence_errors_allowed = false;
  uint64_t trace_word = ~0ull;  // print every event of the word at this address
  // Atomics of one chunk are performed in acceptance order when they are local, so the old values
  // are known at acceptance. Tests of local atomics without plain writes to their words set this.
  bool acceptance_order = false;

  void on_accept(const AmoRequest& req, uint64_t cycle);
  void on_response(const AmoResponse& rsp, uint64_t cycle);
  // An atomic of the remote agent on one word, performed at memory in `cycle`. It is reported
  // before memory takes it.
  void on_remote(uint64_t addr, int amo_op, int amo_type, uint64_t operand, uint64_t cycle);
  // Forget every request in flight and every word: a reset ends them without an answer and
  // loses what the unit and the slice held.
  void on_reset(uint64_t cycle);
  // Check the word's final value, read after the traffic ended.
  void check_final(uint64_t addr, int bytes, uint64_t value);
  void end_of_test_checks();

  bool pending(int id, int tag) const { return pending_.count(key(id, tag)) != 0; }
  size_t pending_count() const { return pending_.size(); }
  bool is_word(uint64_t addr) const { return words_.count(addr) != 0; }
  const WordOrder* word(uint64_t addr) const;
  std::vector<uint64_t> word_addresses() const;

  // results
  uint64_t responses = 0;
  uint64_t atomics_checked = 0;
  uint64_t lanes_checked = 0;
  uint64_t reductions_checked = 0;
  uint64_t errors_checked = 0;
  uint64_t plain_bytes_checked = 0;
  uint64_t finals_checked = 0;
  uint64_t cas_matched = 0, cas_failed = 0;  // ATOMIC CAS lanes, by the old value returned
  uint64_t wraps = 0;  // INC and DEC lanes that wrapped
  uint64_t lane_counts[kAmoTypes][kAmoOps] = {};  // answered lanes by type and operation
  size_t peak_states = 0;

 private:
  struct Pending {
    AmoRequest req;
    uint64_t accept = 0;
    const char* malformed = nullptr;
    uint64_t serial = 0;
    std::vector<uint64_t> expected_old;  // per lane, in acceptance order
  };
  struct Version {
    uint8_t value = 0;
    uint64_t accept = 0;
    uint64_t ack = 0;  // kNever while outstanding
    bool certain = true;
  };

  static int key(int id, int tag) { return (id << 8) | tag; }
  WordOrder& word_for(uint64_t addr, int bytes, bool from_memory = false);
  uint64_t word_of(uint64_t byte_addr) const;  // start of the word that holds the byte, or ~0
  std::vector<Version>& versions(uint64_t addr);
  void plain_write_accept(const Pending& p);
  void plain_write_answer(const Pending& p, bool error, uint64_t cycle);
  void check_read(const Pending& p, const AmoResponse& rsp, uint64_t cycle);
  void check_atomic(const Pending& p, const AmoResponse& rsp);
  WordOrder::Kind lane_kind(const AmoRequest& req, int lane) const;
  bool error_allowed(const AmoRequest& req) const;

  std::unordered_map<int, Pending> pending_;
  uint64_t serial_ = 0;
  std::map<uint64_t, WordOrder> words_;
  std::map<uint64_t, uint64_t> in_order_;  // word value after the atomics accepted so far
  std::unordered_map<uint64_t, std::vector<Version>> bytes_;
};

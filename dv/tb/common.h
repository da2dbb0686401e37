#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

// SIZES AND ENCODINGS
constexpr int kLineBytes = 128;
constexpr int kChunkBytes = 64;
constexpr int kSectorBytes = 32;
constexpr int kSectors = 4;
constexpr int kSets = 256;
constexpr int kWays = 16;
constexpr int kRequesters = 64;
constexpr int kGroups = 16;
constexpr int kEntries = 128;
constexpr int kTargets = 512;
constexpr int kWriteBuffers = 16;
constexpr int kFwtEntries = 16;
constexpr int kRegions = 8;
constexpr int kInitCycles = 256;

enum Op { kOpRead = 0, kOpWrite = 1, kOpAcquire = 2, kOpRelease = 3, kOpDrop = 4 };
enum Scope { kScopeDie = 0, kScopeDevice = 1, kScopeSystem = 2, kScopeReserved = 3 };
enum RspOp { kRspReadData = 0, kRspWriteAck = 1, kRspAcquireAck = 2, kRspReleaseAck = 3 };
enum Policy { kPolicyWb = 0, kPolicyWt = 1, kPolicyStream = 2, kPolicyUc = 3 };
enum MergeMode { kModeScoped = 0, kModeConservative = 1, kModeNoMerge = 2 };

constexpr int kRespOkay = 0;
constexpr int kRespExOkay = 1;
constexpr int kRespSlvErr = 2;
constexpr int kRespDecErr = 3;
constexpr int kAxCache = 2;  // normal, non-cacheable, non-bufferable
constexpr int kAxProt = 2;  // unprivileged, non-secure, data

constexpr uint64_t kNever = ~0ull;

inline uint64_t line_of(uint64_t addr) { return addr >> 7; }
inline uint64_t line_addr(uint64_t line) { return line << 7; }
inline int set_of(uint64_t addr) { return int((addr >> 7) & (kSets - 1)); }

// Value of +name=value on the command line
bool plusarg(int argc, char** argv, const char* name, std::string& value);

const char* op_name(int op);
const char* scope_name(int scope);
const char* policy_name(int policy);

// REQUEST AND RESPONSE RECORDS
struct Request {
  int op = kOpRead;
  int scope = kScopeDie;
  uint64_t addr = 0;  // 64 B aligned chunk address
  uint64_t mask = 0;
  uint8_t data[kChunkBytes] = {};
  int id = 0;
  int tag = 0;
};

struct Response {
  int op = 0;
  int id = 0;
  int tag = 0;
  uint8_t data[kChunkBytes] = {};
  bool error = false;
};

// RANDOM SOURCE
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : engine_(seed) {}
  void seed(uint64_t seed) { engine_.seed(seed); }
  uint64_t next() { return engine_(); }
  int range(int lo, int hi) { return lo + int(next() % uint64_t(hi - lo + 1)); }  // inclusive
  bool chance(double p) { return double(next() >> 11) * (1.0 / 9007199254740992.0) < p; }
  template <class T>
  const T& pick(const std::vector<T>& v) { return v[next() % v.size()]; }

 private:
  std::mt19937_64 engine_;
};

// FAILURE REPORTING
class Log {
 public:
  static Log& get() {
    static Log log;
    return log;
  }
  void set_cycle(uint64_t cycle) { cycle_ = cycle; }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void info(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  bool stopped() const { return errors_ >= max_errors_; }
  void set_max_errors(int count) { max_errors_ = count; }
  void set_max_printed(int count) { max_printed_ = count; }

 private:
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int max_errors_ = 2000;  // the run ends here
  int max_printed_ = 40;
};

#define TB_ERROR(...) Log::get().error(__VA_ARGS__)
#define TB_INFO(...) Log::get().info(__VA_ARGS__)

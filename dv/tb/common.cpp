#include "common.h"

bool plusarg(int argc, char** argv, const char* name, std::string& value) {
  std::string prefix = std::string("+") + name + "=";
  for (int i = 1; i < argc; ++i)
    if (std::strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) {
      value = argv[i] + prefix.size();
      return true;
    }
  return false;
}

const char* op_name(int op) {
  static const char* names[] = {"READ", "WRITE", "ACQUIRE", "RELEASE", "DROP"};
  return (op >= 0 && op <= kOpDrop) ? names[op] : "UNKNOWN";
}

const char* scope_name(int scope) {
  static const char* names[] = {"DIE", "DEVICE", "SYSTEM", "RESERVED"};
  return (scope >= 0 && scope < 4) ? names[scope] : "?";
}

const char* policy_name(int policy) {
  static const char* names[] = {"WB", "WT", "STREAM", "UC"};
  return (policy >= 0 && policy < 4) ? names[policy] : "?";
}

void Log::error(const char* fmt, ...) {
  ++errors_;
  if (errors_ > max_printed_) return;
  std::printf("ERROR @%llu: ", (unsigned long long)cycle_);
  va_list args;
  va_start(args, fmt);
  std::vprintf(fmt, args);
  va_end(args);
  std::printf("\n");
  if (errors_ == max_printed_) std::printf("ERROR print limit reached, further errors are counted only\n");
}

void Log::info(const char* fmt, ...) {
  std::printf("@%llu: ", (unsigned long long)cycle_);
  va_list args;
  va_start(args, fmt);
  std::vprintf(fmt, args);
  va_end(args);
  std::printf("\n");
}

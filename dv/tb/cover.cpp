#include "cover.h"

#include <cstdio>
#include <map>

#include "common.h"

namespace {

std::map<std::string, unsigned long long>& points() {
  static std::map<std::string, unsigned long long> counts = [] {
    std::map<std::string, unsigned long long> list;
    const char* names[] = {
        "reset_idle", "reset_mid_traffic", "request_first_cycle", "request_first_cycle_traffic",
        "slverr_fill_16_reads",
        "policy_wb_wt", "policy_wb_stream", "policy_wb_uc", "policy_wt_wb", "policy_wt_stream",
        "policy_wt_uc", "policy_stream_wb", "policy_stream_wt", "policy_stream_uc", "policy_uc_wb",
        "policy_uc_wt", "policy_uc_stream", "mode_scoped_conservative", "mode_scoped_nomerge",
        "mode_conservative_scoped", "mode_conservative_nomerge", "mode_nomerge_scoped",
        "mode_nomerge_conservative",
    };
    for (const char* name : names) list[name] = 0;
    return list;
  }();
  return counts;
}

}  // namespace

void tb_cover(const std::string& name) {
  auto it = points().find(name);
  if (it == points().end()) {
    TB_ERROR("testbench cover point %s is not in the list", name.c_str());
    return;
  }
  ++it->second;
}

bool tb_cover_write(const std::string& path) {
  FILE* file = std::fopen(path.c_str(), "w");
  if (!file) return false;
  for (const auto& point : points())
    std::fprintf(file, "tb.%s %llu\n", point.first.c_str(), point.second);
  return std::fclose(file) == 0;
}

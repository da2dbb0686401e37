#include <cinttypes>
#include <cstdlib>

#include "amo_harness.h"
#include "amo_tests.h"
#include "verilated.h"

std::map<std::string, AmoTestFunction>& amo_test_registry() {
  static std::map<std::string, AmoTestFunction> registry;
  return registry;
}

int main(int argc, char** argv) {
  AmoOptions options;
  std::string value;
  if (plusarg(argc, argv, "list", value)) {
    for (const auto& entry : amo_test_registry()) std::printf("%s\n", entry.first.c_str());
    return 0;
  }
  if (!plusarg(argc, argv, "test", options.test)) {
    std::fprintf(stderr, "usage: %s +test=NAME [+seed=N] [+init_seed=N] [+cycles=N] [+cov=FILE] [+trace_word=ADDR] | +list=1\n", argv[0]);
    return 2;
  }
  if (plusarg(argc, argv, "seed", value)) options.seed = std::strtoull(value.c_str(), nullptr, 0);
  if (plusarg(argc, argv, "cycles", value)) options.cycles = std::strtoull(value.c_str(), nullptr, 0);
  if (plusarg(argc, argv, "init_seed", value)) {
    options.init_seed = std::strtoull(value.c_str(), nullptr, 0);
    if (options.init_seed == 0 || options.init_seed > kAmoInitSeedMax) {
      std::fprintf(stderr, "+init_seed must lie in 1 to %" PRIu64 "\n", kAmoInitSeedMax);
      return 2;
    }
  }
  plusarg(argc, argv, "cov", options.coverage_file);
  options.stop_on_error = plusarg(argc, argv, "stop_on_error", value);
  if (plusarg(argc, argv, "max_errors", value)) Log::get().set_max_errors(std::atoi(value.c_str()));

  auto it = amo_test_registry().find(options.test);
  if (it == amo_test_registry().end()) {
    std::fprintf(stderr, "unknown test %s\n", options.test.c_str());
    return 2;
  }

  bool failed;
  {
    AmoHarness harness(options, argc, argv);
    if (plusarg(argc, argv, "trace_word", value)) {
      harness.board.trace_word = std::strtoull(value.c_str(), nullptr, 0);
      harness.far.trace_addr = harness.board.trace_word;
    }
    it->second(harness);
    // A failed assertion stops the run unless the simulator was told to go on; it fails it either way.
    if (harness.rtl_errors() > 0) TB_ERROR("%d failed assertions or errors of the RTL", harness.rtl_errors());
    if (!harness.hung) harness.board.end_of_test_checks();
    auto& board = harness.board;
    std::printf("checked: %" PRIu64 " responses, %" PRIu64 " atomics, %" PRIu64 " reductions, %" PRIu64
                " lanes, %" PRIu64 " errors, %" PRIu64 " plain bytes, %" PRIu64 " final words, peak %zu orders; %" PRIu64
                " cycles\n",
                board.responses, board.atomics_checked, board.reductions_checked, board.lanes_checked,
                board.errors_checked, board.plain_bytes_checked, board.finals_checked, board.peak_states, harness.cycle);
    std::printf("atomic lanes: %" PRIu64 " CAS matched, %" PRIu64 " CAS failed, %" PRIu64 " INC or DEC wrapped\n",
                board.cas_matched, board.cas_failed, board.wraps);
    if (board.responses == 0) TB_ERROR("the test checked no response");
    failed = harness.failed();
  }
  std::printf("%s %s seed %" PRIu64 " (%d errors)\n", failed ? "FAIL" : "PASS", options.test.c_str(), options.seed,
              Log::get().errors());
  return failed ? 1 : 0;
}

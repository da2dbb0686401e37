#include <cstdlib>

#include "harness.h"
#include "tests.h"
#include "verilated.h"

int main(int argc, char** argv) {
  Options options;
  std::string value;
  if (plusarg(argc, argv, "list", value)) {
    for (const auto& entry : test_registry()) std::printf("%s\n", entry.first.c_str());
    return 0;
  }
  if (!plusarg(argc, argv, "test", options.test)) {
    std::fprintf(stderr, "usage: %s +test=NAME [+seed=N] [+init_seed=N] [+cycles=N] [+cov=FILE] | +list=1\n", argv[0]);
    return 2;
  }
  if (plusarg(argc, argv, "seed", value)) options.seed = std::strtoull(value.c_str(), nullptr, 0);
  if (plusarg(argc, argv, "cycles", value)) options.cycles = std::strtoull(value.c_str(), nullptr, 0);
  if (plusarg(argc, argv, "init_seed", value)) {
    options.init_seed = std::strtoull(value.c_str(), nullptr, 0);
    if (options.init_seed == 0 || options.init_seed > kInitSeedMax) {
      std::fprintf(stderr, "+init_seed must lie in 1 to %llu\n", (unsigned long long)kInitSeedMax);
      return 2;
    }
  }
  plusarg(argc, argv, "cov", options.coverage_file);
  options.stop_on_error = plusarg(argc, argv, "stop_on_error", value);
  if (plusarg(argc, argv, "trace_id", value)) options.trace_id = std::atoi(value.c_str());
  if (plusarg(argc, argv, "trace_line", value)) options.trace_line = std::strtoull(value.c_str(), nullptr, 0);
  if (plusarg(argc, argv, "drop_mix", value)) options.drop_mix = std::atoi(value.c_str());
  if (plusarg(argc, argv, "max_errors", value)) Log::get().set_max_errors(std::atoi(value.c_str()));

  auto it = test_registry().find(options.test);
  if (it == test_registry().end()) {
    std::fprintf(stderr, "unknown test %s\n", options.test.c_str());
    return 2;
  }

  bool failed;
  {
    Harness harness(options, argc, argv);
    harness.model.verbose = options.trace_id >= 0 || options.trace_line != kNever;
    if (plusarg(argc, argv, "corrupt_every", value)) harness.mem->config.corrupt_every = std::strtoull(value.c_str(), nullptr, 0);
    if (plusarg(argc, argv, "snapshot", value)) harness.mem->config.snapshot = std::atof(value.c_str());
    it->second(harness);
    if (!harness.hung) harness.model.end_of_test_checks();
    std::printf("checked: %llu responses, %llu read bytes (%llu unchecked), %llu acquires, %llu releases, "
                "%llu drops; %llu cycles\n",
                (unsigned long long)harness.model.responses, (unsigned long long)harness.model.bytes_checked,
                (unsigned long long)harness.model.bytes_unchecked,
                (unsigned long long)harness.model.acquires_checked,
                (unsigned long long)harness.model.releases_checked,
                (unsigned long long)harness.model.drops_checked, (unsigned long long)harness.cycle);
    std::printf("errors: %llu reads and %llu writes answered with an error; %llu read bytes judged at "
                "the answer of their write, %llu of them failed\n",
                (unsigned long long)harness.model.read_errors_seen,
                (unsigned long long)harness.model.write_errors_seen,
                (unsigned long long)harness.model.claims_made, (unsigned long long)harness.model.claims_failed);
    if (harness.model.responses == 0) TB_ERROR("the test checked no response");
    failed = harness.failed();
  }
  std::printf("%s %s seed %llu (%d errors)\n", failed ? "FAIL" : "PASS", options.test.c_str(),
              (unsigned long long)options.seed, Log::get().errors());
  return failed ? 1 : 0;
}

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "harness.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

void usage() {
  std::printf("usage: pds_top_tb --test NAME [--seed N] [--max-cycles N] [--verbose] [--vcd FILE] [--plant NAME] [+verilator+...]\n"
              "       pds_top_tb --list\n");
}

}  // namespace

int main(int argc, char** argv) {
  tb::Options options;
  bool list = false;
  for (int k = 1; k < argc; ++k) {
    std::string arg = argv[k];
    if (arg == "--test" && k + 1 < argc) {
      options.test = argv[++k];
    } else if (arg == "--seed" && k + 1 < argc) {
      options.seed = std::strtoull(argv[++k], nullptr, 0);
    } else if (arg == "--max-cycles" && k + 1 < argc) {
      options.max_cycles = std::strtoull(argv[++k], nullptr, 0);
    } else if (arg == "--vcd" && k + 1 < argc) {
      options.vcd = argv[++k];
    } else if (arg == "--plant" && k + 1 < argc) {
      options.plant = argv[++k];
    } else if (arg == "--verbose") {
      options.verbose = true;
    } else if (arg == "--list") {
      list = true;
    } else if (arg.rfind("+", 0) != 0) {
      usage();
      return 2;
    }
  }

  if (list) {
    for (const tb::TestEntry& entry : tb::test_list()) std::printf("%s\n", entry.name);
    return 0;
  }
  const tb::TestEntry* chosen = nullptr;
  for (const tb::TestEntry& entry : tb::test_list())
    if (options.test == entry.name) chosen = &entry;
  if (!chosen) {
    std::printf("FAIL unknown test '%s'\n", options.test.c_str());
    usage();
    return 2;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  bool passed = false;
  std::string failure;
  uint64_t cycles = 0, bundles = 0, writes = 0;
  {
    tb::Harness harness(options, *context);
    harness.reset(10);
    passed = chosen->run(harness) && !harness.failed();
    if (passed) passed = harness.finish_image_checks();
    if (harness.image_saves) std::printf("%s\n", harness.image_report().c_str());
    if (!passed) {
      failure = harness.failed() ? harness.failure() : "test returned failure without a reason";
      failure += " [" + harness.describe() + "]";
    }
    if (context->gotError()) {
      passed = false;
      failure = "simulation error (assertion or $error) at cycle " + std::to_string(harness.cycle());
    }
    cycles = harness.cycle();
    bundles = harness.lockstep().bundles_checked();
    writes = harness.lockstep().writes_checked();
#if VM_COVERAGE
    // The counters live in the model, so they are written before the harness deletes it.
    context->coveragep()->write();
#endif
  }

  std::printf("%s seed %llu: %llu cycles, %llu bundles and %llu writes in the last lock-step run\n",
              options.test.c_str(), static_cast<unsigned long long>(options.seed),
              static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(bundles),
              static_cast<unsigned long long>(writes));
  if (!passed) {
    std::printf("FAIL %s\n", failure.c_str());
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}

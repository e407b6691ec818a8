// mtoe_tb: runs one named top-level test on one seed
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>

#include "bench.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

static std::map<std::string, TestFunction>& registry() {
  static std::map<std::string, TestFunction> tests;
  return tests;
}

void register_test(const std::string& name, TestFunction function) { registry()[name] = function; }

std::vector<std::string> test_names() {
  std::vector<std::string> names;
  for (auto& [name, function] : registry()) names.push_back(name);
  return names;
}

static void usage() {
  printf("usage: mtoe_tb --test NAME [--seed N] [--frames N] [--max-cycles N] [--out DIR] [-v] [--verbose-from FRAME]\n");
  printf("tests:");
  for (const std::string& name : test_names()) printf(" %s", name.c_str());
  printf("\n");
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Options options;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) {
        usage();
        exit(2);
      }
      return argv[++i];
    };
    if (arg == "--test")
      options.test = value();
    else if (arg == "--seed")
      options.seed = (uint32_t)strtoul(value().c_str(), nullptr, 0);
    else if (arg == "--frames")
      options.frames = strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--max-cycles")
      options.max_cycles = strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--out")
      options.out_dir = value();
    else if (arg == "-v")
      options.verbose = true;
    else if (arg == "--verbose-from")
      options.verbose_from = strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--list") {
      for (const std::string& name : test_names()) printf("%s\n", name.c_str());
      return 0;
    } else if (arg[0] == '+') {
      continue;
    } else {
      usage();
      return 2;
    }
  }
  auto it = registry().find(options.test);
  if (it == registry().end()) {
    usage();
    return 2;
  }

  printf("TEST %s seed %u\n", options.test.c_str(), options.seed);
  Bench bench(options);
  std::string aborted;
  try {
    it->second(bench);
  } catch (const TestAbort& abort) {
    aborted = abort.why;
  }

  for (const Measure& m : bench.measures) {
    if (m.samples.empty()) {
      printf("MEASURE %s: no samples (target %lld)\n", m.name.c_str(), (long long)m.target);
      bench.fail("measurement %s has no samples", m.name.c_str());
      continue;
    }
    int64_t best = *std::min_element(m.samples.begin(), m.samples.end());
    if (m.target == Measure::kNoTarget)
      printf("MEASURE %s: worst %lld, best %lld over %zu samples, no target\n", m.name.c_str(), (long long)m.worst(),
             (long long)best, m.samples.size());
    else
      printf("MEASURE %s: worst %lld, best %lld over %zu samples, target %lld: %s\n", m.name.c_str(),
             (long long)m.worst(), (long long)best, m.samples.size(), (long long)m.target,
             m.worst() <= m.target ? "met" : "MISSED");
    if (m.samples.size() <= 16) {
      printf("  samples:");
      for (int64_t v : m.samples) printf(" %lld", (long long)v);
      printf("\n");
    }
    if (m.worst() > m.target) bench.fail("target %s missed", m.name.c_str());
  }
  for (const std::string& pattern : bench.expected_warnings)
    printf("EXPECT_WARNING %s\n", pattern.c_str());
  printf("cycles %llu, tx good frames %llu, rx frames %llu, errors %d\n",
         (unsigned long long)bench.cycle, (unsigned long long)bench.tx_frames_good,
         (unsigned long long)bench.rx_frames_offered, bench.errors);
  if (!aborted.empty()) printf("aborted: %s\n", aborted.c_str());

  // A checker failure stops the run, unless +verilator+error+limit lets it go on, and fails it
  // either way
  int assertion_failures = Verilated::threadContextp()->errorCount();
  if (assertion_failures) printf("assertions: %d failures\n", assertion_failures);
  bool pass = bench.errors == 0 && aborted.empty() && assertion_failures == 0;

#if VM_COVERAGE
  std::string coverage_path = options.out_dir + "/" + options.test + "_" + std::to_string(options.seed) + ".dat";
  Verilated::threadContextp()->coveragep()->write(coverage_path.c_str());
#endif
  printf("%s %s seed %u\n", pass ? "PASS" : "FAIL", options.test.c_str(), options.seed);
  return pass ? 0 : 1;
}

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>

#include "tb_bench.h"

namespace {

// Fixed seed per test, so every test draws its own sequence.
uint64_t name_seed(const std::string& name) {
  uint64_t hash = 1469598103934665603ull;
  for (char letter : name) hash = (hash ^ static_cast<unsigned char>(letter)) * 1099511628211ull;
  return hash & 0xffffffffu;
}

void usage() {
  std::printf("usage: tb TEST [--seed N] [+plusarg ...]\n       tb --list\n");
}

}  // namespace

int main(int argc, char** argv) {
  tb::TestArgs args;
  bool list = false;
  bool seeded = false;
  for (int index = 1; index < argc; index++) {
    if (!std::strcmp(argv[index], "--list")) {
      list = true;
    } else if (!std::strcmp(argv[index], "--seed") && index + 1 < argc) {
      args.seed = std::strtoull(argv[++index], nullptr, 0);
      seeded = true;
    } else if (argv[index][0] == '+') {
      args.plusargs.emplace_back(argv[index]);
    } else if (args.name.empty()) {
      args.name = argv[index];
    } else {
      usage();
      return 2;
    }
  }

  if (list) {
    for (const tb::TestEntry& entry : tb::test_registry()) std::printf("%s\n", entry.name.c_str());
    return 0;
  }
  if (args.name.empty()) {
    usage();
    return 2;
  }

  const tb::TestEntry* found = nullptr;
  for (const tb::TestEntry& entry : tb::test_registry()) {
    if (entry.name == args.name) found = &entry;
  }
  if (!found) {
    std::printf("FAIL %s: no such test\n", args.name.c_str());
    return 1;
  }
  args.watchdog = found->watchdog;
  if (!seeded) args.seed = name_seed(args.name);

  std::string failure;
  uint64_t cycles = 0;
  try {
    tb::Bench bench(args);
    try {
      found->body(bench);
    } catch (const tb::TestStop&) {
    }
    cycles = bench.env().cycle();
    // Sweeps that the model started, so a run shows which orders sweep
    bench.report("model_sweeps", static_cast<double>(bench.model().sweeps_started()));
    if (bench.env().failed()) failure = bench.env().failures().front();
  } catch (const std::exception& error) {
    failure = std::string("exception: ") + error.what();
  }

  if (failure.empty()) {
    std::printf("PASS %s (seed %llu, %llu cycles)\n", args.name.c_str(),
                static_cast<unsigned long long>(args.seed), static_cast<unsigned long long>(cycles));
    return 0;
  }
  std::printf("FAIL %s (seed %llu): %s\n", args.name.c_str(), static_cast<unsigned long long>(args.seed),
              failure.c_str());
  return 1;
}

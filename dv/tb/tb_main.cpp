#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <stdexcept>
#include <string>
#include <vector>

#include "msm_fp.h"
#include "tb_env.h"
#include "tb_tests.h"

namespace {

std::vector<std::string> split(const std::string& text) {
  std::vector<std::string> parts;
  size_t start = 0;
  while (start <= text.size()) {
    const size_t comma = text.find(',', start);
    const size_t end = comma == std::string::npos ? text.size() : comma;
    if (end > start) parts.push_back(text.substr(start, end - start));
    start = end + 1;
  }
  return parts;
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::string> names;
  uint64_t seed = 1;
  std::vector<std::string> plusargs;
  bool list = false;
  uint32_t shown = 25;
  bool packets = false;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) {
      for (const auto& name : split(arg.substr(6))) names.push_back(name);
    } else if (arg.rfind("+seed=", 0) == 0) {
      seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
    } else if (arg.rfind("+errors=", 0) == 0) {
      shown = static_cast<uint32_t>(std::strtoul(arg.c_str() + 8, nullptr, 0));
    } else if (arg == "+packets") {
      packets = true;
    } else if (arg == "--list") {
      list = true;
    } else {
      plusargs.push_back(arg);
    }
  }
  const auto& cases = tb::test_cases();
  if (list) {
    for (const auto& test : cases) std::printf("%s\n", test.name.c_str());
    return 0;
  }
  if (names.empty() || (names.size() == 1 && names[0] == "all")) {
    names.clear();
    for (const auto& test : cases) names.push_back(test.name);
  }
  msm::fp_environment_init();
  if (!msm::fp_environment_ok()) {
    std::printf("FAIL fp_environment\n0 passed, 1 failed\n");
    return 1;
  }

  int passed = 0;
  int failed = 0;
  for (const auto& name : names) {
    const tb::TestCase* test = nullptr;
    for (const auto& candidate : cases) {
      if (candidate.name == name) test = &candidate;
    }
    if (!test) {
      std::printf("FAIL %s: no such test\n", name.c_str());
      ++failed;
      continue;
    }
    std::printf("RUN  %s seed %llu\n", name.c_str(), static_cast<unsigned long long>(seed));
    std::fflush(stdout);
    uint32_t errors = 0;
    uint64_t cycles = 0;
    {
      tb::Env env(seed, plusargs);
      env.watchdog = test->watchdog;
      env.reporter.shown = shown;
      env.sink.print_packets = packets;
      try {
        test->body(env);
      } catch (const std::exception& stop) {
        env.error(std::string("test stopped: ") + stop.what());
      }
      env.close_dump();
      errors = env.reporter.errors();
      cycles = env.now();
    }
    if (errors == 0) {
      std::printf("PASS %s seed %llu (%llu cycles)\n", name.c_str(), static_cast<unsigned long long>(seed),
                  static_cast<unsigned long long>(cycles));
      ++passed;
    } else {
      std::printf("FAIL %s seed %llu (%u errors, %llu cycles)\n", name.c_str(), static_cast<unsigned long long>(seed),
                  errors, static_cast<unsigned long long>(cycles));
      ++failed;
    }
    std::fflush(stdout);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

#pragma once

#include <functional>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {

struct TestCase {
  std::string name;
  std::function<void(Env&)> body;
  uint64_t watchdog;
};

// every test of every file, in registration order
const std::vector<TestCase>& test_cases();

// a file of tests adds them with one static instance of this
struct TestRegistration {
  explicit TestRegistration(std::vector<TestCase> cases);
};

}  // namespace tb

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

const std::vector<TestCase>& test_cases();

}  // namespace tb

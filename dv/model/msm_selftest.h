#pragma once

// counters, check macro and runner shared by the model's self-test programs;
// each program is one translation unit, so the counters live in an unnamed namespace

#include <cstdio>

namespace {

int passed = 0;
int failed = 0;
int checks_failed = 0;

#define CHECK_EQ(actual, expected)                                                       \
  do {                                                                                   \
    const auto actual_value = (actual);                                                  \
    const auto expected_value = (expected);                                              \
    if (!(actual_value == expected_value)) {                                             \
      std::printf("  %s:%d: %s = 0x%llx, expected 0x%llx\n", __FILE__, __LINE__, #actual, \
                  static_cast<unsigned long long>(actual_value),                         \
                  static_cast<unsigned long long>(expected_value));                      \
      ++checks_failed;                                                                   \
    }                                                                                    \
  } while (0)

void run(const char* name, void (*test)()) {
  const int before = checks_failed;
  test();
  if (checks_failed == before) {
    std::printf("PASS %s\n", name);
    ++passed;
  } else {
    std::printf("FAIL %s\n", name);
    ++failed;
  }
}

}  // namespace

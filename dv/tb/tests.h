#pragma once

#include <map>
#include <string>

#include "bench.h"

namespace bss {

using TestFunction = void (*)(Bench& bench);

std::map<std::string, TestFunction>& test_registry();

struct TestRegistration {
  TestRegistration(const char* name, TestFunction function) { test_registry()[name] = function; }
};

}  // namespace bss

// A test is a function of the bench, registered under its name
#define BSS_TEST(name)                                                               \
  static void test_##name(bss::Bench& bench);                                        \
  static const bss::TestRegistration registration_##name(#name, test_##name);        \
  static void test_##name(bss::Bench& bench)

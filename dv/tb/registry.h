// Test registry

#pragma once

#include <string>
#include <vector>

namespace tb {

class Tb;

using TestFunction = void (*)(Tb&);

struct TestEntry {
  const char* name;
  TestFunction function;
};

std::vector<TestEntry>& test_registry();

struct TestRegistration {
  TestRegistration(const char* name, TestFunction function) { test_registry().push_back({name, function}); }
};

}  // namespace tb

#define TB_TEST(name)                                                            \
  static void test_##name(tb::Tb& tb);                                           \
  static const tb::TestRegistration registration_##name(#name, test_##name);     \
  static void test_##name(tb::Tb& tb)

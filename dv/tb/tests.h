#pragma once

#include <functional>
#include <map>
#include <string>

class Harness;

using TestFunction = std::function<void(Harness&)>;

std::map<std::string, TestFunction>& test_registry();

struct TestRegistration {
  TestFunction function;
  TestRegistration(const char* name, TestFunction fn) : function(fn) { test_registry()[name] = fn; }
};

#define BZM_TEST(name)                                          \
  static void test_##name(Harness& h);                          \
  static TestRegistration registration_##name(#name, test_##name); \
  static void test_##name(Harness& h)

#pragma once

#include <functional>
#include <map>
#include <string>

class AmoHarness;

using AmoTestFunction = std::function<void(AmoHarness&)>;

std::map<std::string, AmoTestFunction>& amo_test_registry();

struct AmoTestRegistration {
  AmoTestRegistration(const char* name, AmoTestFunction fn) { amo_test_registry()[name] = fn; }
};

#define AMO_TEST(name)                                                 \
  static void amo_test_##name(AmoHarness& h);                          \
  static AmoTestRegistration amo_registration_##name(#name, amo_test_##name); \
  static void amo_test_##name(AmoHarness& h)

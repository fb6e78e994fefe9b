#pragma once

#include <functional>
#include <map>
#include <string>

#include "bench.h"

namespace wdw {

using TestBody = std::function<void(Bench&)>;

std::map<std::string, TestBody>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, TestBody body) { test_registry()[name] = std::move(body); }
};

}  // namespace wdw

#define WDW_TEST(name)                                                      \
  static void test_##name(wdw::Bench& bench);                               \
  static wdw::TestRegistrar registrar_##name(#name, test_##name);           \
  static void test_##name(wdw::Bench& bench)

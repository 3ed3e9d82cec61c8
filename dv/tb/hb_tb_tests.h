// Registry of the top-level tests
#ifndef HB_TB_TESTS_H
#define HB_TB_TESTS_H

#include <functional>
#include <map>
#include <string>

#include "hb_tb_env.h"

using hb_tb_test = std::function<void(hb_tb_env&)>;

std::map<std::string, hb_tb_test>& hb_tb_registry();

struct hb_tb_register {
  hb_tb_register(const char* name, hb_tb_test test) { hb_tb_registry()[name] = test; }
};

#define HB_TB_TEST(name)                                    \
  static void test_##name(hb_tb_env& env);                  \
  static hb_tb_register register_##name(#name, test_##name); \
  static void test_##name(hb_tb_env& env)

#endif

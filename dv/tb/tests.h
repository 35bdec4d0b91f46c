#pragma once

#include <map>
#include <string>

#include "env.h"

namespace tb {

using TestFunction = void (*)(Env&);

std::map<std::string, TestFunction>& test_registry();

// a test file of its own registers its tests with a static TestRegistration each
struct TestRegistration {
  TestRegistration(const std::string& name, TestFunction function) { test_registry().emplace(name, function); }
};

}  // namespace tb

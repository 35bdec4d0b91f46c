#pragma once

#include <map>
#include <string>

#include "env.h"

namespace tb {

using TestFunction = void (*)(Env&);

const std::map<std::string, TestFunction>& test_registry();

}  // namespace tb

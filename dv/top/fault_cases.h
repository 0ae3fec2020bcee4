#ifndef FAULT_CASES_H
#define FAULT_CASES_H

#include <functional>
#include <map>
#include <string>

#include "smn_env.h"

namespace smn {

// fault, reset and recovery cases of the top-level testbench
void add_fault_cases(std::map<std::string, std::function<void(Env&)>>& tests);

}  // namespace smn

#endif

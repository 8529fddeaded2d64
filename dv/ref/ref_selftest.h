#pragma once

#include <functional>
#include <string>

namespace sbm {

// Runs the model against hand-made handshake sequences and returns the number of cases it got wrong
unsigned ref_model_selftest(const std::function<void(const std::string&)>& print);

}  // namespace sbm

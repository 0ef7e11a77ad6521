#pragma once

#include <string>

#include "tb_bench.h"

namespace tb {

// Number after key in a macro's instance path, 0 when the path has no key
int path_index(const std::string& path, const std::string& key);

// Limits every macro to the data bits of its store, declares the stored
// words of every store and turns on flip tracking, with the LSC table
// flips held until their word is read
void declare_stores(Bench& bench);

}  // namespace tb

#pragma once

#include <string>

#include "tb_bench.h"

namespace tb {

// The scrub buffer holds two R beats per word, each four reference words
// and their four corrected flags. No even split follows the 32-bit words
// past the first beat's flags, so it is drawn as eight 33-bit words, about
// one reference word and one flag each.
constexpr int kScrubBufferBits = 2 * (4 * 32 + 4);
constexpr int kScrubStoredBits = kScrubBufferBits / 8;

// Number after key in a macro's instance path, 0 when the path has no key
int path_index(const std::string& path, const std::string& key);

// Limits every macro to the data bits of its store, declares the stored
// words of every store and turns on flip tracking, with the LSC table
// flips held until their word is read
void declare_stores(Bench& bench);

}  // namespace tb

#pragma once

#include <string>
#include <vector>

#include "tb_bench.h"

namespace tb {

// The scrub buffer holds two R beats per word, each four reference words
// and their four corrected flags. No even split follows the 32-bit words
// past the first beat's flags, so it is drawn as eight 33-bit words, about
// one reference word and one flag each.
constexpr int kScrubBufferBits = 2 * (4 * 32 + 4);
constexpr int kScrubStoredBits = kScrubBufferBits / 8;

// STORES
enum class Store {
  kPool, kWindow, kSdn, kDms, kChroma, kLsc, kTnr, kCache, kStats, kSdnSeen, kDmsSeen, kTnrSeen, kScrub, kOther
};
constexpr int kStoreCount = static_cast<int>(Store::kOther);

// Every RAM macro belongs to one group. Data bits per RAM word and bits per
// stored word, the word that one code protects.
struct StoreGroup {
  Store store;
  const char* path;
  int data_bits;
  int word_bits;
};

// Group of a macro path, nullptr for a macro of no known store
const StoreGroup* store_group(const std::string& path);
const char* store_name(Store store);

// Number after key in a macro's instance path, 0 when the path has no key
int path_index(const std::string& path, const std::string& key);

// Clears the injector and limits every macro to the data bits of its store.
// Returns the paths of the macros of no known store.
std::vector<std::string> limit_store_bits();
void declare_stored_words();

// Both of the above and flip tracking, with the LSC table flips held until
// their word is read
void declare_stores(Bench& bench);

}  // namespace tb

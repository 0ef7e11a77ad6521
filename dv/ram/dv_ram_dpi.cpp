#include "dv_ram_dpi.h"

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <mutex>
#include <string>
#include <vector>

namespace {

struct Ram {
  std::string path;
  int width = 0;
  int depth = 0;
  uint64_t path_hash = 0;
  bool selected = true;
  std::vector<uint32_t> drawn_frame;      // frame + 1 of the last random draw per word
  std::multimap<int, int> armed;          // addr -> bit, one-shot
  std::vector<uint32_t> mask;             // mask of the read in progress
};

struct Injector {
  std::mutex lock;
  std::vector<Ram> rams;
  size_t armed_total = 0;
  bool random_on = false;
  uint64_t seed = 0;
  double single_rate = 0.0;
  double double_rate = 0.0;
  std::string selection;
  uint32_t frame = 0;
  uint64_t flipped_bits = 0;
  uint64_t single_flips = 0;
  uint64_t double_flips = 0;
};

Injector &injector() {
  static Injector instance;
  return instance;
}

uint64_t mix(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

uint64_t hash_path(const std::string &path) {
  uint64_t hash = 0xcbf29ce484222325ull;
  for (unsigned char c : path) {
    hash = (hash ^ c) * 0x100000001b3ull;
  }
  return hash;
}

bool matches(const std::string &path, const char *substring) {
  return substring == nullptr || path.find(substring) != std::string::npos;
}

void flip_bit(Ram &ram, int bit) {
  ram.mask[bit / 32] ^= 1u << (bit % 32);
}

// The whole mask of a read is built at its first chunk, and the model collects the rest.
void build_mask(Injector &inj, Ram &ram, int addr) {
  std::fill(ram.mask.begin(), ram.mask.end(), 0u);

  auto range = ram.armed.equal_range(addr);
  for (auto it = range.first; it != range.second; ++it) {
    flip_bit(ram, it->second);
    inj.flipped_bits++;
    inj.single_flips++;
    inj.armed_total--;
  }
  ram.armed.erase(range.first, range.second);

  if (!inj.random_on || !ram.selected || addr < 0 || addr >= ram.depth) return;
  if (ram.drawn_frame[addr] == inj.frame + 1) return;
  ram.drawn_frame[addr] = inj.frame + 1;

  uint64_t draw = mix(inj.seed ^ mix(ram.path_hash ^ mix((uint64_t(inj.frame) << 32) | uint32_t(addr))));
  double uniform = double(draw >> 11) * (1.0 / 9007199254740992.0);
  uint64_t place = mix(draw);
  if (uniform < inj.single_rate) {
    flip_bit(ram, int(place % uint64_t(ram.width)));
    inj.flipped_bits++;
    inj.single_flips++;
  } else if (uniform < inj.single_rate + inj.double_rate && ram.width > 1) {
    int bit = int(place % uint64_t(ram.width - 1));
    flip_bit(ram, bit);
    flip_bit(ram, bit + 1);
    inj.flipped_bits += 2;
    inj.double_flips++;
  }
}

}  // namespace

extern "C" {

int dv_ram_register(const char *path, int width, int depth) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  Ram ram;
  ram.path = path;
  ram.width = width;
  ram.depth = depth;
  ram.path_hash = hash_path(ram.path);
  ram.selected = inj.selection.empty() || matches(ram.path, inj.selection.c_str());
  ram.drawn_frame.assign(size_t(depth), 0u);
  ram.mask.assign(size_t((width + 31) / 32), 0u);
  inj.rams.push_back(ram);
  return int(inj.rams.size()) - 1;
}

unsigned int dv_ram_flip(int handle, int addr, int chunk) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  if (handle < 0 || size_t(handle) >= inj.rams.size()) return 0u;
  Ram &ram = inj.rams[size_t(handle)];
  if (chunk < 0 || size_t(chunk) >= ram.mask.size()) return 0u;
  if (chunk == 0) build_mask(inj, ram, addr);
  return ram.mask[size_t(chunk)];
}

int dv_ram_active(void) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  return (inj.random_on || inj.armed_total > 0) ? 1 : 0;
}

void dv_ram_clear(void) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  for (Ram &ram : inj.rams) {
    ram.armed.clear();
    std::fill(ram.drawn_frame.begin(), ram.drawn_frame.end(), 0u);
  }
  inj.armed_total = 0;
  inj.random_on = false;
  inj.single_rate = 0.0;
  inj.double_rate = 0.0;
  inj.frame = 0;
  inj.flipped_bits = 0;
  inj.single_flips = 0;
  inj.double_flips = 0;
}

int dv_ram_inject(const char *path_substring, int addr, int bit) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  int armed = 0;
  for (Ram &ram : inj.rams) {
    if (!matches(ram.path, path_substring)) continue;
    if (addr < 0 || addr >= ram.depth || bit < 0 || bit >= ram.width) continue;
    ram.armed.emplace(addr, bit);
    inj.armed_total++;
    armed++;
  }
  return armed;
}

void dv_ram_inject_random(unsigned long long seed, double single_rate, double adjacent_double_rate) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  inj.seed = seed;
  inj.single_rate = single_rate;
  inj.double_rate = adjacent_double_rate;
  inj.random_on = single_rate > 0.0 || adjacent_double_rate > 0.0;
}

void dv_ram_select(const char *path_substring) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  inj.selection = path_substring == nullptr ? "" : path_substring;
  for (Ram &ram : inj.rams) {
    ram.selected = inj.selection.empty() || matches(ram.path, inj.selection.c_str());
  }
}

void dv_ram_next_frame(void) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  inj.frame++;
}

unsigned long long dv_ram_flipped_bits(void) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  return inj.flipped_bits;
}

unsigned long long dv_ram_single_flips(void) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  return inj.single_flips;
}

unsigned long long dv_ram_double_flips(void) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  return inj.double_flips;
}

int dv_ram_count(void) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  return int(inj.rams.size());
}

const char *dv_ram_path(int handle) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  if (handle < 0 || size_t(handle) >= inj.rams.size()) return "";
  return inj.rams[size_t(handle)].path.c_str();
}

int dv_ram_width(int handle) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  if (handle < 0 || size_t(handle) >= inj.rams.size()) return 0;
  return inj.rams[size_t(handle)].width;
}

int dv_ram_depth(int handle) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  if (handle < 0 || size_t(handle) >= inj.rams.size()) return 0;
  return inj.rams[size_t(handle)].depth;
}

void dv_ram_print(void) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  for (size_t handle = 0; handle < inj.rams.size(); handle++) {
    const Ram &ram = inj.rams[handle];
    std::printf("ram %zu: %s %dx%d\n", handle, ram.path.c_str(), ram.depth, ram.width);
  }
  std::printf("flips: %llu bits, %llu single, %llu adjacent double\n",
              (unsigned long long)inj.flipped_bits, (unsigned long long)inj.single_flips,
              (unsigned long long)inj.double_flips);
  std::fflush(stdout);
}

}  // extern "C"

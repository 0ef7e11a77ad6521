#include "dv_ram_dpi.h"

#include <algorithm>
#include <deque>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <mutex>
#include <string>
#include <vector>

namespace {

struct LiveFlip {
  uint64_t armed_cycle = 0;
  uint64_t mask = 0;
  int low = 0;  // macro bit of mask bit 0
  bool adjacent_double = false;
  int period = 0;
  bool written = false;
  int write_pass = -1;
  int stored_word = -1;
  int part = 0;  // a flip across two tiles has a part in each
};

struct Ram {
  std::string path;
  int width = 0;
  int depth = 0;
  uint64_t path_hash = 0;
  bool selected = true;
  bool hold_until_read = false;
  int bit_limit = 0;
  std::vector<uint32_t> drawn_frame;      // frame + 1 of the last random draw per word
  std::multimap<int, int> armed;          // addr -> bit, one-shot
  std::vector<uint32_t> mask;             // mask of the read in progress
  std::vector<uint8_t> in_use;
  std::vector<int> word_pass;             // pass of the last write per word
  std::vector<uint64_t> pass_order;       // order number of each pass start
  int last_write_addr = -1;
  std::multimap<int, LiveFlip> live;
  int group = -1;
  int tile_row = 0;
  int column = 0;
};

// The tiles of one RAM wrapper instance, drawn per stored word
struct Group {
  std::string prefix;
  uint64_t path_hash = 0;
  int data_bits = 0;
  int word_bits = 0;
  int tile_width = 0;
  int tile_depth = 0;
  std::map<std::pair<int, int>, int> tiles;  // (tile row, column) -> handle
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

  // Live injection
  bool tracking = false;
  bool live_on = false;
  uint64_t live_seed = 0;
  double live_single_rate = 0.0;
  double live_double_rate = 0.0;
  uint64_t cycle = 0;
  int period = 0;
  uint64_t write_order = 0;
  uint64_t live_pending = 0;
  std::deque<dv_ram_landed_flip> landed;
  std::vector<Group> groups;
  std::vector<dv_ram_landed_flip> pending;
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

int index_after(const std::string &path, const char *key) {
  size_t at = path.find(key);
  if (at == std::string::npos) return 0;
  return std::atoi(path.c_str() + at + std::string(key).size());
}

bool matches(const std::string &path, const char *substring) {
  return substring == nullptr || path.find(substring) != std::string::npos;
}

struct Draw {
  uint64_t mask = 0;
  bool adjacent_double = false;
  uint64_t when = 0;
};

// One draw of a word of `bits` bits, fixed by the seed, the word's name and
// the frame or period, so that it does not depend on the order of reads
Draw draw_word(uint64_t seed, uint64_t hash, uint64_t epoch, uint32_t addr, int bits, double single_rate,
               double double_rate) {
  uint64_t value = mix(seed ^ mix(hash ^ mix((epoch << 32) | addr)));
  double uniform = double(value >> 11) * (1.0 / 9007199254740992.0);
  uint64_t place = mix(value);
  Draw draw;
  draw.when = mix(place);
  if (uniform < single_rate) {
    draw.mask = uint64_t{1} << (place % uint64_t(bits));
  } else if (uniform < single_rate + double_rate && bits > 1) {
    draw.mask = uint64_t{3} << (place % uint64_t(bits - 1));
    draw.adjacent_double = true;
  }
  return draw;
}

Draw draw_flip(const Injector &inj, uint64_t hash, uint32_t addr, int bits) {
  return draw_word(inj.live_seed, hash, uint64_t(inj.period), addr, bits, inj.live_single_rate,
                   inj.live_double_rate);
}

// Hash of stored word `word` of a group, kept apart from the macro paths
uint64_t stored_word_hash(const Group &group, int word) { return group.path_hash ^ mix(uint64_t(word) + 1); }

void flip_bit(Ram &ram, int bit) {
  ram.mask[bit / 32] ^= 1u << (bit % 32);
}

void land_live(Injector &inj, Ram &ram, int addr) {
  auto range = ram.live.equal_range(addr);
  for (auto it = range.first; it != range.second;) {
    LiveFlip &flip = it->second;
    bool due = flip.written || (ram.hold_until_read && flip.armed_cycle <= inj.cycle);
    if (!due) {
      ++it;
      continue;
    }
    for (int bit = 0; bit < 64 && flip.low + bit < ram.width; bit++) {
      if ((flip.mask >> bit) & 1u) flip_bit(ram, flip.low + bit);
    }
    inj.flipped_bits += uint64_t(__builtin_popcountll(flip.mask));
    if (flip.part == 0) {
      if (flip.adjacent_double) {
        inj.double_flips++;
      } else {
        inj.single_flips++;
      }
      inj.live_pending--;
    }
    dv_ram_landed_flip record;
    record.handle = int(&ram - inj.rams.data());
    record.addr = addr;
    record.mask = flip.mask;
    record.low = flip.low;
    record.adjacent_double = flip.adjacent_double ? 1 : 0;
    record.period = flip.period;
    record.write_pass = flip.written ? flip.write_pass : ram.word_pass[size_t(addr)];
    record.armed_cycle = flip.armed_cycle;
    record.landed_cycle = inj.cycle;
    record.stored_word = flip.stored_word;
    record.part = flip.part;
    inj.landed.push_back(record);
    it = ram.live.erase(it);
  }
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

  if (addr < 0 || addr >= ram.depth) return;
  if (inj.tracking && ram.hold_until_read) ram.in_use[size_t(addr)] = 1;
  if (!ram.live.empty()) land_live(inj, ram, addr);

  if (!inj.random_on || !ram.selected) return;
  if (ram.drawn_frame[addr] == inj.frame + 1) return;
  ram.drawn_frame[addr] = inj.frame + 1;

  if (ram.group < 0) {
    Draw draw = draw_word(inj.seed, ram.path_hash, inj.frame, uint32_t(addr), ram.width, inj.single_rate,
                          inj.double_rate);
    for (int bit = 0; bit < ram.width && bit < 64; bit++) {
      if ((draw.mask >> bit) & 1u) flip_bit(ram, bit);
    }
    inj.flipped_bits += uint64_t(__builtin_popcountll(draw.mask));
    if (draw.mask) (draw.adjacent_double ? inj.double_flips : inj.single_flips)++;
    return;
  }

  // Every tile of the RAM word makes the same draws and applies its own bits.
  // The tile with the lowest flipped bit counts the flip.
  const Group &group = inj.groups[size_t(ram.group)];
  uint32_t word_addr = uint32_t(ram.tile_row * group.tile_depth + addr);
  int low = ram.column * group.tile_width;
  int high = low + ram.width;
  for (int word = 0; word < group.data_bits / group.word_bits; word++) {
    int first = word * group.word_bits;
    if (first >= high || first + group.word_bits <= low) continue;
    Draw draw = draw_word(inj.seed, stored_word_hash(group, word), inj.frame, word_addr, group.word_bits,
                          inj.single_rate, inj.double_rate);
    if (!draw.mask) continue;
    for (int bit = 0; bit < group.word_bits; bit++) {
      int data_bit = first + bit;
      if (!((draw.mask >> bit) & 1u) || data_bit < low || data_bit >= high) continue;
      flip_bit(ram, data_bit - low);
      inj.flipped_bits++;
      if (bit == __builtin_ctzll(draw.mask)) (draw.adjacent_double ? inj.double_flips : inj.single_flips)++;
    }
  }
}

// Another tile of the RAM word holds a flip of the same stored word from
// another period, either on the data already or due before this one. The
// flip then waits, so that a stored word that lives through several periods
// still takes one flip per write.
bool sibling_holds(const Injector &inj, const Ram &ram, int addr, const LiveFlip &flip) {
  const Group &group = inj.groups[size_t(ram.group)];
  for (const auto &tile : group.tiles) {
    const Ram &other = inj.rams[size_t(tile.second)];
    if (tile.first.first != ram.tile_row || &other == &ram) continue;
    auto range = other.live.equal_range(addr);
    for (auto it = range.first; it != range.second; ++it) {
      const LiveFlip &held = it->second;
      if (held.stored_word != flip.stored_word || held.period == flip.period) continue;
      if (held.written || (held.armed_cycle <= inj.cycle && held.period < flip.period)) return true;
    }
  }
  return false;
}

void reset_tracking(Ram &ram) {
  std::fill(ram.in_use.begin(), ram.in_use.end(), uint8_t{0});
  std::fill(ram.word_pass.begin(), ram.word_pass.end(), -1);
  ram.pass_order.clear();
  ram.last_write_addr = -1;
  ram.live.clear();
  ram.hold_until_read = false;
  ram.bit_limit = ram.width;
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
  ram.in_use.assign(size_t(depth), 0u);
  ram.word_pass.assign(size_t(depth), -1);
  ram.bit_limit = width;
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

void dv_ram_write(int handle, int addr) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  if (!inj.tracking || handle < 0 || size_t(handle) >= inj.rams.size()) return;
  Ram &ram = inj.rams[size_t(handle)];
  if (addr < 0 || addr >= ram.depth) return;
  inj.write_order++;
  if (ram.last_write_addr < 0 || addr <= ram.last_write_addr) ram.pass_order.push_back(inj.write_order);
  ram.last_write_addr = addr;
  int pass = int(ram.pass_order.size()) - 1;
  ram.word_pass[size_t(addr)] = pass;
  ram.in_use[size_t(addr)] = 1;

  // The new data takes one waiting flip. A second one waits for the data
  // after it, because flips of two periods never meet one short-lived word.
  auto range = ram.live.equal_range(addr);
  LiveFlip *taken = nullptr;
  for (auto it = range.first; it != range.second; ++it) {
    LiveFlip &flip = it->second;
    if (flip.written) {
      flip.write_pass = pass;
      taken = &flip;
    }
  }
  for (auto it = range.first; it != range.second && taken == nullptr; ++it) {
    LiveFlip &flip = it->second;
    if (flip.armed_cycle > inj.cycle) continue;
    if (ram.group >= 0 && sibling_holds(inj, ram, addr, flip)) continue;
    flip.written = true;
    flip.write_pass = pass;
    taken = &flip;
  }
}

int dv_ram_active(void) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  return (inj.random_on || inj.armed_total > 0 || inj.tracking) ? 1 : 0;
}

void dv_ram_clear(void) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  for (Ram &ram : inj.rams) {
    ram.armed.clear();
    std::fill(ram.drawn_frame.begin(), ram.drawn_frame.end(), 0u);
    reset_tracking(ram);
    ram.group = -1;
  }
  inj.groups.clear();
  inj.tracking = false;
  inj.live_on = false;
  inj.live_single_rate = 0.0;
  inj.live_double_rate = 0.0;
  inj.period = 0;
  inj.write_order = 0;
  inj.live_pending = 0;
  inj.landed.clear();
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

void dv_ram_track(int on) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  inj.tracking = on != 0;
}

void dv_ram_set_cycle(unsigned long long cycle) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  inj.cycle = cycle;
}

void dv_ram_inject_live(unsigned long long seed, double single_rate, double adjacent_double_rate) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  inj.live_seed = seed;
  inj.live_single_rate = single_rate;
  inj.live_double_rate = adjacent_double_rate;
  inj.live_on = single_rate > 0.0 || adjacent_double_rate > 0.0;
}

void dv_ram_live_period(unsigned long long period_cycles) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  inj.period++;
  if (!inj.live_on) return;
  uint64_t span = period_cycles > 0 ? period_cycles : 1;

  // Macros of no group draw per macro word
  for (Ram &ram : inj.rams) {
    if (ram.group >= 0 || !ram.selected || ram.bit_limit < 1) continue;
    for (int addr = 0; addr < ram.depth; addr++) {
      if (!ram.in_use[size_t(addr)]) continue;
      Draw draw = draw_flip(inj, ram.path_hash, uint32_t(addr), ram.bit_limit);
      if (!draw.mask) continue;
      LiveFlip flip;
      flip.mask = draw.mask;
      flip.adjacent_double = draw.adjacent_double;
      flip.armed_cycle = inj.cycle + draw.when % span;
      flip.period = inj.period;
      ram.live.emplace(addr, flip);
      inj.live_pending++;
    }
  }

  // Grouped tiles draw once per stored word of the RAM word and split the
  // flip over the tiles that hold its bits
  for (const Group &group : inj.groups) {
    int words = group.data_bits / group.word_bits;
    for (const auto &tile : group.tiles) {
      if (tile.first.second != 0) continue;
      const Ram &first = inj.rams[size_t(tile.second)];
      if (!first.selected) continue;
      int tile_row = tile.first.first;
      for (int addr = 0; addr < group.tile_depth; addr++) {
        if (!first.in_use[size_t(addr)]) continue;
        uint32_t word_addr = uint32_t(tile_row * group.tile_depth + addr);
        for (int word = 0; word < words; word++) {
          Draw draw = draw_flip(inj, stored_word_hash(group, word), word_addr, group.word_bits);
          if (!draw.mask) continue;
          // Masks start at the lowest flipped bit of their tile, because a
          // tile can be wider than 64 bits
          std::map<int, std::vector<int>> parts;  // column -> flipped bits of that tile
          for (int bit = 0; bit < group.word_bits; bit++) {
            if (!((draw.mask >> bit) & 1u)) continue;
            int data_bit = word * group.word_bits + bit;
            parts[data_bit / group.tile_width].push_back(data_bit % group.tile_width);
          }
          int part = 0;
          for (const auto &entry : parts) {
            auto found = group.tiles.find({tile_row, entry.first});
            if (found == group.tiles.end()) continue;
            LiveFlip flip;
            flip.low = entry.second.front();
            for (int bit : entry.second) flip.mask |= uint64_t{1} << (bit - flip.low);
            flip.adjacent_double = draw.adjacent_double;
            flip.armed_cycle = inj.cycle + draw.when % span;
            flip.period = inj.period;
            flip.stored_word = word;
            flip.part = part++;
            inj.rams[size_t(found->second)].live.emplace(addr, flip);
          }
          if (part) inj.live_pending++;
        }
      }
    }
  }
}

void dv_ram_stored_words(const char *path_substring, int data_bits, int word_bits) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  if (word_bits < 1 || data_bits < word_bits) return;
  for (size_t handle = 0; handle < inj.rams.size(); handle++) {
    Ram &ram = inj.rams[handle];
    if (!matches(ram.path, path_substring)) continue;
    size_t cut = ram.path.find("gen_macros");
    std::string prefix = ram.path.substr(0, cut);
    int index = -1;
    for (size_t group = 0; group < inj.groups.size(); group++) {
      if (inj.groups[group].prefix == prefix) index = int(group);
    }
    if (index < 0) {
      Group group;
      group.prefix = prefix;
      group.path_hash = hash_path(prefix);
      group.tile_width = ram.width;
      group.tile_depth = ram.depth;
      inj.groups.push_back(group);
      index = int(inj.groups.size()) - 1;
    }
    Group &group = inj.groups[size_t(index)];
    group.data_bits = data_bits;
    group.word_bits = word_bits;
    ram.group = index;
    ram.tile_row = index_after(ram.path, "gen_row[");
    ram.column = index_after(ram.path, "gen_column[");
    group.tiles[{ram.tile_row, ram.column}] = int(handle);
  }
}

unsigned long long dv_ram_stored_words_in_use(void) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  unsigned long long words = 0;
  for (const Ram &ram : inj.rams) {
    if (!ram.selected) continue;
    if (ram.group < 0) {
      if (ram.bit_limit < 1) continue;
      for (uint8_t used : ram.in_use) words += used;
    } else if (ram.column == 0) {
      const Group &group = inj.groups[size_t(ram.group)];
      for (uint8_t used : ram.in_use) words += used ? uint64_t(group.data_bits / group.word_bits) : 0;
    }
  }
  return words;
}

int dv_ram_pending_count(void) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  inj.pending.clear();
  for (size_t handle = 0; handle < inj.rams.size(); handle++) {
    for (const auto &entry : inj.rams[handle].live) {
      const LiveFlip &flip = entry.second;
      dv_ram_landed_flip record{};
      record.handle = int(handle);
      record.addr = entry.first;
      record.mask = flip.mask;
      record.low = flip.low;
      record.adjacent_double = flip.adjacent_double ? 1 : 0;
      record.period = flip.period;
      record.write_pass = -1;
      record.armed_cycle = flip.armed_cycle;
      record.stored_word = flip.stored_word;
      record.part = flip.part;
      inj.pending.push_back(record);
    }
  }
  return int(inj.pending.size());
}

const dv_ram_landed_flip *dv_ram_pending(int index) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  if (index < 0 || size_t(index) >= inj.pending.size()) return nullptr;
  return &inj.pending[size_t(index)];
}

void dv_ram_hold_until_read(const char *path_substring) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  for (Ram &ram : inj.rams) {
    if (matches(ram.path, path_substring)) ram.hold_until_read = true;
  }
}

void dv_ram_limit_bits(const char *path_substring, int bits) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  for (Ram &ram : inj.rams) {
    if (matches(ram.path, path_substring)) ram.bit_limit = std::max(0, std::min(bits, std::min(ram.width, 64)));
  }
}

unsigned long long dv_ram_live_drop(void) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  unsigned long long dropped = inj.live_pending;
  for (Ram &ram : inj.rams) ram.live.clear();
  inj.live_pending = 0;
  return dropped;
}

unsigned long long dv_ram_words_in_use(void) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  unsigned long long words = 0;
  for (const Ram &ram : inj.rams) {
    if (!ram.selected || ram.bit_limit < 1) continue;
    for (uint8_t used : ram.in_use) words += used;
  }
  return words;
}

int dv_ram_words_in_use_of(int handle) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  if (handle < 0 || size_t(handle) >= inj.rams.size()) return 0;
  int words = 0;
  for (uint8_t used : inj.rams[size_t(handle)].in_use) words += used;
  return words;
}

unsigned long long dv_ram_live_pending(void) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  return inj.live_pending;
}

int dv_ram_landed_count(void) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  return int(inj.landed.size());
}

const dv_ram_landed_flip *dv_ram_landed(int index) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  if (index < 0 || size_t(index) >= inj.landed.size()) return nullptr;
  return &inj.landed[size_t(index)];
}

int dv_ram_passes(int handle) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  if (handle < 0 || size_t(handle) >= inj.rams.size()) return 0;
  return int(inj.rams[size_t(handle)].pass_order.size());
}

unsigned long long dv_ram_pass_order(int handle, int pass) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  if (handle < 0 || size_t(handle) >= inj.rams.size()) return 0;
  const Ram &ram = inj.rams[size_t(handle)];
  if (pass < 0 || size_t(pass) >= ram.pass_order.size()) return 0;
  return ram.pass_order[size_t(pass)];
}

int dv_ram_find(const char *path_substring) {
  Injector &inj = injector();
  std::lock_guard<std::mutex> guard(inj.lock);
  for (size_t handle = 0; handle < inj.rams.size(); handle++) {
    if (matches(inj.rams[handle].path, path_substring)) return int(handle);
  }
  return -1;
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

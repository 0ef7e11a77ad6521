#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "dv_ram_dpi.h"
#include "tb_bench.h"
#include "tb_regs.h"
#include "tb_store_groups.h"

namespace tb {

namespace {

constexpr int kNodes = 17;
constexpr int kChannelEntries = kNodes * kNodes;
constexpr int kEntries = 4 * kChannelEntries;
constexpr int kWordDataBits = 36;  // codeword A at the even bits, B at the odd bits
constexpr int kRounds = 4;

// LSC RAMS
struct LscMacro {
  std::string path;
  int ram = 0;          // 0 even node rows, 1 odd node rows
  int word_offset = 0;  // RAM word of the macro's word 0
  int bit_offset = 0;   // RAM word bit of the macro's bit 0
  int depth = 0;
  int width = 0;
};

std::vector<LscMacro> lsc_macros() {
  std::vector<LscMacro> macros;
  for (int handle = 0; handle < dv_ram_count(); handle++) {
    std::string path = dv_ram_path(handle);
    if (path.find("u_lsc.u_table") == std::string::npos) continue;
    LscMacro macro;
    macro.path = path;
    macro.ram = path.find("u_ram_odd") != std::string::npos ? 1 : 0;
    macro.depth = dv_ram_depth(handle);
    macro.width = dv_ram_width(handle);
    macro.word_offset = path_index(path, "gen_row[") * macro.depth;
    macro.bit_offset = path_index(path, ".gen_column[") * macro.width;
    macros.push_back(macro);
  }
  return macros;
}

// One flip of a RAM word bit at the next read of the word
bool arm_flip(const std::vector<LscMacro>& macros, int ram, int address, int bit) {
  for (const LscMacro& macro : macros) {
    if (macro.ram != ram || address < macro.word_offset || address >= macro.word_offset + macro.depth) continue;
    if (bit < macro.bit_offset || bit >= macro.bit_offset + macro.width) continue;
    return dv_ram_inject(macro.path.c_str(), address - macro.word_offset, bit - macro.bit_offset) == 1;
  }
  return false;
}

// A RAM word holds one node of a channel pair, channel 2h in codeword A
// and 2h + 1 in codeword B
struct LscWord {
  int ram = 0;
  int address = 0;
  int entry[2] = {};
};

// Words of a physical bank in the order of the scrubber's sweep
std::vector<LscWord> bank_words(int bank) {
  std::vector<LscWord> words;
  for (int ram = 0; ram < 2; ram++) {
    int rows = ram == 0 ? 9 : 8;
    for (int pair = 0; pair < 2; pair++) {
      for (int m = 0; m < rows; m++) {
        for (int i = 0; i < kNodes; i++) {
          LscWord word;
          word.ram = ram;
          word.address = ((2 * bank + pair) * rows + m) * kNodes + i;
          for (int codeword = 0; codeword < 2; codeword++) {
            word.entry[codeword] = (2 * pair + codeword) * kChannelEntries + kNodes * (2 * m + ram) + i;
          }
          words.push_back(word);
        }
      }
    }
  }
  return words;
}

// Table write with read-back, counting a value that did not stay
long write_entry(Bench& bench, int entry, uint16_t value, const std::string& round) {
  Env& env = bench.env();
  bench.write(reg::table(da::kTableLsc, entry), value);
  env.step(static_cast<uint64_t>(bench.random().range(0, 6)));
  uint32_t got = bench.read(reg::table(da::kTableLsc, entry)) & DA_ISP_TBL_LSC_ENTRY_MASK;
  env.step(static_cast<uint64_t>(bench.random().range(0, 6)));
  if (got == value) return 0;
  env.note(round + ": LSC entry " + std::to_string(entry) + " reads " + std::to_string(got) + " after a write of " +
           std::to_string(value));
  return 1;
}

// A value at least 16 codes away from each of the others
uint16_t other_value(Random& random, const std::vector<int>& others) {
  for (;;) {
    int value = random.range(0x200, 0x7ff);
    bool apart = true;
    for (int other : others) apart = apart && std::abs(value - other) >= 16;
    if (apart) return static_cast<uint16_t>(value);
  }
}

// TABLE WRITE AGAINST THE SCRUBBER
// Software writes the shadow bank word by word in the scrubber's order. Each
// word takes a flip in one codeword at its first read, and the entry of the
// other codeword is written three times with a read-back after each write
// before the flipped entry is written. While the writes of a word run, the
// word holds a corrected codeword, and the writes move on more slowly than
// the sweep, so every time the sweep catches up with them it reads a word
// that a register write is about to change. A write-back that lands after
// such a write restores the older entry, which the read-back, the read of
// the whole bank before the commit and the frame against the model show.
void table_scrub_write_race(Bench& bench) {
  Env& env = bench.env();
  Random& random = bench.random();
  cases::Geometry geometry{64, 32, 0, 4, random.range(0, 3)};
  da::Config config = cases::basic_config(geometry, 0x0000400000ull, 0x0000800000ull);
  config.word[cases::kLsc] = 2u | (1u << 8) | 0x80000000u;  // 4 x 2 pixel cells, so the frame reaches every node
  Traffic traffic = quiet_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.enable(true);

  std::vector<LscMacro> macros = lsc_macros();
  bench.check(!macros.empty(), "no LSC table macro registered");
  dv_ram_clear();

  std::vector<uint16_t> banks[2] = {std::vector<uint16_t>(kEntries, 0x400), std::vector<uint16_t>(kEntries, 0x400)};
  int active = 0;
  uint32_t corrected_before = bench.counter(reg::kCounterTableCorrected);
  long stale_entries = 0, unarmed = 0;
  for (int round = 0; round < kRounds; round++) {
    std::string name = "round" + std::to_string(round);
    int shadow = active ^ 1;
    std::vector<uint16_t>& table = banks[shadow];

    // Random phase against the sweep
    env.step(static_cast<uint64_t>(random.range(0, 12000)));
    uint64_t start = env.cycle();
    uint32_t round_corrected = bench.counter(reg::kCounterTableCorrected);
    long stale = 0;
    for (const LscWord& word : bank_words(shadow)) {
      int flipped = static_cast<int>(random.below(2));
      int written = word.entry[flipped ^ 1];
      int last = word.entry[flipped];
      unarmed += !arm_flip(macros, word.ram, word.address, 2 * random.range(0, kWordDataBits / 2 - 1) + flipped);

      uint16_t value = other_value(random, {table[written]});
      uint16_t first = other_value(random, {table[written], value});
      uint16_t second = other_value(random, {first, value});
      stale += write_entry(bench, written, first, name);
      stale += write_entry(bench, written, second, name);
      stale += write_entry(bench, written, value, name);
      table[written] = value;
      table[last] = other_value(random, {table[last]});
      stale += write_entry(bench, last, table[last], name);
    }
    bench.report(name + "_write_cycles", static_cast<double>(env.cycle() - start));
    bench.report(name + "_words_corrected",
                 static_cast<double>(bench.counter(reg::kCounterTableCorrected) - round_corrected));

    // The whole bank before the commit
    for (int entry = 0; entry < kEntries; entry++) {
      uint32_t got = bench.read(reg::table(da::kTableLsc, entry)) & DA_ISP_TBL_LSC_ENTRY_MASK;
      if (got == table[entry]) continue;
      if (stale++ < 8) {
        env.note(name + ": LSC entry " + std::to_string(entry) + " reads " + std::to_string(got) + ", written " +
                 std::to_string(table[entry]));
      }
    }
    bench.report(name + "_stale_entries", static_cast<double>(stale));
    stale_entries += stale;

    bench.commit();
    active = shadow;
    da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, random);
    bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    bench.wait_idle(20000);
  }

  uint32_t corrected = bench.counter(reg::kCounterTableCorrected) - corrected_before;
  uint32_t errors = bench.read(reg::kErrStatus);
  bench.report("table_words_corrected", static_cast<double>(corrected));
  bench.report("table_flips", static_cast<double>(dv_ram_flipped_bits()));
  bench.check(unarmed == 0, std::to_string(unarmed) + " LSC flips found no macro");
  bench.check(stale_entries == 0, std::to_string(stale_entries) + " LSC entries lost their write to a scrub write-back");
  bench.check(corrected > 0, "the scrubber corrected no LSC word");
  bench.check((errors & ~(1u << da::kCauseTableCorrected)) == 0,
              "ERR_STATUS " + std::to_string(errors) + " holds a cause other than TABLE_CORRECTED");
}

Registrar table_scrub_tests([] { add_test("table_scrub_write_race", table_scrub_write_race); });

}  // namespace

}  // namespace tb

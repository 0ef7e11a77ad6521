#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "dv_ram_dpi.h"
#include "tb_bench.h"
#include "tb_regs.h"

namespace tb {

// Beats into the spatial denoiser (0) and the demosaic (1), hdr_t bits in
// raster order from the last frame start
std::vector<uint32_t> stage_samples[2];

namespace {

constexpr int kWidth = 64;
constexpr int kHeight = 16;
constexpr int kWordPixels = 4;     // protected words per RAM word
constexpr int kProtectedBits = 24;
constexpr int kMacroBits = 32;
constexpr int kMacroWords = 256;

struct Store {
  const char* name;
  const char* unit;  // instance under da_top
  int rows;
  int first_counter;  // corrected, then concealed and invalid
};

const Store kSdn{"sdn", "u_sdn", 4, reg::kCounterSdnCorrected};
const Store kDms{"dms", "u_demosaic", 4, reg::kCounterDmsCorrected};
const Store kTnr{"tnr", "u_tnr", 2, reg::kCounterTnrCorrected};

// One bit of the protected word of pixel (row, col), landing after `reads`
// RAM reads of its word
struct Placement {
  int row;
  int col;
  int bit;
  int reads;
};

struct Counts {
  uint32_t corrected = 0;
  uint32_t concealed = 0;
  uint32_t invalid = 0;
};

int head_bit(Random& random) { return 2 * random.range(0, 10); }
int mantissa_bit(Random& random) { return 2 * random.range(0, 10) + 1; }

std::vector<da::WordFlip>& store_flips(const Store& store, da::Injection& injection) {
  if (store.rows == 2) return injection.tnr_store;
  return std::string(store.unit) == "u_sdn" ? injection.sdn_store : injection.dms_store;
}

// Row r of the first frame after reset is row r / ROWS of RAM r mod ROWS, so
// its data is the (r / ROWS + 1)-th write of each of its words.
void arm(Bench& bench, const Store& store, const Placement& placement) {
  int word = placement.col / kWordPixels;
  int bit = kProtectedBits * (placement.col % kWordPixels) + placement.bit;
  char path[200];
  std::snprintf(path, sizeof path, "%s.u_window.u_line_store.gen_ram[%d].u_ram.gen_macros.gen_row[%d].gen_column[%d].",
                store.unit, placement.row % store.rows, word / kMacroWords, bit / kMacroBits);
  int armed = dv_ram_inject_after_reads(path, word % kMacroWords, bit % kMacroBits,
                                        placement.row / store.rows + 1, placement.reads);
  bench.check(armed == 1, std::string("no single macro matches ") + path);
}

std::string sample_text(const da::Sample& sample) {
  return "class " + std::to_string(sample.cls) + " e " + std::to_string(sample.exponent) + " m " +
         std::to_string(sample.mantissa);
}

// Samples that leave the unit behind the store, against the model
long stage_mismatches(Bench& bench, int stage, const std::vector<da::Sample>& expected, const std::string& what) {
  const std::vector<uint32_t>& got = stage_samples[stage];
  long wrong = 0;
  for (size_t index = 0; index < expected.size(); index++) {
    if (index < got.size() && da::Sample::from_bits(got[index]) == expected[index]) continue;
    if (wrong++ == 0) {
      std::string seen = index < got.size() ? sample_text(da::Sample::from_bits(got[index])) : "missing";
      bench.report(what + "_first_difference", "row " + std::to_string(index / kWidth) + " col " +
                                                   std::to_string(index % kWidth) + ": " + seen + ", model " +
                                                   sample_text(expected[index]));
    }
  }
  bench.report(what + "_differing_samples", static_cast<double>(wrong));
  return wrong;
}

// A flip of the seen RAM, landing at the read of seen word `word` by row
// `row`. The word is written once by every row before it.
struct SeenFlip {
  int row;
  int word;
  std::vector<int> bits;
};

// Word bit of a seen bit of pixel (row, col): codeword a holds the even
// beat and b the odd one, interleaved. Data bit 4r + 2l is the corrected bit
// and 4r + 2l + 1 the lost bit of lane l, and data bit i sits at the i-th
// position of its codeword that is not a power of two.
enum SeenKind { kSeenCorrected = 0, kSeenLost = 1 };

int seen_bit(const Store& store, int row, int col, SeenKind kind) {
  int data = 4 * (row % store.rows) + 2 * (col % 2) + kind;
  int position = 0;
  for (int count = -1; count < data;) {
    position++;
    if ((position & (position - 1)) != 0) count++;
  }
  return 2 * position + (col / 2) % 2;
}

// The seen word is narrower than a row RAM word, so the macro width is
// taken from the model of its first tile.
void arm_seen(Bench& bench, const Store& store, const SeenFlip& flip) {
  char first[200];
  std::snprintf(first, sizeof first, "%s.u_window.u_line_store.u_seen.u_ram.gen_macros.gen_row[0].gen_column[0].",
                store.unit);
  int handle = dv_ram_find(first);
  bench.check(handle >= 0, std::string("no macro matches ") + first);
  if (handle < 0) return;
  int width = dv_ram_width(handle);
  int depth = dv_ram_depth(handle);
  for (int bit : flip.bits) {
    char path[200];
    std::snprintf(path, sizeof path, "%s.u_window.u_line_store.u_seen.u_ram.gen_macros.gen_row[%d].gen_column[%d].",
                  store.unit, flip.word / depth, bit / width);
    int armed = dv_ram_inject_after_reads(path, flip.word % depth, bit % width, flip.row, 0);
    bench.check(armed == 1, std::string("no single macro matches ") + path);
  }
}

// Flips of one store and the counts they must give
struct StorePlan {
  const Store* store;
  std::vector<Placement> plan;
  Counts expected;
};

void arm_plan(Bench& bench, const StorePlan& part, da::Injection& injection) {
  for (const Placement& placement : part.plan) {
    arm(bench, *part.store, placement);
    da::WordFlip flip;
    flip.row = placement.row;
    flip.col = placement.col;
    flip.mask = uint64_t{1} << placement.bit;
    flip.reads = placement.reads;
    store_flips(*part.store, injection).push_back(flip);
  }
}

// recount holds the counts that an uncorrectable seen word adds to the
// first store, which the model does not know. The registers are then
// checked here alone. shape may change the frame before it is sent.
void run_stores(Bench& bench, const std::vector<StorePlan>& parts, const std::vector<SeenFlip>& seen = {},
                const Counts& recount = {}, const std::function<void(da::RawFrame&)>& shape = {}) {
  cases::Geometry geometry{kWidth, kHeight, 0, 0, bench.random().range(0, 3)};
  da::Config config = cases::basic_config(geometry, 0xa0000, 0xc0000);
  config.word[cases::kSdnCtrl] = 1;
  bench.power_up();
  bench.apply_traffic(busy_traffic());
  bench.load_config(config);
  // Strengths between the extremes, so that the centre and both taps of a
  // direction reach the output and a concealed W shows in it
  std::vector<uint16_t> strengths(16);
  for (uint16_t& strength : strengths) strength = static_cast<uint16_t>(bench.random().range(16, 96));
  bench.load_table(da::kTableSdn, strengths);
  bench.commit();
  bench.enable(true);

  // Armed by the writes of their words, so no wait for a row is needed
  dv_ram_clear();
  da::Injection injection;
  for (const StorePlan& part : parts) arm_plan(bench, part, injection);
  for (const SeenFlip& flip : seen) arm_seen(bench, *parts.front().store, flip);

  da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
  if (shape) shape(frame);
  size_t capture = bench.env().merge_frames().size();
  for (std::vector<uint32_t>& samples : stage_samples) samples.clear();
  da::FrameResult model = bench.model().run_frame(frame, injection);
  bench.env().out_memory.clear();
  bench.env().stream.push_frame(frame, geometry.d1, geometry.d2, busy_traffic().gaps);
  bench.wait_counter(reg::kCounterFrameDone, 1, 400000);
  bench.wait_bus_quiet(10000);

  const char* kinds[3] = {"corrected", "concealed", "invalid"};
  uint32_t status = bench.read(reg::kErrStatus);
  bench.report("err_status", status);
  size_t flips = 0;
  for (const StorePlan& part : parts) flips += part.plan.size();
  bench.report("flips", static_cast<double>(flips));
  bench.report("flipped_bits", static_cast<double>(dv_ram_flipped_bits()));
  FrameCompare memory = bench.compare_memory(model, false);
  bench.report("differing_bytes", static_cast<double>(memory.wrong_bytes));
  long tnr_wrong = stage_mismatches(bench, 0, model.tnr, "tnr_output");
  long sdn_wrong = stage_mismatches(bench, 1, model.sdn, "sdn_output");

  bench.check(dv_ram_placed_waiting() == 0 && dv_ram_placed_dropped() == 0,
              std::to_string(dv_ram_placed_waiting()) + " flips never landed and " +
                  std::to_string(dv_ram_placed_dropped()) + " were overwritten first");
  bool corrected = false, lost = false;
  for (const Store* store : {&kSdn, &kDms, &kTnr}) {
    Counts wanted_counts;
    Counts unknown_counts;
    for (const StorePlan& part : parts) {
      if (part.store != store) continue;
      wanted_counts = part.expected;
      if (&part == &parts.front()) unknown_counts = recount;
    }
    const uint32_t wanted[3] = {wanted_counts.corrected, wanted_counts.concealed, wanted_counts.invalid};
    const uint32_t unknown[3] = {unknown_counts.corrected, unknown_counts.concealed, unknown_counts.invalid};
    corrected |= wanted[0] > 0;
    lost |= wanted[1] + wanted[2] > 0;
    for (int kind = 0; kind < 3; kind++) {
      int index = store->first_counter + kind;
      uint32_t got = bench.counter(index);
      uint32_t predicted = model.events.count[index] + unknown[kind];
      bench.report(reg::counter_name(index), got);
      bench.report(std::string(store->name) + "_" + kinds[kind] + "_expected", wanted[kind]);
      bench.check(got == wanted[kind], std::string(reg::counter_name(index)) + " is " + std::to_string(got) +
                                           ", not " + std::to_string(wanted[kind]));
      bench.check(predicted == wanted[kind], std::string("test error: the model counts ") + std::to_string(predicted) +
                                                 " " + store->name + " " + kinds[kind] + ", the plan " +
                                                 std::to_string(wanted[kind]));
    }
  }
  bench.check(((status >> DA_ISP_CAUSE_PIXEL_CORRECTED) & 1u) == (corrected ? 1u : 0u),
              std::string("PIXEL_CORRECTED is ") + (corrected ? "clear" : "set"));
  bench.check(((status >> DA_ISP_CAUSE_PIXEL_LOST) & 1u) == (lost ? 1u : 0u),
              std::string("PIXEL_LOST is ") + (lost ? "clear" : "set"));
  bench.check((status & reg::kCauseFatalMask) == 0, "a fatal cause was raised by line-store flips");

  bench.check(tnr_wrong == 0, std::to_string(tnr_wrong) + " samples out of the temporal denoiser differ from the model");
  bench.check(sdn_wrong == 0, std::to_string(sdn_wrong) + " samples out of the spatial denoiser differ from the model");
  bench.compare_merge(model, capture);
  bench.compare_memory(model);
  bench.compare_results();
  bench.wait_idle(20000);
  if (recount.corrected + recount.concealed + recount.invalid == 0) bench.expect_state();
}

// Only this store takes flips, so the other stores count nothing
void run_store(Bench& bench, const Store& store, const std::vector<Placement>& plan, const Counts& expected,
               const std::vector<SeenFlip>& seen = {}, const Counts& recount = {}) {
  run_stores(bench, {{&store, plan, expected}}, seen, recount);
}

// Rows of a plan kept apart, so that no flip is the neighbour of another
std::vector<int> rows(Bench& bench, int count) {
  std::vector<int> picked;
  int first = bench.random().range(1, 3);
  for (int index = 0; index < count; index++) picked.push_back(first + 3 * index);
  return picked;
}

// HEAD AND MANTISSA AFTER THE FIRST READ
void late_flips(Bench& bench, const Store& store) {
  Random& random = bench.random();
  std::vector<int> row = rows(bench, 4);
  std::vector<Placement> plan = {
      {row[0], random.range(kWordPixels, kWidth - 1), head_bit(random), 1},
      {row[1], random.range(kWordPixels, kWidth - 1), mantissa_bit(random), 1},
  };
  Counts counts{1, 1, 0};
  if (store.rows == 4) {
    plan.push_back({row[2], random.range(kWordPixels, kWidth - 1), mantissa_bit(random), 2});
    plan.push_back({row[3], random.range(kWordPixels, kWidth - 1), head_bit(random), 3});
    counts = {2, 2, 0};
  }
  run_store(bench, store, plan, counts);
}

// WORD 0, FIRST READ FROM THE FLOP COPY
void word0_flips(Bench& bench, const Store& store) {
  Random& random = bench.random();
  std::vector<int> row = rows(bench, 3);
  std::vector<Placement> plan = {
      {row[0], random.range(0, kWordPixels - 1), head_bit(random), 0},
      {row[1], random.range(0, kWordPixels - 1), mantissa_bit(random), 0},
  };
  Counts counts{1, 1, 0};
  if (store.rows == 4) {
    plan.push_back({row[2], random.range(0, kWordPixels - 1), mantissa_bit(random), 1});
    counts = {1, 2, 0};
  }
  run_store(bench, store, plan, counts);
}

// CORRECTED FIRST, THEN BROKEN BETWEEN LATER READS
// Each pixel counts as corrected at its first read and again as concealed
// at the read that first finds its mantissa broken.
void counted_once(Bench& bench, const Store& store) {
  Random& random = bench.random();
  std::vector<int> row = rows(bench, 2);
  int late = random.range(1, store.rows - 1);
  int col = random.range(kWordPixels, kWidth - 1);
  std::vector<Placement> plan = {
      {row[0], col, head_bit(random), 0},
      {row[0], col, mantissa_bit(random), late},
  };
  if (store.rows == 4) {
    // Word 0: corrected from distance 2, concealed from distance 3
    int first = random.range(0, kWordPixels - 1);
    plan.push_back({row[1], first, head_bit(random), 0});
    plan.push_back({row[1], first, mantissa_bit(random), 1});
  } else {
    int other = random.range(kWordPixels, kWidth - 1);
    plan.push_back({row[1], other, head_bit(random), 0});
    plan.push_back({row[1], other, mantissa_bit(random), 1});
  }
  run_store(bench, store, plan, {2, 2, 0});
}

// ROW ENDS, ONE MIRRORED NEIGHBOUR
void row_end_flips(Bench& bench, const Store& store) {
  Random& random = bench.random();
  std::vector<int> row = rows(bench, 3);
  std::vector<Placement> plan = {
      {row[0], kWidth - 1, mantissa_bit(random), 0},
      {row[1], kWidth - 2, mantissa_bit(random), 1},
      {row[2], random.range(0, 1), mantissa_bit(random), 0},
  };
  run_store(bench, store, plan, {0, 3, 0});
}

// NEIGHBOURS BOTH BAD
void invalid_flips(Bench& bench, const Store& store) {
  Random& random = bench.random();
  std::vector<int> row = rows(bench, 3);
  int x = random.range(6, kWidth - 7);
  int y = random.range(6, kWidth - 7);
  std::vector<Placement> plan = {
      // Three in a row: the middle one invalid
      {row[0], x - 2, mantissa_bit(random), 0},
      {row[0], x, mantissa_bit(random), 0},
      {row[0], x + 2, mantissa_bit(random), 0},
      // Concealed at distance 1, invalid later, counted as concealed
      {row[1], y, mantissa_bit(random), 0},
      {row[1], y - 2, mantissa_bit(random), 1},
      {row[1], y + 2, mantissa_bit(random), 1},
      // Right end: the mirrored neighbour is bad as well
      {row[2], kWidth - 1, mantissa_bit(random), 0},
      {row[2], kWidth - 3, mantissa_bit(random), 0},
  };
  run_store(bench, store, plan, {0, 6, 2});
}

// SEEN BITS
// A pixel corrected at its first read and concealed from a later one counts
// once as each. Flips of its lost bit that land at the read that conceals it
// must be corrected and change nothing. Where two flips leave its codeword
// uncorrectable at a read after the one that counted the pixel as lost, the
// word reads as all clear and the pixel counts again as concealed. With two
// rows that read is the second, so there the pixel is lost from the first.
void seen_flips(Bench& bench, const Store& store, bool uncorrectable) {
  Random& random = bench.random();
  std::vector<int> row = rows(bench, 2);
  int late = store.rows == 4 ? 2 : uncorrectable ? 0 : 1;  // reads before the mantissa flip lands
  std::vector<Placement> plan;
  std::vector<SeenFlip> seen;
  for (int index = 0; index < 2; index++) {
    int col = 16 * index + random.range(kWordPixels, 15);
    plan.push_back({row[index], col, head_bit(random), 0});
    plan.push_back({row[index], col, mantissa_bit(random), late});
    int bit = seen_bit(store, row[index], col, kSeenLost);
    SeenFlip flip{row[index] + late + 1, col / kWordPixels, {bit}};
    if (uncorrectable) {
      flip.row++;
      flip.bits.push_back(bit % 2);  // overall parity of the same codeword
    } else if (index == 1) {
      flip.bits.push_back(bit ^ 1);  // same position of the other codeword
    }
    seen.push_back(flip);
  }
  uint32_t corrected = late > 0 ? 2 : 0;
  if (uncorrectable) {
    run_store(bench, store, plan, {corrected, 4, 0}, seen, {0, 2, 0});
  } else {
    run_store(bench, store, plan, {corrected, 2, 0}, seen);
  }
}

// CORRECTED, THEN LOST
// A pixel counted as corrected at its first read counts again at the read
// that first finds it broken. One such pixel has clean neighbours and is
// concealed. The other has neighbours broken from their first read, so
// once broken itself it has no serving neighbour and is invalid.
void corrected_then_lost(Bench& bench, const Store& store) {
  Random& random = bench.random();
  std::vector<int> row = rows(bench, 2);
  int col = random.range(kWordPixels, kWidth - 1);
  int x = random.range(6, kWidth - 7);
  std::vector<Placement> plan = {
      {row[0], col, head_bit(random), 0},
      {row[0], col, mantissa_bit(random), random.range(1, store.rows - 1)},
      {row[1], x, head_bit(random), 0},
      {row[1], x, mantissa_bit(random), 1},
      {row[1], x - 2, mantissa_bit(random), 0},
      {row[1], x + 2, mantissa_bit(random), 0},
  };
  run_store(bench, store, plan, {2, 3, 1});
}

// STORED INVALID, SATURATED AND CONCEALED NEIGHBOURS
// The temporal store makes pixel x of one row invalid and pixel c of
// another concealed, and the spatial denoiser's store then holds them with
// those classes. Pixel s of the second row is saturated in every exposure.
// Flips in the spatial store next to them show which neighbours serve:
// x - 2 is concealed from x - 4 alone, x + 2 sits between x and a broken
// x + 4 and is invalid, and s + 2 and c + 2, each beside a broken pixel,
// are concealed from s and from c.
void serving_neighbours(Bench& bench) {
  Random& random = bench.random();
  int first = random.range(2, 4);
  int second = first + 4;
  int x = random.range(8, kWidth - 10);
  int s = random.range(6, 20);
  int c = random.range(34, 50);
  StorePlan temporal{&kTnr,
                     {
                         {first, x - 2, mantissa_bit(random), 0},
                         {first, x, mantissa_bit(random), 0},
                         {first, x + 2, mantissa_bit(random), 0},
                         {second, c, mantissa_bit(random), 0},
                     },
                     {0, 3, 1}};
  StorePlan spatial{&kSdn,
                    {
                        {first, x - 2, mantissa_bit(random), 0},
                        {first, x + 2, mantissa_bit(random), 0},
                        {first, x + 4, mantissa_bit(random), 0},
                        {second, s + 2, mantissa_bit(random), 0},
                        {second, s + 4, mantissa_bit(random), 0},
                        {second, c + 2, mantissa_bit(random), 0},
                        {second, c + 4, mantissa_bit(random), 0},
                    },
                    {0, 6, 1}};
  auto saturate = [&](da::RawFrame& frame) {
    for (int exposure = 0; exposure < 3; exposure++) {
      frame.raw[exposure][static_cast<size_t>(second) * frame.width + s] = 4095;
    }
  };
  run_stores(bench, {temporal, spatial}, {}, {}, saturate);

  // Classes into the spatial denoiser, as its store then holds them
  const std::vector<uint32_t>& into = stage_samples[0];
  auto class_at = [&](int row, int col) {
    size_t index = static_cast<size_t>(row) * kWidth + col;
    return index < into.size() ? static_cast<int>(da::Sample::from_bits(into[index]).cls) : -1;
  };
  bench.report("class_x", class_at(first, x));
  bench.report("class_s", class_at(second, s));
  bench.report("class_c", class_at(second, c));
  bench.check(class_at(first, x) == da::kClassInvalid, "pixel x does not reach the spatial denoiser invalid");
  bench.check(class_at(second, s) == da::kClassSaturated, "pixel s does not reach the spatial denoiser saturated");
  bench.check(class_at(second, c) == da::kClassConcealed, "pixel c does not reach the spatial denoiser concealed");
}

// EVERY ROW OF ONE BEAT AT ONCE
// Both pixels of one beat position in each of the ROWS rows above a row are
// first seen by that row, so one beat counts ROWS events per lane.
void one_beat(Bench& bench, const Store& store) {
  Random& random = bench.random();
  int reader = random.range(store.rows + 1, kHeight - 1);
  int col = 2 * random.range(2, kWidth / 2 - 3);
  std::vector<Placement> plan;
  for (int distance = 1; distance <= store.rows; distance++) {
    plan.push_back({reader - distance, col, head_bit(random), distance - 1});
    plan.push_back({reader - distance, col + 1, mantissa_bit(random), distance - 1});
  }
  uint32_t rows = static_cast<uint32_t>(store.rows);
  run_store(bench, store, plan, {rows, rows, 0});
}

// MANY CONCEALED PIXELS
// Three mantissa flips per row, eight columns apart, each after a random
// number of reads, so that concealed values meet the filters often.
void many_concealed(Bench& bench, const Store& store) {
  Random& random = bench.random();
  std::vector<Placement> plan;
  for (int row = 1; row <= kHeight - store.rows; row++) {
    int first = random.range(0, 15);
    for (int index = 0; index < 3; index++) {
      int col = first + 8 * index * 2 + random.range(0, 1);
      int last = (col < kWordPixels ? store.rows - 2 : store.rows - 1);
      plan.push_back({row, col, mantissa_bit(random), random.range(0, last)});
    }
  }
  run_store(bench, store, plan, {0, static_cast<uint32_t>(plan.size()), 0});
}

// TEMPORAL STORE WITH HISTORY
// A still scene over three frames, so the third blends with weight above
// zero and a concealed centre enters the blend at its W. The flips go into
// the third frame, whose rows again start in RAM 0 because each frame stores
// an even number of rows.
void tnr_history(Bench& bench) {
  const Store& store = kTnr;
  Random& random = bench.random();
  cases::Geometry geometry{kWidth, kHeight, 0, 0, random.range(0, 3)};
  da::Config config = cases::basic_config(geometry, 0xa0000, 0xc0000);
  config.word[cases::kSdnCtrl] = 1;
  config.word[reg::kTnrCtrl] = 0x401;  // enable, HMAX 4
  config.word[reg::kRefBase0Lo] = 0x10000000;
  config.word[reg::kRefBase1Lo] = 0x18000000;
  config.word[reg::kRefStride] = 4 * kWidth;
  bench.power_up();
  bench.apply_traffic(busy_traffic());
  bench.load_config(config);
  std::vector<uint16_t> strengths(16);
  for (uint16_t& strength : strengths) strength = static_cast<uint16_t>(random.range(16, 96));
  bench.load_table(da::kTableSdn, strengths);
  bench.commit();
  bench.enable(true);

  da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, random);
  GapSettings gaps = busy_traffic().gaps;
  bench.run_frame(frame, 0, 0, gaps);
  bench.run_frame(frame, 0, 0, gaps);

  dv_ram_clear();
  da::Injection injection;
  std::vector<Placement> plan;
  for (int row = 1; row <= kHeight - store.rows; row++) {
    int first = random.range(0, 15);
    for (int index = 0; index < 3; index++) {
      int col = first + 16 * index + random.range(0, 1);
      plan.push_back({row, col, mantissa_bit(random), col < kWordPixels ? 0 : random.range(0, 1)});
    }
  }
  for (const Placement& placement : plan) {
    arm(bench, store, placement);
    da::WordFlip flip;
    flip.row = placement.row;
    flip.col = placement.col;
    flip.mask = uint64_t{1} << placement.bit;
    flip.reads = placement.reads;
    injection.tnr_store.push_back(flip);
  }
  for (std::vector<uint32_t>& samples : stage_samples) samples.clear();
  size_t capture = bench.env().merge_frames().size();
  da::FrameResult model = bench.run_frame(frame, 0, 0, gaps, false, injection);

  long blended = 0;
  for (uint16_t weight : model.tnr_weight) blended += weight > 0;
  uint32_t concealed = bench.counter(reg::kCounterTnrConcealed);
  bench.report("blended_pixels", static_cast<double>(blended));
  bench.report("CNT_TNR_CONCEALED", concealed);
  bench.report("concealed_expected", static_cast<double>(plan.size()));
  long tnr_wrong = stage_mismatches(bench, 0, model.tnr, "tnr_output");
  long sdn_wrong = stage_mismatches(bench, 1, model.sdn, "sdn_output");
  bench.check(model.uses_reference && blended > 0, "test error: the third frame does not blend");
  bench.check(dv_ram_placed_waiting() == 0 && dv_ram_placed_dropped() == 0, "not every placed flip landed");
  bench.check(model.events.count[da::kCntTnrConcealed] == plan.size(), "test error: the model counts otherwise");
  bench.check(concealed == plan.size(), "CNT_TNR_CONCEALED is " + std::to_string(concealed) + ", not " +
                                            std::to_string(plan.size()));
  bench.check(tnr_wrong == 0, std::to_string(tnr_wrong) + " samples out of the temporal denoiser differ from the model");
  bench.check(sdn_wrong == 0, std::to_string(sdn_wrong) + " samples out of the spatial denoiser differ from the model");
  bench.compare_merge(model, capture);
  bench.compare_reference(model);
  bench.compare_memory(model);
  bench.compare_results();
  bench.wait_idle(20000);
  bench.expect_state();
}

// Writes of the row RAMs in one frame, as the Storage section gives them
void ram_writes(Bench& bench, const Store& store) {
  cases::Geometry geometry{kWidth, kHeight, 0, 0, 0};
  da::Config config = cases::basic_config(geometry, 0xa0000, 0xc0000);
  bench.power_up();
  bench.load_config(config);
  bench.commit();
  bench.enable(true);
  dv_ram_clear();
  dv_ram_track(1);
  da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
  bench.run_frame(frame, 0, 0, {});
  for (int ram = 0; ram < store.rows; ram++) {
    char path[200];
    std::snprintf(path, sizeof path, "%s.u_window.u_line_store.gen_ram[%d].u_ram.gen_macros.gen_row[0].gen_column[0].",
                  store.unit, ram);
    int handle = dv_ram_find(path);
    int passes = dv_ram_passes(handle);
    int stored = (kHeight - ram + store.rows - 1) / store.rows;
    bench.report(std::string("ram") + std::to_string(ram) + "_passes", passes);
    bench.report(std::string("ram") + std::to_string(ram) + "_words_in_use", dv_ram_words_in_use_of(handle));
    bench.check(handle >= 0, std::string("no macro matches ") + path);
    bench.check(passes == stored, "RAM " + std::to_string(ram) + " was written in " + std::to_string(passes) +
                                      " passes, not " + std::to_string(stored));
    bench.check(dv_ram_words_in_use_of(handle) == kWidth / kWordPixels,
                "RAM " + std::to_string(ram) + " has " + std::to_string(dv_ram_words_in_use_of(handle)) +
                    " words written, not " + std::to_string(kWidth / kWordPixels));
  }
}

Registrar store_tests([] {
  add_test("store_tnr_history", [](Bench& bench) { tnr_history(bench); });
  add_test("store_serving_neighbours", serving_neighbours);
  for (const Store* store : {&kSdn, &kDms, &kTnr}) {
    std::string prefix = std::string("store_") + store->name + "_";
    add_test(prefix + "late_flips", [store](Bench& bench) { late_flips(bench, *store); });
    add_test(prefix + "word0", [store](Bench& bench) { word0_flips(bench, *store); });
    add_test(prefix + "counted_once", [store](Bench& bench) { counted_once(bench, *store); });
    add_test(prefix + "row_end", [store](Bench& bench) { row_end_flips(bench, *store); });
    add_test(prefix + "invalid", [store](Bench& bench) { invalid_flips(bench, *store); });
    add_test(prefix + "seen_corrected", [store](Bench& bench) { seen_flips(bench, *store, false); });
    add_test(prefix + "seen_uncorrectable", [store](Bench& bench) { seen_flips(bench, *store, true); });
    add_test(prefix + "corrected_then_lost", [store](Bench& bench) { corrected_then_lost(bench, *store); });
    add_test(prefix + "one_beat", [store](Bench& bench) { one_beat(bench, *store); });
    add_test(prefix + "many_concealed", [store](Bench& bench) { many_concealed(bench, *store); });
    add_test(prefix + "ram_writes", [store](Bench& bench) { ram_writes(bench, *store); });
  }
});

}  // namespace

}  // namespace tb

extern "C" void tb_stage_beat(int stage, int flags, int pixel0, int pixel1) {
  if (stage < 0 || stage > 1) return;
  std::vector<uint32_t>& samples = tb::stage_samples[stage];
  if (flags & 4) samples.clear();
  samples.push_back(static_cast<uint32_t>(pixel0));
  samples.push_back(static_cast<uint32_t>(pixel1));
}

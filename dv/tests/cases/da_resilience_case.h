#pragma once

#include <cstdint>
#include <vector>

#include "da_cases.h"
#include "da_model.h"
#include "tb_random.h"

namespace cases {

// RESILIENCE SCENE
constexpr int kPanMargin = 32;  // pixels the lower half can pan
constexpr uint64_t kResilienceRefBase0 = 0x0020000000ull;
constexpr uint64_t kResilienceRefBase1 = 0x0028000000ull;

// 256 x 64 with staggers 2 and 6 and a random CFA order
Geometry resilience_geometry(tb::Random& random);

// The HDR scene, its object 4 pixels apart between exposures with every unit on
SceneSettings resilience_scene(bool all_units);

// LSC, DPC, the spatial denoiser and the tone curve on. With every unit on
// also ghost detection, the temporal denoiser with HMAX 4, a CCM away from
// unity and local tone mapping on 32 x 32 zones from the previous frame.
da::Config resilience_config(const Geometry& geometry, const SceneSettings& scene, bool all_units);
void all_units_config(da::Config& config, int width);

std::vector<uint16_t> smooth_lsc_table();

// The noise-free scene, kPanMargin pixels wider than the frame
da::RawFrame still_scene(const Geometry& geometry, const SceneSettings& scene, tb::Random& random);

// The upper half stands still and the lower half pans by three pixels a
// frame across the wider scene. Fresh noise goes into every frame.
da::RawFrame panned_frame(const da::RawFrame& wide, int width, int index, tb::Random& random);

// DRAM reference words flipped between the write and the next read
da::Injection reference_flips(tb::Random& random, int width, int height, double single, double adjacent_double);

}  // namespace cases

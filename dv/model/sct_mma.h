#pragma once

#include <array>
#include <cstdint>

#include "sct_fp.h"

namespace sct {

constexpr int kMmaTile = 8;

// One output of the matrix multiply-accumulate: a row of A, a column of B and C, rounded once.
FpResult mma_dot(const FpFormat& format, const std::array<uint16_t, kMmaTile>& a,
                 const std::array<uint16_t, kMmaTile>& b, uint32_t c, int rm);

// The whole instruction on the tiles of a warp; word t of each array belongs to thread t.
void mma_tile(const FpFormat& format, bool upper_half, int rm, const std::array<uint32_t, 32>& a,
              const std::array<uint32_t, 32>& b, const std::array<uint32_t, 32>& c,
              std::array<uint32_t, 32>& d, uint8_t& flags);

}  // namespace sct

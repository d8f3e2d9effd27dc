// -----------------------------------------------------------------------------
// keys.h : state keys of the in-flight checker
// -----------------------------------------------------------------------------

#pragma once

namespace mvd {

constexpr int K_SREG = 0;
constexpr int K_PRED = 64;
constexpr int K_VREG = 80;
constexpr int K_VPRED = 120;
constexpr int K_ACC = 130;
constexpr int K_LOOP = 140;
constexpr int K_STICKY = 150;

// MMRF words (row x 16 + column) and templates
constexpr int K_MMRF = 0x200;
constexpr int K_TMEM = 0x400;

constexpr int K_CSR = 0x1000;
constexpr int K_DMEM = 0x10000;
constexpr int K_VMEM = 0x100000;

}  // namespace mvd

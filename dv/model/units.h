// -----------------------------------------------------------------------------
// units.h : trap causes and the list of units not built
// -----------------------------------------------------------------------------

#pragma once

#include <cstdint>

namespace mvd {

enum TrapCause : uint32_t {
  TRAP_NONE = 0,
  TRAP_ILLEGAL = 1,
  TRAP_HALF_CONFLICT = 2,
  TRAP_MMRF_DOUBLE = 3,
  TRAP_ACC_DOUBLE = 4,
  TRAP_LOOSE_VECTOR = 5,
  TRAP_BCQ_EMPTY = 6,
  TRAP_COUPLING = 7,
  TRAP_KERNEL_OVERWRITE = 8,
  TRAP_HANDLER_COUPLING = 9,
  TRAP_DMEM_ALIGN = 10,
  TRAP_DMEM_RANGE = 11,
  TRAP_VMEM_PARITY = 12
};

enum SlotClass { SLOT_CLASS_SCALAR, SLOT_CLASS_SLS, SLOT_CLASS_CTL, SLOT_CLASS_V, SLOT_CLASS_VL };

// =============================================================================
// Units not built
// =============================================================================

// The core does not contain the shuffle unit or the MMRF yet. Their
// operations decode to the trap listed here, and each entry goes when its
// unit lands.
struct NotBuilt {
  int slot_class;
  uint32_t opcode;
  uint32_t cause;
};

constexpr NotBuilt NOT_BUILT[] = {
    {SLOT_CLASS_V, 0x15, TRAP_ILLEGAL},     // vshuf
    {SLOT_CLASS_V, 0x16, TRAP_ILLEGAL},     // vtm.wr
    {SLOT_CLASS_V, 0x17, TRAP_ILLEGAL},     // mcfg
    {SLOT_CLASS_V, 0x18, TRAP_ILLEGAL},     // mrd
    {SLOT_CLASS_V, 0x19, TRAP_ILLEGAL},     // mwr
    {SLOT_CLASS_VL, 0x03, TRAP_ILLEGAL},    // vld.m
    {SLOT_CLASS_VL, 0x04, TRAP_ILLEGAL},    // vst.m
};

// MCFG and the DMA window read as 0
constexpr bool TEMPLATES_BUILT = false;

// The DMA window reads as 0 and the DMA status is not logged while the DMA
// is not built
constexpr bool DMA_BUILT = true;

}  // namespace mvd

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


// The DMA window reads as 0 and the DMA status is not logged while the DMA
// is not built
constexpr bool DMA_BUILT = true;

}  // namespace mvd

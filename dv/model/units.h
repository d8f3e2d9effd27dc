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

// The core does not contain the coupling control, trigger unit, broadcast
// queue, shuffle unit, MMRF or interrupt unit yet. Their operations decode to
// the trap listed here, and each entry goes when its unit lands. The queue is
// always empty, so every pop finds it empty in tight mode.
struct NotBuilt {
  int slot_class;
  uint32_t opcode;
  uint32_t cause;
};

constexpr NotBuilt NOT_BUILT[] = {
    {SLOT_CLASS_CTL, 0x0A, TRAP_ILLEGAL},   // start_l
    {SLOT_CLASS_CTL, 0x0B, TRAP_ILLEGAL},   // vrel
    {SLOT_CLASS_CTL, 0x0C, TRAP_ILLEGAL},   // ibpf
    {SLOT_CLASS_CTL, 0x0D, TRAP_ILLEGAL},   // trig.arm
    {SLOT_CLASS_CTL, 0x0E, TRAP_ILLEGAL},   // trig.dis
    {SLOT_CLASS_CTL, 0x0F, TRAP_ILLEGAL},   // bpop
    {SLOT_CLASS_V, 0x03, TRAP_BCQ_EMPTY},   // valu.vq
    {SLOT_CLASS_V, 0x06, TRAP_BCQ_EMPTY},   // vcmp.vq
    {SLOT_CLASS_V, 0x0C, TRAP_BCQ_EMPTY},   // vcmac.vq
    {SLOT_CLASS_V, 0x0F, TRAP_BCQ_EMPTY},   // vcmul.vq
    {SLOT_CLASS_V, 0x15, TRAP_ILLEGAL},     // vshuf
    {SLOT_CLASS_V, 0x16, TRAP_ILLEGAL},     // vtm.wr
    {SLOT_CLASS_V, 0x17, TRAP_ILLEGAL},     // mcfg
    {SLOT_CLASS_V, 0x18, TRAP_ILLEGAL},     // mrd
    {SLOT_CLASS_V, 0x19, TRAP_ILLEGAL},     // mwr
    {SLOT_CLASS_VL, 0x03, TRAP_ILLEGAL},    // vld.m
    {SLOT_CLASS_VL, 0x04, TRAP_ILLEGAL},    // vst.m
};

// bpush is accepted and its word dropped, and BCQ_COUNT, BCQ_DATA, MCFG and
// the DMA and IRQ windows read as 0
constexpr bool BCQ_BUILT = false;
constexpr bool IRQ_BUILT = false;
constexpr bool TEMPLATES_BUILT = false;

// The DMA window reads as 0 and the DMA status is not logged while the DMA
// is not built
constexpr bool DMA_BUILT = false;

}  // namespace mvd

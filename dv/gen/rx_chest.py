#!/usr/bin/env python3
# =============================================================================
# rx_chest.py : writes the triggered channel estimation program
# =============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np

import rx_common as rx
import rx_kernels as kernels

SEED = 11

# Core VMEM addresses, clear of the background DMA regions
LAYOUT = {
    "symbol":    0x00000,
    "pilots":    0x20000,
    "estimates": 0x21410,
    "weights":   0x22800,
    "combined":  0x24000,
    "gains":     0x28000,
}
SYMBOL_PAD     = 0x400
TABLE_PAD      = 0x100
ESTIMATE_ROWS  = rx.PILOTS + 2
ESTIMATE_PAD   = 0x200
KERNEL_ORIGIN  = 0x400
TRIGGER_CYCLE  = 200


def symbol_words(seed):
    y, _, _ = rx.received(seed)
    words = []
    for antenna in range(rx.ANTENNAS):
        words += rx.to_words(rx.quantize(y[antenna]))
    return words


def common_data(seed, pad=True):
    """Symbol, tables and templates. Without pad, the program places other
    defined data right after the symbol for the loads that run past it."""
    data = rx.data_lines(rx.AXI_VMEM + LAYOUT["symbol"], symbol_words(seed))
    if pad:
        data += [".space 0x%x" % SYMBOL_PAD]
    data += rx.data_lines(rx.AXI_VMEM + LAYOUT["pilots"], kernels.pilot_table())
    data += [".space 0x%x" % TABLE_PAD]
    data += [".data 0x%x" % (rx.AXI_VMEM + LAYOUT["estimates"] - 16),
             ".space 0x%x" % (16 * ESTIMATE_ROWS + ESTIMATE_PAD)]
    data += rx.data_lines(rx.AXI_VMEM + LAYOUT["weights"], kernels.weight_vector())
    data += kernels.broadcast_templates()
    return data


def estimate_check():
    return (rx.AXI_VMEM + LAYOUT["estimates"] - 16, 16 * ESTIMATE_ROWS)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()

    chest, loop, folded = kernels.chest_kernel(LAYOUT)
    code = ["; estimation pointers"] + kernels.csr_lines(kernels.chest_setup(LAYOUT))
    code += ["ibpf kb_chest",
             "vrel",
             "trig.arm q0, 0x1_0000, kb_chest"]
    code += ["; scalar side idles until the kernel has started"]
    code += kernels.spin(2 * TRIGGER_CYCLE)
    code += ["wait", "halt"]
    stim = [".stim 0 time %x 1" % (0x10000 - TRIGGER_CYCLE)]
    text = kernels.program(
        "rx_chest.py", "kb_chest started by a trigger at system time 0x10000",
        code, [(KERNEL_ORIGIN, chest)], common_data(args.seed), [estimate_check()], stim)
    with open(args.output, "w") as out:
        out.write(text)
    print("kb_chest: II %d, unroll %d, %d packets" % (loop.ii, loop.unroll, len(chest) - 2))


if __name__ == "__main__":
    sys.exit(main())

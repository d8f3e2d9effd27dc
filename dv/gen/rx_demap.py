#!/usr/bin/env python3
# =============================================================================
# rx_demap.py : writes the scalar demap program
# =============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import rx_common as rx
import rx_kernels as kernels

SEED = 13

# SLS addresses of the DMEM, clear of the background DMA regions
Z_WORDS   = 0x0000
G_WORDS   = 0x2400
BITS      = 0x3800
PAD       = 0x100

QPSK_FIRST   = 1024
QAM_FIRST    = 2048
WINDOW       = 1024


def blocks_code(z_address, g_address, out_address, qpsk_blocks, qam_blocks, name):
    """Demap of qpsk_blocks QPSK blocks from z_address, then qam_blocks 16-QAM
    blocks whose gains start at g_address."""
    code = ["; demap pointers and constants"]
    code += kernels.demap_setup(z_address, g_address, out_address)
    if qpsk_blocks:
        lines, _, _ = kernels.demap_loop(False, qpsk_blocks, name + "_qpsk")
        code += ["; QPSK blocks"] + lines
    if qam_blocks:
        # Pointers are set again, because the pipelined loop runs ahead
        z_next = z_address + 4 + 64 * qpsk_blocks
        out_next = out_address + 15 * qpsk_blocks
        code += ["; 16-QAM blocks",
                 "movi %s, 0x%x || movi %s, 0x%x" % (kernels.Z_POINTER, z_next,
                                                   kernels.OUT_POINTER, out_next)]
        lines, _, _ = kernels.demap_loop(True, qam_blocks, name + "_qam")
        code += lines
    return code


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()

    z, g, _ = rx.combined_words(args.seed, QPSK_FIRST, 2 * WINDOW)
    code = blocks_code(Z_WORDS, G_WORDS, BITS, WINDOW // 16, WINDOW // 16, "demap")
    code += ["halt"]
    data = rx.data_lines(rx.AXI_DMEM + Z_WORDS, z) + [".space 0x%x" % PAD]
    data += rx.data_lines(rx.AXI_DMEM + G_WORDS, g[WINDOW:]) + [".space 0x%x" % PAD]
    checks = [(rx.AXI_DMEM + BITS, 2 * WINDOW * 15 // 16)]
    text = kernels.program("rx_demap.py", "scalar demap of 960 QPSK and 960 16-QAM REs",
                           code, [], data, checks)
    with open(args.output, "w") as out:
        out.write(text)


if __name__ == "__main__":
    sys.exit(main())

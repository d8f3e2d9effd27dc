#!/usr/bin/env python3
# =============================================================================
# rx_req_lines.py : writes the program of the requirements' example lines
# =============================================================================

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import rx_common as rx
import rx_kernels as kernels
from rx_chest import LAYOUT, common_data, estimate_check

SEED          = 21
SOURCE        = 0x12000
ROWS          = 0x13000
OUTPUT        = 0x2C000
CHEST_ORIGIN  = 0x400
TRIGGER_CYCLE = 150
PRODUCT_SHIFT = 16


def random_words(rng, count):
    return [rng.getrandbits(32) for _ in range(count)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    chest, _, _ = kernels.chest_kernel(LAYOUT)
    code = ["; kb_chest at system time 0x10000"]
    code += kernels.csr_lines(kernels.chest_setup(LAYOUT))
    code += ["ibpf kb_chest", "vrel", "trig.arm q0, 0x1_0000, kb_chest"]
    code += kernels.spin(2 * TRIGGER_CYCLE)
    code += ["wait"]

    code += ["; tight-mode lines, the rows loaded at 16x16 after kb_chest's 8x8", "mcfg 16x16"]
    code += kernels.csr_lines([("VA_ADDR0", SOURCE), ("VA_ADDR1", OUTPUT), ("VA_ADDR2", ROWS),
                               ("VA_MODE0", 0), ("VA_MODE1", 0), ("VA_MODE2", 0)])
    code += ["vld.w v4, [va0+13]"]
    code += ["vld.m m0.r%d, [va2]+" % row for row in range(16)]
    code += ["vshuf.h v6, v4, tm5", "nop", "nop", "nop", "nop", "nop",
             "mcfg 4x4", "vcmac.zero acc0, v6, v4", "vcmac acc0, v4, v6",
             "nop", "nop", "nop",
             "mcol.rd v8, m2.c1", "vacc.rd v9, acc0, %d" % PRODUCT_SHIFT,
             "nop", "nop", "nop",
             "vst.w [va1+0], v4", "vst.w [va1+64], v6", "vst.w [va1+128], v8",
             "vst.w [va1+192], v9", "wait", "halt"]

    data = common_data(rx.PILOT_SEED + 5)
    data += rx.data_lines(rx.AXI_VMEM + SOURCE, random_words(rng, 32))
    data += rx.data_lines(rx.AXI_VMEM + ROWS, random_words(rng, 256))
    data += [".template 5, h, " + ", ".join(str(rng.randrange(32)) for _ in range(32))]
    stim = [".stim 0 time %x 1" % (0x10000 - TRIGGER_CYCLE)]
    checks = [estimate_check(), (rx.AXI_VMEM + OUTPUT, 256)]
    text = kernels.program("rx_req_lines.py", "the requirements' example lines, as written",
                           code, [(CHEST_ORIGIN, chest)], data, checks, stim)
    with open(args.output, "w") as out:
        out.write(text)


if __name__ == "__main__":
    sys.exit(main())

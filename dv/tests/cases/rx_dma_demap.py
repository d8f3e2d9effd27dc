#!/usr/bin/env python3
# =============================================================================
# rx_dma_demap.py : NumPy check of the demap of DMA-moved REs
# =============================================================================

import argparse
import sys

import rx_checks as checks
from rx_checks import rx

SYMBOL    = rx.AXI_VMEM + 0x00000
ESTIMATES = rx.AXI_VMEM + 0x21410
COMBINED  = rx.AXI_VMEM + 0x24000
GAINS     = rx.AXI_VMEM + 0x28000
STATUS    = rx.AXI_DMEM + 0x100
Z_DMEM    = rx.AXI_DMEM + 0x8000
G_DMEM    = rx.AXI_DMEM + 0xA400
BITS      = rx.AXI_DMEM + 0xB800
FIRST     = 1024
COUNT     = 2048
QAM       = 2048
DONE      = 0x2


def main():
    parser = argparse.ArgumentParser(description="check the demap of DMA-moved REs")
    parser.add_argument("--load", required=True)
    parser.add_argument("--image", required=True)
    args = parser.parse_args()
    try:
        load = rx.read_image(args.load)
        image = rx.read_image(args.image)
        y = checks.symbol(load, SYMBOL)
        failures = checks.check_estimates(y, image, ESTIMATES, "rx_dma_demap")
        failures += checks.check_combined(y, image, COMBINED, GAINS, "rx_dma_demap")
        status = rx.image_words(image, STATUS, 2)
        print("rx_dma_demap: channel STATUS read after the poll: 0x%x 0x%x" % tuple(status))
        if status != [DONE, DONE]:
            print("FAIL: a channel did not end with DONE alone")
            failures += 1

        # The demap input is the DMEM copy, which must equal the VMEM words
        z = rx.image_words(image, Z_DMEM, COUNT)
        g = [0] * (QAM - FIRST) + rx.image_words(image, G_DMEM, FIRST + COUNT - QAM)
        if z != rx.image_words(image, COMBINED + 4 * FIRST, COUNT) or \
                g[QAM - FIRST:] != rx.image_words(image, GAINS + 4 * QAM, FIRST + COUNT - QAM):
            print("FAIL: the DMEM copy differs from the VMEM words")
            failures += 1
        carriers = rx.data_carriers(FIRST, COUNT)
        positions = [k - FIRST for k in carriers]
        _, _, sent = rx.received(14)
        failures += checks.check_demap([z[p] for p in positions], [g[p] for p in positions],
                                       carriers, rx.image_bytes(image, BITS, len(carriers)),
                                       "rx_dma_demap", [sent[k] for k in carriers])
        failures += checks.check_no_trap(args.image, "rx_dma_demap")
    except (OSError, KeyError, ValueError) as problem:
        print("FAIL: %s" % problem)
        return 1
    print("rx_dma_demap: %s" % ("PASS" if failures == 0 else "FAIL"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

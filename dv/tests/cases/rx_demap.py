#!/usr/bin/env python3
# =============================================================================
# rx_demap.py : NumPy check of the scalar demap
# =============================================================================

import argparse
import sys

import rx_checks as checks
from rx_checks import rx

SEED       = 13
Z_WORDS    = rx.AXI_DMEM + 0x0000
G_WORDS    = rx.AXI_DMEM + 0x2400
BITS       = rx.AXI_DMEM + 0x3800
FIRST      = 1024
WINDOW     = 2048
QAM_OFFSET = 1024


def main():
    parser = argparse.ArgumentParser(description="check the scalar demap against NumPy")
    parser.add_argument("--load", required=True)
    parser.add_argument("--image", required=True)
    args = parser.parse_args()
    try:
        load = rx.read_image(args.load)
        image = rx.read_image(args.image)
        z = rx.image_words(load, Z_WORDS, WINDOW)
        g = [0] * QAM_OFFSET + rx.image_words(load, G_WORDS, WINDOW - QAM_OFFSET)
        carriers = rx.data_carriers(FIRST, WINDOW)
        positions = [k - FIRST for k in carriers]
        out = rx.image_bytes(image, BITS, len(carriers))
        _, _, sent = rx.combined_words(SEED, FIRST, WINDOW)
        failures = checks.check_demap([z[p] for p in positions], [g[p] for p in positions],
                                      carriers, out, "rx_demap", [sent[p] for p in positions])
        failures += checks.check_no_trap(args.image, "rx_demap")
    except (OSError, KeyError, ValueError) as problem:
        print("FAIL: %s" % problem)
        return 1
    print("rx_demap: %s" % ("PASS" if failures == 0 else "FAIL"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# rx_chest.py : NumPy check of the triggered channel estimation
# =============================================================================

import argparse
import sys

import rx_checks as checks
from rx_checks import rx

SYMBOL    = rx.AXI_VMEM + 0x00000
ESTIMATES = rx.AXI_VMEM + 0x21410


def main():
    parser = argparse.ArgumentParser(description="check kb_chest against NumPy")
    parser.add_argument("--load", required=True)
    parser.add_argument("--image", required=True)
    args = parser.parse_args()
    try:
        y = checks.symbol(rx.read_image(args.load), SYMBOL)
        failures = checks.check_estimates(y, rx.read_image(args.image), ESTIMATES, "rx_chest")
        failures += checks.check_no_trap(args.image, "rx_chest")
    except (OSError, KeyError, ValueError) as problem:
        print("FAIL: %s" % problem)
        return 1
    print("rx_chest: %s" % ("PASS" if failures == 0 else "FAIL"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

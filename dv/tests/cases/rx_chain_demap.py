#!/usr/bin/env python3
# =============================================================================
# rx_chain_demap.py : NumPy check of the single demap run of the chain
# =============================================================================

import argparse
import sys

import rx_checks as checks


def main(half=0):
    parser = argparse.ArgumentParser(description="check a single run of the chained demap")
    parser.add_argument("--load", required=True)
    parser.add_argument("--image", required=True)
    args = parser.parse_args()
    try:
        failures = checks.check_chain_run("demap", args.load, args.image, half)
    except (OSError, KeyError, ValueError, IndexError) as problem:
        print("FAIL: %s" % problem)
        return 1
    name = checks.generator("rx_chain").run_name("demap", half)
    print("%s: %s" % (name, "PASS" if failures == 0 else "FAIL"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

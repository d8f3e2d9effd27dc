#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# store_buffer_bound.py
# Exhaustive peak occupancy of one DMEM store buffer
# -----------------------------------------------------------------------------

"""Every sequence of SLS operations on one half, up to a given length, is run
through the slot rules of the delayed-store buffer, and the peak occupancy is
compared with SB_DEPTH of mvd_dmem.sv."""

import argparse
import itertools
import re
import sys

COMMIT_AGE = 4
ACCESS_AGE = 2


def peak_occupancy(sequence):
    """'S' is a store to the half, 'L' a load from it, '-' anything else."""
    count = 0
    peak = 0
    for cycle in range(len(sequence) + COMMIT_AGE + 2):
        access = cycle - ACCESS_AGE
        load_slot = 0 <= access < len(sequence) and sequence[access] == "L"
        drain = not load_slot and count > 0
        commit = cycle - COMMIT_AGE
        push = 0 <= commit < len(sequence) and sequence[commit] == "S"
        count += int(push) - int(drain)
        peak = max(peak, count)
    return peak


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl/su/mvd_dmem.sv")
    parser.add_argument("--length", type=int, default=12)
    args = parser.parse_args()

    with open(args.rtl, encoding="ascii") as source:
        match = re.search(r"parameter\s+int\s+SB_DEPTH\s*=\s*(\d+)", source.read())
    if match is None:
        print(f"TEST FAILED: no SB_DEPTH in {args.rtl}")
        return 1
    depth = int(match.group(1))

    worst = ""
    peak = 0
    for length in range(1, args.length + 1):
        for sequence in itertools.product("SL-", repeat=length):
            occupancy = peak_occupancy(sequence)
            if occupancy > peak:
                peak = occupancy
                worst = "".join(sequence)

    print(f"peak {peak} for {worst}, SB_DEPTH {depth}, sequences up to {args.length}")
    if peak > depth:
        print("TEST FAILED: the store buffer can overflow")
        return 1
    print("TEST PASSED: store buffer bound")
    return 0


if __name__ == "__main__":
    sys.exit(main())

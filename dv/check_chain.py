#!/usr/bin/env python3
# =============================================================================
# check_chain.py : cycles of the chained demap beside the FFT kernel
# =============================================================================

import argparse
import importlib.util
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
ASSEMBLER = os.path.join(ROOT, "dv", "asm", "mvdasm.py")

RATIO_TARGET = 1.05
SIZE_FLOOR   = 0.5


class CheckError(Exception):
    pass


def assembler():
    spec = importlib.util.spec_from_file_location("mvdasm", ASSEMBLER)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def region_cycles(source, log):
    """Cycles from the issue of the packet labelled region to the issue of
    the packet labelled region_end, both SU packets."""
    with open(source) as handle:
        program = assembler().assemble(handle.read().splitlines())
    symbols = program.ctx.symbols
    if "region" not in symbols or "region_end" not in symbols:
        raise CheckError("%s has no region and region_end labels" % source)
    start = end = None
    with open(log) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                cycle, kind = int(fields[0]), fields[1].upper()
                if kind == "T":
                    raise CheckError("%s:%d: trap in a measured run" % (log, number))
                if kind != "I" or fields[2] != "0":
                    continue
                pc = int(fields[3], 16)
            except (IndexError, ValueError):
                raise CheckError("%s:%d: unparsed line" % (log, number))
            if pc == symbols["region"] and start is None:
                start = cycle
            if pc == symbols["region_end"] and start is not None and end is None:
                end = cycle
    if start is None or end is None:
        raise CheckError("%s: region not found" % log)
    return end - start


def measure(runs):
    cycles = {name: region_cycles(source, log) for name, (source, log) in runs.items()}
    longer = max(cycles["fft"], cycles["demap"])
    shorter = min(cycles["fft"], cycles["demap"])
    ratio = cycles["chain"] / longer
    print("chain: FFT kernel alone          %6d cycles" % cycles["fft"])
    print("chain: scalar demap alone        %6d cycles" % cycles["demap"])
    print("chain: demap beside the FFT      %6d cycles" % cycles["chain"])
    print("chain: ratio to the longer alone %6.3f (target at most %.2f)" % (ratio, RATIO_TARGET))
    print("chain: shorter over longer alone %6.3f (at least %.1f)" % (shorter / longer, SIZE_FLOOR))
    failures = 0
    if ratio > RATIO_TARGET:
        print("FAIL: the chained pair is more than 5% above the longer kernel alone")
        failures += 1
    if shorter < SIZE_FLOOR * longer:
        print("FAIL: one kernel alone takes less than half of the other")
        failures += 1
    return failures


def main():
    parser = argparse.ArgumentParser(description="measure the chained demap")
    for name in ("fft", "demap", "chain"):
        parser.add_argument("--" + name, required=True, metavar="SOURCE:LOG")
    args = parser.parse_args()
    runs = {}
    for name in ("fft", "demap", "chain"):
        source, _, log = getattr(args, name).partition(":")
        runs[name] = (source, log)
    try:
        failures = measure(runs)
    except (OSError, CheckError) as problem:
        print("FAIL: %s" % problem)
        return 1
    print("chain: %s" % ("PASS" if failures == 0 else "FAIL"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# fft4096.py : NumPy check of the 4096-point FFT benchmark
# =============================================================================

import argparse
import os
import sys

import numpy as np

POINTS = 4096
INPUT = 0x40000
OUTPUT = 0x44000
BEXP_WORD = 0x10000
SQNR_TARGET_DB = 60.0
CYCLE_TARGET = 2500


# =============================================================================
# Files
# =============================================================================

def read_words(path):
    memory = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 2:
                raise ValueError("%s: unparsed line '%s'" % (path, line.strip()))
            address, word = int(fields[0], 16), int(fields[1], 16)
            for byte in range(8):
                memory[address + byte] = (word >> (8 * byte)) & 0xFF
    return memory


def samples(memory, address):
    raw = np.array([memory[address + k] for k in range(4 * POINTS)], dtype=np.uint8)
    parts = raw.view("<i2").astype(np.float64)
    return parts[0::2] + 1j * parts[1::2]


def word(memory, address):
    value = sum(memory[address + k] << (8 * k) for k in range(4))
    return value - (1 << 32) if value >> 31 else value


def fft_cycles(path):
    """Cycles from the first packet issue to the last vector store commit."""
    first_issue = None
    last_store = None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) < 2:
                continue
            cycle, kind = int(fields[0]), fields[1].upper()
            if kind == "I" and (first_issue is None or cycle < first_issue):
                first_issue = cycle
            if kind == "M" and (last_store is None or cycle > last_store):
                last_store = cycle
    if first_issue is None or last_store is None:
        raise ValueError("%s holds no packet issue or no vector store" % path)
    return last_store - first_issue + 1


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="check the FFT benchmark against NumPy")
    parser.add_argument("--load", required=True, help="load image of the program")
    parser.add_argument("--image", required=True, help="memory image read back after the run")
    parser.add_argument("--log", help="simulator commit log (default: beside the image)")
    args = parser.parse_args()
    log = args.log or os.path.splitext(args.image)[0] + ".commit"

    try:
        x = samples(read_words(args.load), INPUT)
        image = read_words(args.image)
        y = samples(image, OUTPUT)
        exponent = word(image, BEXP_WORD)
        cycles = fft_cycles(log)
    except (OSError, KeyError, ValueError) as problem:
        print("FAIL: %s" % problem)
        return 1

    reference = np.fft.fft(x)
    error = reference - y * 2.0 ** exponent
    sqnr = 10 * np.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(error) ** 2))

    failures = 0
    print("fft4096: BEXP %d" % exponent)
    print("fft4096: SQNR %.2f dB (target at least %.0f dB)" % (sqnr, SQNR_TARGET_DB))
    print("fft4096: %d cycles (target at most %d), from %s" % (cycles, CYCLE_TARGET, log))
    if not sqnr >= SQNR_TARGET_DB:
        print("FAIL: SQNR below the target")
        failures += 1
    if cycles > CYCLE_TARGET:
        print("FAIL: cycle count above the target")
        failures += 1
    print("fft4096: %s" % ("PASS" if failures == 0 else "FAIL"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

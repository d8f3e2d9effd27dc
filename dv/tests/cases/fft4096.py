#!/usr/bin/env python3
# =============================================================================
# fft4096.py : NumPy check of the kb_fft benchmark
# =============================================================================

import argparse
import os
import sys

import numpy as np

POINTS         = 4096
VECTORS        = 256
LANES          = 16
INPUT          = 0x40000
OUTPUT         = 0x40000
BEXP_WORD      = 0x10000
SQNR_TARGET_DB = 60.0
CYCLE_TARGET   = 2500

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


def bitrev8(value):
    return int("{:08b}".format(value)[::-1], 2)


def kernel_cycles(path):
    """Cycles from the start_l issue to the commit of the last store that
    writes a byte. The first kernel packet issues exactly 2 cycles after
    start_l, and the SU packet of start_l must show in that cycle."""
    first_kernel = None
    issues = set()
    last_store = None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) < 2:
                continue
            cycle, kind = int(fields[0]), fields[1].upper()
            if kind == "I" and len(fields) >= 3:
                if fields[2] == "1" and (first_kernel is None or cycle < first_kernel):
                    first_kernel = cycle
                if fields[2] == "0":
                    issues.add(cycle)
            if kind == "M" and len(fields) >= 4 and int(fields[3], 16) != 0:
                if last_store is None or cycle > last_store:
                    last_store = cycle
    if first_kernel is None or last_store is None:
        raise ValueError("%s holds no kernel packet or no vector store" % path)
    start = first_kernel - 2
    if start not in issues:
        raise ValueError("%s: no SU packet issues 2 cycles before the kernel" % path)
    return last_store - start


# =============================================================================
# Figures
# =============================================================================

def transform(image):
    """The output holds natural vector V at vector bitrev8(V), scaled by
    2^-BEXP."""
    stored = samples(image, OUTPUT)
    result = np.empty(POINTS, dtype=complex)
    for vector in range(VECTORS):
        place = bitrev8(vector)
        result[LANES * vector:LANES * (vector + 1)] = stored[LANES * place:LANES * (place + 1)]
    return result * 2.0 ** word(image, BEXP_WORD)


def figures(load_path, image_path, log_path):
    load = read_words(load_path)
    image = read_words(image_path)
    reference = np.fft.fft(samples(load, INPUT))
    error = reference - transform(image)
    sqnr = 10 * np.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(error) ** 2))
    return sqnr, kernel_cycles(log_path), word(image, BEXP_WORD)


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="check the FFT benchmark against NumPy")
    parser.add_argument("--load", help="load image of the program")
    parser.add_argument("--image", help="simulator memory image")
    parser.add_argument("--log", help="simulator commit log (default: beside the image)")
    parser.add_argument("--run", action="append", default=[],
                        help="seed:load:image of a seeded run, for a summary")
    args = parser.parse_args()

    runs = []
    if args.load or args.image:
        if not (args.load and args.image):
            parser.error("--load and --image go together")
        runs.append(("", args.load, args.image,
                     args.log or os.path.splitext(args.image)[0] + ".commit"))
    for text in args.run:
        seed, load, image = text.split(":")
        log = os.path.splitext(image)[0] + ".commit"
        runs.append(("seed %s: " % seed, load, image, log))
    if not runs:
        parser.error("nothing to check")

    failures = 0
    worst_sqnr = None
    worst_cycles = None
    for name, load, image, log in runs:
        try:
            sqnr, cycles, exponent = figures(load, image, log)
        except (OSError, KeyError, ValueError) as problem:
            print("FAIL: %s%s" % (name, problem))
            failures += 1
            continue
        print("fft4096: %s%d cycles, SQNR %.2f dB, BEXP %d" % (name, cycles, sqnr, exponent))
        if not sqnr >= SQNR_TARGET_DB:
            print("FAIL: %sSQNR below %.0f dB" % (name, SQNR_TARGET_DB))
            failures += 1
        if cycles > CYCLE_TARGET:
            print("FAIL: %smore than %d cycles" % (name, CYCLE_TARGET))
            failures += 1
        worst_sqnr = sqnr if worst_sqnr is None else min(worst_sqnr, sqnr)
        worst_cycles = cycles if worst_cycles is None else max(worst_cycles, cycles)

    if len(runs) > 1 and worst_sqnr is not None:
        print("fft4096: worst of %d runs: %d cycles, SQNR %.2f dB" % (len(runs), worst_cycles,
                                                                    worst_sqnr))
    print("fft4096: targets: at most %d cycles, SQNR at least %.0f dB"
          % (CYCLE_TARGET, SQNR_TARGET_DB))
    print("fft4096: %s" % ("PASS" if failures == 0 else "FAIL"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

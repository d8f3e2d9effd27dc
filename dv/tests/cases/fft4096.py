#!/usr/bin/env python3
# =============================================================================
# fft4096.py : NumPy check of the 4096-point FFT benchmark
# =============================================================================

import argparse
import importlib.util
import os
import subprocess
import sys
import tempfile

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
GENERATOR = os.path.join(ROOT, "dv", "gen", "fft4096.py")

POINTS         = 4096
INPUT          = 0x40000
OUTPUT         = 0x44000
BEXP_WORD      = 0x10000
SQNR_TARGET_DB = 60.0
CYCLE_TARGET   = 2500
SEEDS          = 30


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
# Figures
# =============================================================================

def sqnr_db(load, image):
    x = samples(load, INPUT)
    y = samples(image, OUTPUT)
    reference = np.fft.fft(x)
    error = reference - y * 2.0 ** word(image, BEXP_WORD)
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(error) ** 2))


def generator_module():
    spec = importlib.util.spec_from_file_location("fft4096_generator", GENERATOR)
    generator = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(generator)
    return generator


def seeded_run(generator, model, load_path, seed, work):
    """Runs the same program on the model with the input of another seed."""
    words = [generator.word_of(part) for part in generator.qpsk(seed)]

    prefix = os.path.splitext(load_path)[0]
    load = os.path.join(work, "seed%d.load" % seed)
    with open(load_path) as source, open(load, "w") as out:
        for line in source:
            address = int(line.split()[0], 16)
            offset = address - INPUT
            if 0 <= offset < 4 * POINTS:
                pair = words[offset // 4] | (words[offset // 4 + 1] << 32)
                line = "%08x %016x\n" % (address, pair)
            out.write(line)
    image = os.path.join(work, "seed%d.img" % seed)
    log = os.path.join(work, "seed%d.commit" % seed)
    subprocess.run([model, "--lanes", "16", "--load", load, "--check", prefix + ".check",
                    "--apb", prefix + ".apb", "--stim", prefix + ".stim", "--log", log,
                    "--image", image, "--max-cycles", "200000", "--background", "1"],
                   check=True, stdout=subprocess.DEVNULL)
    return read_words(load), read_words(image), log


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="check the FFT benchmark against NumPy")
    parser.add_argument("--load", required=True, help="load image of the program")
    parser.add_argument("--image", required=True, help="simulator memory image")
    parser.add_argument("--log", help="simulator commit log (default: beside the image)")
    parser.add_argument("--model", default=os.path.join(ROOT, "build", "model", "mvd_model"))
    parser.add_argument("--seeds", type=int, default=SEEDS)
    args = parser.parse_args()
    log = args.log or os.path.splitext(args.image)[0] + ".commit"

    failures = 0
    try:
        sqnr = sqnr_db(read_words(args.load), read_words(args.image))
        cycles = fft_cycles(log)
        exponent = word(read_words(args.image), BEXP_WORD)
        print("fft4096: simulator: BEXP %d, SQNR %.2f dB, %d cycles" % (exponent, sqnr, cycles))

        # Seeds 2 and up run on the model only, with the program unchanged
        figures = [sqnr]
        generator = generator_module()
        with tempfile.TemporaryDirectory() as work:
            for seed in range(2, args.seeds + 1):
                load, image, model_log = seeded_run(generator, args.model, args.load,
                                                     seed, work)
                figures.append(sqnr_db(load, image))
                if fft_cycles(model_log) != cycles:
                    print("FAIL: seed %d takes %d cycles on the model" % (
                        seed, fft_cycles(model_log)))
                    failures += 1
    except (OSError, KeyError, ValueError, subprocess.CalledProcessError) as problem:
        print("FAIL: %s" % problem)
        return 1

    print("fft4096: SQNR over %d seeds: minimum %.2f dB, mean %.2f dB, maximum %.2f dB"
          % (len(figures), min(figures), float(np.mean(figures)), max(figures)))
    print("fft4096: targets: SQNR at least %.0f dB, at most %d cycles"
          % (SQNR_TARGET_DB, CYCLE_TARGET))
    if not min(figures) >= SQNR_TARGET_DB:
        print("FAIL: SQNR below the target")
        failures += 1
    if cycles > CYCLE_TARGET:
        print("FAIL: cycle count above the target")
        failures += 1
    print("fft4096: %s" % ("PASS" if failures == 0 else "FAIL"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

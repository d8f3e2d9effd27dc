#!/usr/bin/env python3
# =============================================================================
# vec_radix4.py : NumPy check of the radix-4 butterfly group
# =============================================================================

import argparse
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
INPUT = 0x40000
OUTPUT = 0x41000
ROW = 64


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
            address, word = int(fields[0], 16), int(fields[1], 16)
            for byte in range(8):
                memory[address + byte] = (word >> (8 * byte)) & 0xFF
    return memory


def complex_row(memory, address, lanes):
    values = []
    for lane in range(lanes):
        raw = [memory[address + 4 * lane + k] for k in range(4)]
        re = np.int64(raw[0] | (raw[1] << 8))
        im = np.int64(raw[2] | (raw[3] << 8))
        values.append((re - 65536 if re >= 32768 else re, im - 65536 if im >= 32768 else im))
    array = np.array(values, dtype=np.int64)
    return array[:, 0], array[:, 1]


# =============================================================================
# References
# =============================================================================

def cbfly(a, b, w, minus_j, scale):
    """Bit-exact vcbfly from the instruction set, on int64 parts."""
    ar, ai = a
    br, bi = b
    wr, wi = w
    if minus_j:
        wr, wi = wi, -wr
    pr = wr * br - wi * bi
    pi = wr * bi + wi * br
    shift = 15 + scale

    def finish(x):
        return np.clip((x + (np.int64(1) << (shift - 1))) >> shift, -32768, 32767)

    return ((finish(ar * 32768 + pr), finish(ai * 32768 + pi)),
            (finish(ar * 32768 - pr), finish(ai * 32768 - pi)))


def group_exact(x0, x1, x2, x3, wa, wb):
    p0, p1 = cbfly(x0, x2, wa, False, 1)
    p2, p3 = cbfly(x1, x3, wa, False, 1)
    out0, out2 = cbfly(p0, p2, wb, False, 1)
    out1, out3 = cbfly(p1, p3, wb, True, 1)
    return [out0, out1, out2, out3]


def to_complex(pair):
    return pair[0].astype(np.float64) + 1j * pair[1].astype(np.float64)


def group_float(x0, x1, x2, x3, wa, wb):
    x0, x1, x2, x3 = map(to_complex, (x0, x1, x2, x3))
    wa, wb = to_complex(wa) / 32768.0, to_complex(wb) / 32768.0
    p0, p1 = (x0 + wa * x2) / 2, (x0 - wa * x2) / 2
    p2, p3 = (x1 + wa * x3) / 2, (x1 - wa * x3) / 2
    return [(p0 + wb * p2) / 2, (p1 - 1j * wb * p3) / 2, (p0 - wb * p2) / 2,
            (p1 + 1j * wb * p3) / 2]


# =============================================================================
# Main
# =============================================================================

def run_model(model, lanes, work):
    os.makedirs(work, exist_ok=True)
    prefix = os.path.join(work, "vec_radix4")
    source = os.path.join(ROOT, "dv", "tests", "cases", "vec_radix4.s")
    subprocess.run([sys.executable, os.path.join(ROOT, "dv", "asm", "mvdasm.py"), source,
                    "-o", prefix], check=True)
    subprocess.run([model, "--lanes", str(lanes), "--load", prefix + ".load", "--check",
                    prefix + ".check", "--log", prefix + ".log", "--image", prefix + ".img"],
                   check=True)
    return prefix + ".load", prefix + ".img"


def main():
    parser = argparse.ArgumentParser(description="check the radix-4 group against NumPy")
    parser.add_argument("--model", default=os.path.join(ROOT, "build", "model", "mvd_model"))
    parser.add_argument("--lanes", type=int, default=16)
    parser.add_argument("--load", help="load image of the program (default: assemble it)")
    parser.add_argument("--image", help="memory image to check (default: run the model)")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "model", "radix4"))
    args = parser.parse_args()

    try:
        if args.image:
            load, image = args.load, args.image
            if not load:
                parser.error("--image needs --load")
        else:
            load, image = run_model(args.model, args.lanes, args.work)
        inputs = read_words(load)
        outputs = read_words(image)
        rows = [complex_row(inputs, INPUT + ROW * index, args.lanes) for index in range(6)]
        seen = [complex_row(outputs, OUTPUT + ROW * index, args.lanes) for index in range(4)]
    except (OSError, KeyError, subprocess.CalledProcessError) as problem:
        print("FAIL: %s" % problem)
        return 1

    x0, x2, x1, x3, wa, wb = rows
    exact = group_exact(x0, x1, x2, x3, wa, wb)
    approximate = group_float(x0, x1, x2, x3, wa, wb)

    failures = 0
    for index in range(4):
        for part in range(2):
            mismatch = np.nonzero(exact[index][part] != seen[index][part])[0]
            if len(mismatch):
                lane = mismatch[0]
                print("FAIL X%d %s lane %d: expected %d, image %d" % (
                    index, "re" if part == 0 else "im", lane, exact[index][part][lane],
                    seen[index][part][lane]))
                failures += 1
        error = np.abs(to_complex(exact[index]) - approximate[index])
        if error.max() > 2.0:
            print("FAIL X%d differs from the floating-point group by %.2f LSB" % (index,
                                                                                  error.max()))
            failures += 1

    # Lane 0 has both twiddles at 32767/32768, so the group is a 4-point DFT over 4
    spectrum = np.fft.fft(np.stack([to_complex(x)[0] for x in (x0, x1, x2, x3)])) / 4
    for index in range(4):
        if abs(to_complex(exact[index])[0] - spectrum[index]) > 2.0:
            print("FAIL X%d lane 0 is not the 4-point DFT" % index)
            failures += 1

    print("vec_radix4: %s" % ("PASS" if failures == 0 else "FAIL (%d)" % failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

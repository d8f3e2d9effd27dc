#!/usr/bin/env python3
# =============================================================================
# rx_req_lines.py : NumPy check of the requirements' example lines
# =============================================================================

import argparse
import sys

import numpy as np

import rx_checks as checks
from mmrf_numeric import block, column_read, shuffle, words
from rx_checks import rx

SOURCE        = rx.AXI_VMEM + 0x14000
ROWS          = rx.AXI_VMEM + 0x15000
OUTPUT        = rx.AXI_VMEM + 0x2C000
TEMPLATE_5    = 0x80000 + 5 * 0x40
SYMBOL        = rx.AXI_VMEM + 0x00000
ESTIMATES     = rx.AXI_VMEM + 0x21410
PRODUCT_SHIFT = 16
FFT_DATA      = rx.AXI_VMEM + 0x10000
EXPONENT      = rx.AXI_DMEM + 0x0100
FFT_TARGET_DB = 60.0


def complex_parts(values):
    parts = values.view("<i2").astype(np.int64)
    return parts[0::2], parts[1::2]


def accumulate(first, second):
    """acc0 = v6 x v4, then plus v4 x v6, each part read with rounding,
    shift and saturation as vacc.rd specifies."""
    ar, ai = complex_parts(first)
    br, bi = complex_parts(second)
    re = 2 * (ar * br - ai * bi)
    im = 2 * (ar * bi + ai * br)
    half = 1 << (PRODUCT_SHIFT - 1)
    out = [np.clip((part + half) >> PRODUCT_SHIFT, -32768, 32767) for part in (re, im)]
    return ((out[0] & 0xFFFF) | ((out[1] & 0xFFFF) << 16)).astype(np.uint32)


def main():
    parser = argparse.ArgumentParser(description="check the requirements' lines against NumPy")
    parser.add_argument("--load", required=True)
    parser.add_argument("--image", required=True)
    args = parser.parse_args()
    failures = 0
    try:
        load = rx.read_image(args.load)
        image = rx.read_image(args.image)
        v4 = block(load, SOURCE + 13, 64)
        v6 = shuffle(v4, block(load, TEMPLATE_5, 48), "h")
        rows = words(load, ROWS, 256).reshape(16, 16)
        expected = {
            "vld.w v4, [va0+13]": v4.view("<u4"),
            "vshuf.h v6, v4, tm5": v6.view("<u4"),
            "mcol.rd v8, m2.c1": column_read(rows, 4, 2, 1),
            "vcmac acc0, v4, v6": accumulate(v6.view("<u4"), v4.view("<u4")),
        }
        for index, (line, reference) in enumerate(expected.items()):
            seen = words(image, OUTPUT + 64 * index, 16)
            same = np.array_equal(seen, reference)
            print("rx_req_lines: %-22s %s" % (line, "matches" if same else "differs"))
            failures += 0 if same else 1
        y = checks.symbol(load, SYMBOL)
        failures += checks.check_estimates(y, image, ESTIMATES, "rx_req_lines")

        # start_l kb_fft, 96 runs the FFT benchmark's kernel on its seed-1 input
        samples = rx.from_words(rx.image_words(load, FFT_DATA, rx.POINTS))
        exponent = rx.image_words(image, EXPONENT, 1)[0]
        seen = checks.fft_output(image, FFT_DATA) * 2.0 ** exponent
        sqnr = rx.sqnr_db(np.fft.fft(samples), seen)
        print("rx_req_lines: start_l kb_fft, 96       FFT SQNR %.2f dB, BEXP %d" % (sqnr, exponent))
        if not sqnr >= FFT_TARGET_DB:
            print("FAIL: FFT SQNR below %.0f dB" % FFT_TARGET_DB)
            failures += 1
        failures += checks.check_no_trap(args.image, "rx_req_lines")
    except (OSError, KeyError, ValueError) as problem:
        print("FAIL: %s" % problem)
        return 1
    print("rx_req_lines: %s" % ("PASS" if failures == 0 else "FAIL"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

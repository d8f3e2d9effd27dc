#!/usr/bin/env python3
# =============================================================================
# rx_symbol.py : NumPy check of the receive chain of one symbol
# =============================================================================

import argparse
import os
import sys

import numpy as np

import rx_checks as checks
from rx_checks import rx

ROOT = checks.ROOT
program = checks.generator("rx_symbol")

AXI_VMEM      = rx.AXI_VMEM
LAYOUT        = program.LAYOUT
SYMBOL_BUDGET = 15000
COMBINE_E2E   = 45.0


def axi(key):
    return AXI_VMEM + LAYOUT[key]


def check_chain(load, image, exponents, name):
    """FFT of every antenna, the estimates and the combiner stage by stage,
    and the combiner end to end from NumPy's FFT."""
    failures = 0
    samples = checks.symbol(load, axi("symbol"))
    spectra = []
    for antenna in range(rx.ANTENNAS):
        address = axi("symbol") + 0x4000 * antenna
        failures += checks.check_fft(samples[antenna], image, address, exponents[antenna], name)
        spectra.append(checks.fft_output(image, address))
    y = np.array(spectra)
    failures += checks.check_estimates(y, image, axi("estimates"), name)
    failures += checks.check_combined(y, image, axi("combined"), axi("gains"), name)

    # End to end: the same scale per antenna as the design's output
    y_ref = np.array([np.fft.fft(samples[a]) / 2.0 ** exponents[a] for a in range(rx.ANTENNAS)])
    z_ref, g_ref = rx.combine(y_ref, rx.interpolate(rx.ls_pilots(y_ref)))
    z = rx.from_words(rx.image_words(image, axi("combined"), rx.POINTS))
    g = rx.from_words(rx.image_words(image, axi("gains"), rx.POINTS))
    sqnr = min(rx.sqnr_db(z_ref, z), rx.sqnr_db(g_ref, g))
    print("%s: combining from NumPy's FFT, SQNR %.1f dB" % (name, sqnr))
    if not sqnr >= COMBINE_E2E:
        print("FAIL: end-to-end combining SQNR below %.0f dB" % COMBINE_E2E)
        failures += 1
    return failures


def check_moves(load, image, name):
    """Every DMA destination holds its source: the next symbol from the AXI
    side, this symbol's window in the DMEM and the demapped bytes out."""
    failures = 0
    count = program.WINDOW_COUNT
    qam = program.WINDOW_FIRST + count - program.WINDOW_QAM
    pairs = [
        ("next symbol", load, program.NEXT_AXI, axi("next"), 0x4000),
        ("z window", image, axi("combined") + 4 * program.WINDOW_FIRST,
         rx.AXI_DMEM + program.OUTGOING["z"], count),
        ("g window", image, axi("gains") + 4 * program.WINDOW_QAM,
         rx.AXI_DMEM + program.OUTGOING["g"], qam),
        ("demapped bytes", image, rx.AXI_DMEM + program.PREVIOUS["bits"], program.BITS_AXI,
         program.bits_bytes() // 4),
    ]
    for what, memory, source, target, words in pairs:
        same = rx.image_words(memory, source, words) == rx.image_words(image, target, words)
        print("%s: DMA of the %s %s" % (name, what, "matches its source" if same else "differs"))
        failures += 0 if same else 1
    return failures


def check_demap(load, image, name):
    previous = program.PREVIOUS
    first, count = program.WINDOW_FIRST, program.WINDOW_COUNT
    z = rx.image_words(load, rx.AXI_DMEM + previous["z"], count)
    g = [0] * (program.WINDOW_QAM - first) + rx.image_words(
        load, rx.AXI_DMEM + previous["g"], first + count - program.WINDOW_QAM)
    carriers = rx.data_carriers(first, count)
    positions = [k - first for k in carriers]
    _, _, sent = rx.combined_words(program.PREVIOUS_SEED, first, count)
    out = rx.image_bytes(image, rx.AXI_DMEM + previous["bits"], len(carriers))
    return checks.check_demap([z[p] for p in positions], [g[p] for p in positions], carriers,
                              out, name, [sent[p] for p in positions])


def check_timing(load_path, image_path, name):
    """The trigger's first packet, the early wait and the cycle figures."""
    failures = 0
    source = os.path.join(ROOT, "dv", "tests", "cases", "rx_symbol.s")
    symbols = checks.symbols_of(source)
    events = checks.read_commit(image_path)
    failures += checks.check_early_wait(events, symbols, 0, 0x10000, name)

    stim = os.path.splitext(load_path)[0] + ".stim"
    with open(stim) as handle:
        fields = handle.read().split()
    if fields[1:2] != ["time"] or fields[3:4] != ["1"]:
        raise ValueError("%s: expected one time event stepping by 1" % stim)
    reach = int(fields[0]) + 0x10000 - int(fields[2], 16)
    chest = checks.issues(events, 1, symbols["kb_chest"])
    print("%s: i_sys_time reaches 0x10000 in cycle %d, kb_chest starts in %s"
          % (name, reach, chest[:1]))
    if chest[:1] != [reach + 4]:
        print("FAIL: kb_chest did not start 4 cycles after the time")
        failures += 1

    start = checks.issues(events, 0, symbols["region"])[0]
    end = checks.issues(events, 0, symbols["region_end"])[0]
    spans = kernel_spans(events, symbols)
    print("%s: cycles per symbol %d (budget %d)" % (name, end - start, SYMBOL_BUDGET))
    for kernel, (first, last) in spans.items():
        print("%s: %-8s first packet %6d, last packet %6d, %5d cycles"
              % (name, kernel, first, last, last - first + 1))
    if end - start > SYMBOL_BUDGET:
        print("FAIL: the symbol takes more than the budget")
        failures += 1
    return failures


def kernel_spans(events, symbols):
    """First and last packet of each kernel, the four FFTs together."""
    fft_packets = len(program.rx_fft.fft4096.kernel_packets()[0])
    bounds = {"kb_fft": (symbols["kb_fft"], fft_packets), "kb_chest": (symbols["kb_chest"], 128),
              "kb_eq": (symbols["kb_eq"], 128)}
    order = sorted(bounds, key=lambda kernel: bounds[kernel][0])
    spans = {}
    for kernel in order:
        start = bounds[kernel][0]
        following = [bounds[k][0] for k in order if bounds[k][0] > start]
        end = min(following + [start + bounds[kernel][1]])
        cycles = [c for c, kind, f in events
                  if kind == "I" and f[0] == "1" and start <= int(f[1], 16) < end]
        spans[kernel] = (min(cycles), max(cycles))
    return spans


def main():
    parser = argparse.ArgumentParser(description="check the receive chain of one symbol")
    parser.add_argument("--load", required=True)
    parser.add_argument("--image", required=True)
    args = parser.parse_args()
    name = "rx_symbol"
    try:
        load = rx.read_image(args.load)
        image = rx.read_image(args.image)
        exponents = rx.image_words(image, rx.AXI_DMEM + program.EXPONENTS, rx.ANTENNAS)
        failures = check_chain(load, image, exponents, name)
        failures += check_demap(load, image, name)
        failures += check_moves(load, image, name)
        failures += check_timing(args.load, args.image, name)
        failures += checks.check_no_trap(args.image, name)
    except (OSError, KeyError, ValueError, IndexError) as problem:
        print("FAIL: %s" % problem)
        return 1
    print("%s: %s" % (name, "PASS" if failures == 0 else "FAIL"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

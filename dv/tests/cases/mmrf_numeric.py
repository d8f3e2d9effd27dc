#!/usr/bin/env python3
# =============================================================================
# mmrf_numeric.py : NumPy references of MMRF and shuffle programs
# =============================================================================

import argparse
import sys

import numpy as np

LANES = 16
SOURCE = 0x40000
OUTPUT = 0x60000
TEMPLATES = 0x80000


def read_bytes(path):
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


def block(memory, address, count):
    return np.array([memory[address + k] for k in range(count)], dtype=np.uint8)


def words(memory, address, count):
    return block(memory, address, 4 * count).view("<u4")


def loaded_matrix(memory):
    """The 16 x 16 words that the program loads into rows 0 to 15."""
    return words(memory, SOURCE, LANES * LANES).reshape(LANES, LANES)


def column_read(matrix_words, order, matrix, index):
    blocks = LANES // order
    block_row = matrix // blocks
    lanes = np.arange(LANES)
    rows = block_row * order + lanes % order
    columns = (lanes // order) * order + index
    return matrix_words[rows, columns]


def shuffle(source, template, grain):
    size = {"b": 1, "h": 2, "w": 4}[grain]
    count = 4 * LANES // size
    width = int(np.log2(count))
    bits = np.unpackbits(template, bitorder="little")
    weights = 1 << np.arange(width)
    fields = bits[:count * width].reshape(count, width) @ weights
    elements = source.reshape(count, size)
    return elements[fields].reshape(-1)


# =============================================================================
# Checks
# =============================================================================

def check_requirement(load, image):
    expected = column_read(loaded_matrix(load), 4, 2, 1)
    return [("mcol.rd v8, m2.c1", expected, words(image, OUTPUT, LANES))]


def check_transpose(order):
    def check(load, image):
        matrix_words = loaded_matrix(load)
        blocks = LANES // order
        results = []
        store = 0
        for block_row in range(blocks):
            for index in range(order):
                expected = column_read(matrix_words, order, block_row * blocks, index)
                seen = words(image, OUTPUT + 64 * store, LANES)
                results.append(("m%d.c%d" % (block_row * blocks, index), expected, seen))
                store += 1
        return results
    return check


def check_shuffle_requirement(load, image):
    source = block(load, SOURCE, 64)
    template = block(load, TEMPLATES + 0x40 * 5, 48)
    return [("vshuf.h v6, v4, tm5", shuffle(source, template, "h"), block(image, OUTPUT, 64))]


CHECKS = {
    "mmrf_req_4x4": check_requirement,
    "mmrf_transpose_16x16": check_transpose(16),
    "mmrf_transpose_8x8": check_transpose(8),
    "mmrf_transpose_4x4": check_transpose(4),
    "shuf_req": check_shuffle_requirement,
}


def main(test):
    parser = argparse.ArgumentParser(description="NumPy check of " + test)
    parser.add_argument("--load", required=True)
    parser.add_argument("--image", required=True)
    args = parser.parse_args()
    load = read_bytes(args.load)
    image = read_bytes(args.image)
    failures = 0
    for name, expected, seen in CHECKS[test](load, image):
        if not np.array_equal(np.asarray(expected), np.asarray(seen)):
            failures += 1
            print("%s: expected %s" % (name, np.asarray(expected)))
            print("%s: seen     %s" % (name, np.asarray(seen)))
    print("%s: %s" % (test, "PASS" if failures == 0 else "FAIL"))
    return 1 if failures else 0

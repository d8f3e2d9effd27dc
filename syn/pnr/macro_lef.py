#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# macro_lef.py
# Register file macro abstracts with a whole M4 obstruction
# -----------------------------------------------------------------------------

"""Write a copy of each fakeregfile abstract of the platform in which the M4
obstruction covers the whole macro, as it does in the fakeram7 abstracts.

The platform's fakeregfile abstracts leave a strip of 0.1 um free of the M4
obstruction along each side. The M4 power straps of the macro start 0.048 um
from the edge, so no wire fits into that strip, but the router takes it as
free and leaves thousands of spacing and short violations there. With the
obstruction over the whole macro the pins are reached from outside, as on the
fakeram7 macros. Nothing else in the file changes."""

import argparse
import pathlib
import re
import sys


def patch(text, name):
    size = re.search(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", text, re.MULTILINE)
    if size is None:
        raise ValueError(f"{name}: no SIZE")
    width, height = size.group(1), size.group(2)

    obstruction = re.search(r"^\s*OBS\b(.*?)^\s*END\b", text, re.MULTILINE | re.DOTALL)
    if obstruction is None:
        raise ValueError(f"{name}: no OBS")
    block = obstruction.group(1)
    layer = re.search(r"(LAYER\s+M4\s*;\s*)RECT\s+[\d.]+\s+[\d.]+\s+[\d.]+\s+[\d.]+\s*;", block)
    if layer is None:
        raise ValueError(f"{name}: no M4 rectangle in OBS")

    whole = f"{layer.group(1)}RECT 0 0 {width} {height} ;"
    block = block[: layer.start()] + whole + block[layer.end() :]
    return text[: obstruction.start(1)] + block + text[obstruction.end(1) :]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder of the copies")
    parser.add_argument("lef", nargs="+", help="platform abstracts")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for source in map(pathlib.Path, args.lef):
        try:
            text = patch(source.read_text(), source.name)
        except (OSError, ValueError) as error:
            print(f"macro_lef.py: {error}", file=sys.stderr)
            return 1
        (out / source.name).write_text(text)
        print(out / source.name)
    return 0


if __name__ == "__main__":
    sys.exit(main())

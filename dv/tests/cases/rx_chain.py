#!/usr/bin/env python3
# =============================================================================
# rx_chain.py : NumPy check and cycles of the chained demap
# =============================================================================

import argparse
import os
import subprocess
import sys
import tempfile

import rx_checks as checks

ROOT = checks.ROOT


def main(half=0):
    names = checks.generator("rx_chain").run_name
    parser = argparse.ArgumentParser(description="check the chained demap beside kb_fft")
    parser.add_argument("--load", required=True)
    parser.add_argument("--image", required=True)
    parser.add_argument("--model", default=os.environ.get(
        "MVD_MODEL", os.path.join(ROOT, "build", "model", "mvd_model")))
    args = parser.parse_args()
    try:
        failures = checks.check_chain_run("chain", args.load, args.image, half)

        # The single runs on the model, whose cycles the simulator matches in
        # their own tests; make rx-chain measures all three on the simulator
        log = os.path.splitext(args.image)[0] + ".commit"
        source = os.path.join(ROOT, "dv", "tests", "cases", names("chain", half) + ".s")
        with tempfile.TemporaryDirectory() as work:
            fft = checks.model_run(names("fft", half), work, args.model)
            demap = checks.model_run(names("demap", half), work, args.model)
            command = [sys.executable, os.path.join(ROOT, "dv", "check_chain.py"),
                       "--fft", "%s:%s" % fft, "--demap", "%s:%s" % demap,
                       "--chain", "%s:%s" % (source, log)]
            result = subprocess.run(command, stdout=subprocess.PIPE, text=True)
            print(result.stdout, end="")
            failures += 1 if result.returncode else 0
    except (OSError, KeyError, ValueError, IndexError, subprocess.CalledProcessError) as problem:
        print("FAIL: %s" % problem)
        return 1
    print("%s: %s" % (names("chain", half), "PASS" if failures == 0 else "FAIL"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

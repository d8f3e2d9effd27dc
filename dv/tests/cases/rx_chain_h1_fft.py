#!/usr/bin/env python3
# =============================================================================
# rx_chain_h1_fft.py : single FFT run check, data in half 1
# =============================================================================

import importlib.util
import os
import sys


def check_module():
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "rx_chain_fft.py")
    spec = importlib.util.spec_from_file_location("rx_chain_fft_check", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


if __name__ == "__main__":
    sys.exit(check_module().main(half=1))

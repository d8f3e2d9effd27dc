#!/usr/bin/env python3
# =============================================================================
# fft4096_h1.py : NumPy check of kb_fft with its data in half 1
# =============================================================================

import importlib.util
import os
import sys

# The buffer D at VMEM 0x20000, as the testbench memory sees it
DATA_AXI = 0x60000


def benchmark_check():
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "fft4096.py")
    spec = importlib.util.spec_from_file_location("fft4096_check", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


if __name__ == "__main__":
    check = benchmark_check()
    check.INPUT = DATA_AXI
    check.OUTPUT = DATA_AXI
    sys.exit(check.main())

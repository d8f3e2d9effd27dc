#!/usr/bin/env python3
# =============================================================================
# mmrf_transpose_8x8.py : NumPy check of mmrf_transpose_8x8
# =============================================================================

import sys

from mmrf_numeric import main

if __name__ == "__main__":
    sys.exit(main("mmrf_transpose_8x8"))

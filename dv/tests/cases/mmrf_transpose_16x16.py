#!/usr/bin/env python3
# =============================================================================
# mmrf_transpose_16x16.py : NumPy check of mmrf_transpose_16x16
# =============================================================================

import sys

from mmrf_numeric import main

if __name__ == "__main__":
    sys.exit(main("mmrf_transpose_16x16"))

#!/usr/bin/env python3
# =============================================================================
# rand_matrix.py : random legal MMRF programs without shuffles
# =============================================================================

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import rand_mmrf  # noqa: E402

if __name__ == "__main__":
    sys.argv.append("--no-shuffle")
    sys.exit(rand_mmrf.main())

#!/usr/bin/env python3
# =============================================================================
# rand_dbgmem.py : random debug programs whose kernels load and store
# =============================================================================

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import rand_dbg  # noqa: E402

if __name__ == "__main__":
    sys.argv.append("--kernel-memory")
    sys.exit(rand_dbg.main())

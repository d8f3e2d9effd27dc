#!/usr/bin/env python3
# =============================================================================
# mmrf_req_4x4.py : NumPy check of mmrf_req_4x4
# =============================================================================

import sys

from mmrf_numeric import main

if __name__ == "__main__":
    sys.exit(main("mmrf_req_4x4"))

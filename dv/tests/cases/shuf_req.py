#!/usr/bin/env python3
# =============================================================================
# shuf_req.py : NumPy check of shuf_req
# =============================================================================

import sys

from mmrf_numeric import main

if __name__ == "__main__":
    sys.exit(main("shuf_req"))

#!/usr/bin/env python3
# =============================================================================
# gen.py : capture test cases for a 96-sample window
# =============================================================================
"""Write the capture unit test cases for the middle build."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap"))

import gen as cap_gen  # noqa: E402

if __name__ == "__main__":
    cap_gen.write(sys.argv[1], 96)

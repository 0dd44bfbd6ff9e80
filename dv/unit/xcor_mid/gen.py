#!/usr/bin/env python3
# =============================================================================
# gen.py : tb_xcor_mid cases, 96-sample window and 8 phases
# =============================================================================

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "xcor"))

import gen  # noqa: E402

gen.main(sys.argv[1], win=96, phases=8)

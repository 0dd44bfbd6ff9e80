#!/usr/bin/env python3
# =============================================================================
# gen.py : saw_norm cases for the middle build
# =============================================================================

import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
SPEC = importlib.util.spec_from_file_location("norm_gen", os.path.join(HERE, "..", "norm", "gen.py"))
norm_gen = importlib.util.module_from_spec(SPEC)
SPEC.loader.exec_module(norm_gen)

BUILD = norm_gen.Build(win_len=96, num_phases=8, num_ctx=8, token_delay=3, seed=4, pulses=80)

if __name__ == "__main__":
    norm_gen.main(BUILD, sys.argv[1])

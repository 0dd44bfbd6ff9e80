#!/usr/bin/env python3
# =============================================================================
# gen.py : saw_norm cases for the small build
# =============================================================================

import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
SPEC = importlib.util.spec_from_file_location("norm_gen", os.path.join(HERE, "..", "norm", "gen.py"))
norm_gen = importlib.util.module_from_spec(SPEC)
SPEC.loader.exec_module(norm_gen)

BUILD = norm_gen.Build(win_len=32, num_phases=4, num_ctx=4, token_delay=2, seed=2, pulses=200)

if __name__ == "__main__":
    norm_gen.main(BUILD, sys.argv[1])

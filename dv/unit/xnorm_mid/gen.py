#!/usr/bin/env python3
# =============================================================================
# gen.py : correlator and normalizer cases for the middle build
# =============================================================================

import pathlib
import runpy
import sys

TOP = pathlib.Path(__file__).resolve().parents[3]

sys.argv = [sys.argv[0], sys.argv[1], str(TOP / "rtl" / "saw_mid.f")]
runpy.run_path(str(TOP / "dv" / "unit" / "xnorm" / "gen.py"), run_name="__main__")

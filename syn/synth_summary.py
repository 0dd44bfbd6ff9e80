#!/usr/bin/env python3
# =============================================================================
# synth_summary.py : synthesis and timing summary over units
# =============================================================================
# Usage: synth_summary.py REPORT_DIR BUILD UNIT[:COPIES] ...

import os
import re
import sys

PATTERNS = {
    "cells": (r"^\s*(\d+)\s+\S+\s+cells\s*$", "synth_stat.txt"),
    "area": (r"Chip area for module '\\\S+': ([\d.]+)", "synth_stat.txt"),
    "slack": (r"^setup_WC_ps\s+(-?\d+)\s*$", "timing_synth.txt"),
    "failing": (r"^failing_endpoints\s+(\d+)\s*$", "timing_synth.txt"),
}


def read_unit(report_dir, build, unit):
    figures = {}
    for name, (pattern, file_name) in PATTERNS.items():
        path = os.path.join(report_dir, f"saw_{unit}", build, file_name)
        if not os.path.isfile(path):
            raise ValueError(f"saw_{unit}: {file_name} missing")
        with open(path) as report:
            found = re.search(pattern, report.read(), re.MULTILINE)
        if found is None:
            raise ValueError(f"saw_{unit}: no {name} in {file_name}")
        figures[name] = float(found.group(1))
    return figures


def main():
    report_dir, build, units = sys.argv[1], sys.argv[2], sys.argv[3:]
    errors = []
    total_cells = 0
    total_area = 0.0
    worst = None
    failing = 0

    print(f"{'unit':<10} {'copies':>6} {'cells':>10} {'area_um2':>11} "
          f"{'slack_ps':>9} {'failing':>8}")
    for item in units:
        unit, _, copies = item.partition(":")
        copies = int(copies or 1)
        try:
            fig = read_unit(report_dir, build, unit)
        except ValueError as error:
            errors.append(str(error))
            print(f"{'saw_' + unit:<10} {copies:>6} {'-':>10} {'-':>11} {'-':>9} {'-':>8}")
            continue
        print(f"{'saw_' + unit:<10} {copies:>6} {fig['cells']:>10,.0f} {fig['area']:>11,.0f} "
              f"{fig['slack']:>9.0f} {fig['failing']:>8.0f}")
        total_cells += copies * fig["cells"]
        total_area += copies * fig["area"]
        failing += copies * int(fig["failing"])
        worst = fig["slack"] if worst is None else min(worst, fig["slack"])

    print(f"total cells           {total_cells:,.0f}")
    print(f"total area_um2        {total_area:,.0f}")
    print(f"worst setup slack WC  {'-' if worst is None else f'{worst:.0f} ps'}")
    print(f"failing endpoints     {failing}")
    for error in errors:
        print(f"error: {error}")
    return 1 if errors or failing or worst is None or worst < 0 else 0


if __name__ == "__main__":
    sys.exit(main())

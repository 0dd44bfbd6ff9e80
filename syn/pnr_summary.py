#!/usr/bin/env python3
# =============================================================================
# pnr_summary.py : layout results per unit
# =============================================================================
# Usage: pnr_summary.py WORK_DIR MODULE@BUILD ...

import json
import os
import re
import sys

CORNERS = ("WC", "BC")
TIMING = ["unrouted_nets"] + [
    f"{check}_{corner}_ps" for corner in CORNERS for check in ("setup", "hold")
]


def read_unit(work_dir, entry):
    unit, _, build = entry.partition("@")
    design = f"saw_{unit}"
    reports = os.path.join(work_dir, "reports", "asap7", design, build)
    logs = os.path.join(work_dir, "logs", "asap7", design, build)
    figures = {}

    with open(os.path.join(reports, "timing_final.txt")) as report:
        text = report.read()
    for name in TIMING:
        found = re.search(rf"^{name}\s+(-?\d+)\s*$", text, re.MULTILINE)
        if found is None:
            raise ValueError(f"{design}: no {name} in timing_final.txt")
        figures[name] = int(found.group(1))

    with open(os.path.join(logs, "6_report.json")) as report:
        finish = json.load(report)
    with open(os.path.join(logs, "5_2_route.json")) as report:
        route = json.load(report)
    figures["cells"] = int(finish["finish__design__instance__count"])
    figures["area"] = float(finish["finish__design__instance__area"])
    figures["util"] = 100.0 * float(finish["finish__design__instance__utilization"])
    figures["drc"] = int(route["detailedroute__route__drc_errors"])

    # The router writes its violations here, so any content is a failure
    with open(os.path.join(reports, "5_route_drc.rpt")) as report:
        if report.read().strip() and figures["drc"] == 0:
            raise ValueError(f"{design}: 5_route_drc.rpt is not empty")
    return figures


def passes(fig):
    slack = [fig[f"{check}_{corner}_ps"] for corner in CORNERS for check in ("setup", "hold")]
    return fig["drc"] == 0 and fig["unrouted_nets"] == 0 and min(slack) >= 0


def main():
    work_dir, entries = sys.argv[1], sys.argv[2:]
    failed = 0
    print(f"{'layout':<20} {'cells':>8} {'area_um2':>9} {'util_%':>6} {'setup_WC':>8} "
          f"{'hold_WC':>7} {'setup_BC':>8} {'hold_BC':>7} {'drc':>4} {'unrouted':>8}  result")
    for entry in entries:
        try:
            fig = read_unit(work_dir, entry)
        except (OSError, ValueError, KeyError, json.JSONDecodeError) as error:
            print(f"{entry:<20} error: {error}")
            failed += 1
            continue
        result = "pass" if passes(fig) else "FAIL"
        failed += result != "pass"
        print(f"{entry:<20} {fig['cells']:>8,} {fig['area']:>9,.0f} {fig['util']:>6.1f} "
              f"{fig['setup_WC_ps']:>8} {fig['hold_WC_ps']:>7} {fig['setup_BC_ps']:>8} "
              f"{fig['hold_BC_ps']:>7} {fig['drc']:>4} {fig['unrouted_nets']:>8}  {result}")
    print(f"pnr: {len(entries) - failed} of {len(entries)} layouts pass")
    return 1 if failed or not entries else 0


if __name__ == "__main__":
    sys.exit(main())

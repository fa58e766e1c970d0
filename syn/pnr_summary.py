#!/usr/bin/env python3
"""Print the layout results of make pnr and fail on any target missed."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def read(path):
    if not path.is_file():
        sys.exit(f"pnr: missing report {path}")
    return path.read_text()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    args = parser.parse_args()

    failures = []

    # ROUTED NETS
    summary = read(args.reports / "pnr_summary.rpt")
    routed = total = None
    slack = {}
    for line in summary.splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "nets" and len(fields) == 5:
            routed, total = int(fields[1]), int(fields[4])
        elif fields[0] in ("setup", "hold") and len(fields) == 3 and fields[1] in CORNERS:
            slack[(fields[0], fields[1])] = float(fields[2])
        elif fields[0] == "unrouted":
            pass
        else:
            sys.exit(f"pnr: unparsed line in pnr_summary.rpt: {line}")
    if routed is None:
        sys.exit("pnr: no net count in pnr_summary.rpt")
    print(f"routed nets        {routed} of {total}")
    if total == 0 or routed != total:
        failures.append(f"{total - routed} nets unrouted")

    # DRC
    # The detailed router's report lists one block per violation, and its log ends each
    # iteration with the count, so the two must agree.
    drc_report = read(args.reports / "5_route_drc.rpt")
    reported = len(re.findall(r"^\s*violation type", drc_report, re.MULTILINE))
    counts = re.findall(r"Number of violations = (\d+)", read(args.logs / "5_2_route.log"))
    if not counts:
        sys.exit("pnr: no violation count in the detailed route log")
    logged = int(counts[-1])
    print(f"router DRC         {logged}")
    if logged != reported:
        failures.append(f"route log gives {logged} violations, DRC report lists {reported}")
    elif logged:
        failures.append(f"{logged} router DRC violations")

    # SLACK
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if (check, corner) not in slack:
                sys.exit(f"pnr: no {check} slack at {corner} in pnr_summary.rpt")
            value = slack[(check, corner)]
            print(f"worst {check:5} {corner}    {value:+.1f} ps")
            if value < 0:
                failures.append(f"negative {check} slack at {corner}")

    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()

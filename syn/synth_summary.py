#!/usr/bin/env python3
"""Print the worst slack per unit of make synth and fail on any unit under the margin."""

import argparse
import math
import re
import sys
from fractions import Fraction
from pathlib import Path

UNITS = ("u_train", "u_stride", "u_stream", "u_spatial", "u_corr", "u_issue", "u_feedback", "u_regs")

# The release asks every unit and the block outputs to keep 15% of the clock period as
# setup slack at the slow corner before placement, which is 261 ps at 1739 ps.
MARGIN_PERCENT = 15

SLACK_LINE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((?:MET|VIOLATED)\)\s*$")


def read(path):
    if not path.is_file():
        sys.exit(f"synth: missing report {path}")
    return path.read_text()


def parse_slack(text, line):
    try:
        return float(text)
    except ValueError:
        sys.exit(f"synth: unparsed line in synth_summary.rpt: {line}")


def report_sections(report):
    """Worst slack of each section of the per-unit part of the timing report."""
    sections = {}
    name = None
    for line in report.splitlines():
        fields = line.split()
        if len(fields) == 2 and fields[0] == "unit":
            name = fields[1]
            sections[name] = None
        elif name is not None and sections[name] is None:
            match = SLACK_LINE.match(line)
            if match:
                sections[name] = float(match.group(1))
    return sections


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", type=Path, required=True)
    args = parser.parse_args()

    # SUMMARY REPORT
    period_text = None
    slack = {}
    for line in read(args.reports / "synth_summary.rpt").splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "period" and len(fields) == 2:
            period_text = fields[1]
        elif fields[0] == "unit" and len(fields) == 3 and fields[1] in UNITS:
            if fields[1] in slack:
                sys.exit(f"synth: two lines for {fields[1]} in synth_summary.rpt")
            slack[fields[1]] = None if fields[2] == "none" else parse_slack(fields[2], line)
        elif fields[0] == "outputs" and len(fields) == 2:
            if "outputs" in slack:
                sys.exit("synth: two lines for outputs in synth_summary.rpt")
            slack["outputs"] = None if fields[1] == "none" else parse_slack(fields[1], line)
        else:
            sys.exit(f"synth: unparsed line in synth_summary.rpt: {line}")
    if period_text is None:
        sys.exit("synth: no clock period in synth_summary.rpt")
    try:
        period = Fraction(period_text)
    except ValueError:
        sys.exit(f"synth: unparsed clock period in synth_summary.rpt: {period_text}")
    if period <= 0:
        sys.exit(f"synth: clock period {period_text} in synth_summary.rpt")
    margin = math.ceil(period * MARGIN_PERCENT / 100)

    # TIMING REPORT
    # The worst path of each section must give the same slack as the summary, to the
    # 0.1 ps that both are printed with.
    sections = report_sections(read(args.reports / "synth_timing_wc.rpt"))

    failures = []
    print(f"margin             {margin} ps ({MARGIN_PERCENT}% of the {float(period):g} ps period)")
    for name in UNITS + ("outputs",):
        if name not in slack:
            sys.exit(f"synth: no line for {name} in synth_summary.rpt")
        if slack[name] is None:
            sys.exit(f"synth: no timing path to {name} in synth_summary.rpt")
        if name not in sections:
            sys.exit(f"synth: no section for {name} in synth_timing_wc.rpt")
        if sections[name] is None:
            sys.exit(f"synth: no worst path for {name} in synth_timing_wc.rpt")
        if abs(sections[name] - slack[name]) > 0.11:
            sys.exit(f"synth: {name} slack is {slack[name]:+.1f} ps in synth_summary.rpt "
                     f"and {sections[name]:+.1f} ps in synth_timing_wc.rpt")
        label = "block outputs" if name == "outputs" else name
        print(f"{label:18} {slack[name]:+.1f} ps")
        if slack[name] < margin:
            failures.append(f"{label} worst slack {slack[name]:+.1f} ps is under {margin} ps")

    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
import argparse
import collections
import os
import re
import sys

KINDS = ("line", "branch")


def read_points(path):
    points = []
    with open(path) as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                sys.exit(f"{path}:{number}: cannot parse the coverage record")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    exclusions = []
    with open(path) as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ")]
            if len(fields) != 4 or not all(fields):
                sys.exit(f"{path}:{number}: expected 'file | source text | points | reason'")
            name, source, arms, reason = fields
            arms = None if arms == "all" else set(arms.split(","))
            exclusions.append((number, name, source, arms, reason))
    return exclusions


def excluded_lines(exclusions):
    # Every exclusion names source text that must still be found, so a moved line is never
    # silently counted or silently left out.
    lines = collections.defaultdict(list)
    for number, name, text, arms, reason in exclusions:
        if not os.path.exists(name):
            sys.exit(f"exclusion {number}: no file {name}")
        with open(name) as source:
            found = [index for index, line in enumerate(source, 1) if text in line]
        if not found:
            sys.exit(f"exclusion {number}: '{text}' is not found in {name}")
        for index in found:
            lines[(name, index)].append((number, arms))
    return lines


def exclusion_of(skip, name, line, comment):
    for number, arms in skip.get((name, line), []):
        if arms is None or comment in arms:
            return number
    return None


def read_runs(path):
    failed = []
    skipped = []
    ran = 0
    with open(path) as runs:
        for text in runs:
            match = re.match(r"^(PASS|FAIL|SKIP) (\S+)", text)
            if not match:
                continue
            if match.group(1) == "SKIP":
                skipped.append(text.strip())
                continue
            ran += 1
            if match.group(1) == "FAIL":
                failed.append(text.strip())
    return ran, failed, skipped


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--monitors", nargs="+", required=True)
    parser.add_argument("--sources", required=True)
    args = parser.parse_args()

    points = read_points(args.data)
    exclusions = read_exclusions(args.exclude)
    skip = excluded_lines(exclusions)
    ran, failed, skipped = read_runs(args.runs)
    if ran == 0:
        sys.exit("no test ran")

    # Points are merged over instances, so a line counts as hit when any instance hit it.
    design = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    used = set()
    for fields, count in points:
        kind = fields.get("t")
        name = fields.get("f", "")
        if kind == "user":
            path = fields.get("h", "").split(".")
            start = next((i for i, part in enumerate(path) if part.startswith("u_cov")), None)
            if start is None:
                sys.exit(f"cover point outside the bind monitors: {fields.get('h')}")
            covers[".".join(path[start:])] += count
        elif kind in KINDS and name.startswith("rtl/"):
            line = int(fields["l"])
            number = exclusion_of(skip, name, line, fields.get("o"))
            if number is not None:
                used.add(number)
                continue
            design[(name, kind, line, fields.get("n"), fields.get("o"))] += count
        elif kind in KINDS:
            continue
        else:
            sys.exit(f"unknown coverage type {kind} at {name}:{fields.get('l')}")

    unused = [number for number, *_ in exclusions if number not in used]
    if unused:
        sys.exit("exclusions that remove no coverage point: lines "
                 + ", ".join(str(number) for number in unused) + f" of {args.exclude}")
    if not design:
        sys.exit("no design coverage points in the data")

    files = sorted({key[0] for key in design})
    totals = {kind: [0, 0] for kind in KINDS}
    low = []
    missed = collections.defaultdict(list)
    print(f"{'file':28} {'lines':>16} {'branches':>16}")
    for name in files:
        row = []
        for kind in KINDS:
            keys = [key for key in design if key[0] == name and key[1] == kind]
            hit = sum(1 for key in keys if design[key] > 0)
            totals[kind][0] += hit
            totals[kind][1] += len(keys)
            figure = percent(hit, len(keys))
            row.append(f"{hit:5}/{len(keys):<5} {figure:5.1f}%")
            if figure < args.target:
                low.append(f"{name} {kind} {figure:.1f}%")
            missed[name] += sorted(key[2] for key in keys if design[key] == 0)
        print(f"{name:28} {row[0]:>16} {row[1]:>16}")
    row = []
    for kind in KINDS:
        hit, total = totals[kind]
        figure = percent(hit, total)
        row.append(f"{hit:5}/{total:<5} {figure:5.1f}%")
        if figure < args.target:
            low.append(f"total {kind} {figure:.1f}%")
    print(f"{'total':28} {row[0]:>16} {row[1]:>16}")
    print(f"{len(exclusions)} exclusions from {args.exclude}")

    with open(args.sources) as listing:
        sources = [line.strip() for line in listing if line.strip().startswith("rtl/")]
    for name in sources:
        if name not in files:
            print(f"{name:28} no coverage points")

    print()
    print("cover points")
    never = []
    for name in sorted(covers):
        print(f"  {covers[name]:10} {name}")
        if covers[name] == 0:
            never.append(name)

    # A monitor that was not built or not bound would leave its points out of the data altogether.
    labels = set()
    for monitor in args.monitors:
        with open(monitor) as source:
            labels |= set(re.findall(r"^\s*(c_\w+)\s*:", source.read(), re.M))
    found = {name.split(".")[-1] for name in covers}
    for label in sorted(labels - found):
        never.append(f"{label} (not in the data)")

    print()
    for name in files:
        if missed[name]:
            lines = sorted(set(missed[name]))
            print(f"not hit in {name}: lines " + " ".join(str(line) for line in lines))
    print()
    print(f"{ran} runs, {len(failed)} failed (a failing run counts up to its failure)")
    for text in failed:
        print(f"  {text}")
    print(f"{len(skipped)} runs of the list left out")
    for text in skipped:
        print(f"  {text}")

    for text in low:
        print(f"under {args.target:g}%: {text}")
    for name in never:
        print(f"cover point never hit: {name}")
    return 1 if low or never else 0


if __name__ == "__main__":
    sys.exit(main())

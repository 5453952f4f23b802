#!/usr/bin/env python3
import argparse
import os
import re
import sys
from collections import defaultdict

POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER_NAME = re.compile(r"(?:^|\.)cp(\d+)([a-z]?)_\w*$")


def fields(key):
    out = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        out[name] = value
    return out


def span(text, line):
    lines = set()
    for piece in (text or str(line)).split(","):
        if not piece:
            continue
        low, _, high = piece.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def rtl_path(path, base, root, skip):
    norm = os.path.relpath(os.path.normpath(os.path.join(base, path)), root)
    if not norm.startswith("rtl/") or any(norm.startswith(s) for s in skip):
        return None
    return norm


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def read_exclusions(path):
    # one exclusion a line: FILE LINE[-LINE] KIND REASON, KIND being line, branch or both
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 3)
            if len(words) < 4 or words[2] not in ("line", "branch", "both"):
                sys.exit(f"{path}:{number}: expected FILE LINE[-LINE] line|branch|both REASON")
            low, _, high = words[1].partition("-")
            rules.append({"file": words[0], "low": int(low), "high": int(high or low), "kind": words[2],
                          "reason": words[3], "where": f"{path}:{number}", "used": False})
    return rules


def excluded(rules, path, line, kind):
    for rule in rules:
        if rule["file"] == path and rule["low"] <= line <= rule["high"] and rule["kind"] in (kind, "both"):
            rule["used"] = True
            return True
    return False


def plan_points(path):
    # numbers of the plan's cover points, from the list table of its section Cover points
    numbers = []
    inside = False
    with open(path) as handle:
        lines = handle.read().splitlines()
    for index, text in enumerate(lines):
        if text.strip() == "Cover points" and index + 1 < len(lines) and lines[index + 1].startswith("---"):
            inside = True
            continue
        if inside and index + 1 < len(lines) and lines[index + 1].startswith("---") and text.strip():
            break
        match = re.match(r"^\s*\* - (\d+)\s*$", text)
        if inside and match:
            numbers.append(int(match.group(1)))
    return numbers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--root", default=".")
    parser.add_argument("--base", help="folder against which relative source paths are taken")
    parser.add_argument("--skip", action="append", default=[])
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--missed", help="file for the list of missed lines and branches")
    parser.add_argument("--figures-only", action="store_true",
                        help="print the figures of a part of the runs, with no verdict")
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    base = os.path.abspath(args.base or args.root)

    lines = defaultdict(int)
    branches = defaultdict(int)
    covers = defaultdict(int)
    seen = 0
    with open(args.data, encoding="latin-1") as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            match = POINT.match(text.rstrip("\n"))
            if not match:
                sys.exit(f"coverage: unparsed line in {args.data}: {text[:80]!r}")
            seen += 1
            point = fields(match.group(1))
            count = int(match.group(2))
            kind = point.get("t")
            if kind in ("user", "covergroup"):
                name = point.get("o") if kind == "user" else point.get("h", "")
                covers[name] += count
                continue
            if kind not in ("line", "branch"):
                continue
            path = rtl_path(point["f"], base, root, args.skip)
            if path is None:
                continue
            line = int(point["l"])
            if kind == "branch":
                branches[(path, line, point.get("n"), point.get("o"))] += count
            for number in span(point.get("S"), line):
                lines[(path, number)] += count
    if seen == 0:
        sys.exit(f"coverage: no points in {args.data}")

    rules = read_exclusions(args.exclusions)
    totals = defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    missed = []
    for (path, line), count in sorted(lines.items()):
        unit = unit_of(path)
        if excluded(rules, path, line, "line"):
            totals[unit][4] += 1
            continue
        totals[unit][1] += 1
        totals[unit][0] += count > 0
        if count == 0:
            missed.append(f"{path}:{line} line")
    for (path, line, column, what), count in sorted(branches.items()):
        unit = unit_of(path)
        if excluded(rules, path, line, "branch"):
            totals[unit][5] += 1
            continue
        totals[unit][3] += 1
        totals[unit][2] += count > 0
        if count == 0:
            missed.append(f"{path}:{line} branch {what}")

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    print(f"{'unit':8} {'lines':>17} {'branches':>17} {'excluded':>10}")
    whole = [0, 0, 0, 0, 0, 0]
    for unit in sorted(totals):
        row = totals[unit]
        whole = [a + b for a, b in zip(whole, row)]
        print(f"{unit:8} {row[0]:6}/{row[1]:<6} {percent(row[0], row[1]):5.1f}% {row[2]:6}/{row[3]:<6} "
              f"{percent(row[2], row[3]):5.1f}% {row[4]:4} {row[5]:4}")
    line_pct = percent(whole[0], whole[1])
    branch_pct = percent(whole[2], whole[3])
    print(f"{'all':8} {whole[0]:6}/{whole[1]:<6} {line_pct:5.1f}% {whole[2]:6}/{whole[3]:<6} "
          f"{branch_pct:5.1f}% {whole[4]:4} {whole[5]:4}")
    if args.missed:
        with open(args.missed, "w") as handle:
            handle.write("\n".join(missed) + "\n")

    failed = False
    for rule in rules if not args.figures_only else []:
        if not rule["used"]:
            print(f"coverage: exclusion {rule['where']} matches no point of the RTL")
            failed = True

    numbers = plan_points(args.plan)
    if not numbers:
        print(f"coverage: no cover points found in {args.plan}")
        failed = True
    parts = defaultdict(dict)
    for name, count in covers.items():
        match = COVER_NAME.search(name)
        if match:
            parts[int(match.group(1))][name] = count
    hit_points = 0
    for number in numbers:
        if not parts.get(number):
            if not args.figures_only:
                print(f"cover {number:2}: missed (not written)")
            failed = True
            continue
        missing = sorted(name for name, count in parts[number].items() if count == 0)
        if missing:
            print(f"cover {number:2}: missed ({', '.join(missing)})")
            failed = True
        else:
            hit_points += 1
            print(f"cover {number:2}: hit ({', '.join(f'{n} {c}' for n, c in sorted(parts[number].items()))})")
    for number in sorted(set(parts) - set(numbers)):
        print(f"coverage: cover properties for point {number}, which the plan does not list")
        failed = True
    print(f"cover points: {hit_points} of {len(numbers)} hit")
    if args.figures_only:
        return 0

    if line_pct < args.target or branch_pct < args.target:
        print(f"coverage: below {args.target:.0f}% of lines or branches")
        failed = True
    print("coverage: " + ("FAIL" if failed else "PASS"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

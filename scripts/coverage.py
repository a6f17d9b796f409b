#!/usr/bin/env python3
# =============================================================================
# coverage.py : line, branch and cover-point report with exclusions
# =============================================================================

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

FIELD = re.compile(r"\x01([^\x02]+)\x02([^\x01]*)")
POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER = re.compile(r"\b(c_\w+)\s*:\s*cover\s+property\b")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


# ---- Merged data --------------------------------------------------------------
def read_points(path):
    design = defaultdict(int)
    covers = defaultdict(int)
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        match = POINT.match(text)
        if not match:
            fail(f"{path} line {number} is not a coverage point")
        fields = dict(FIELD.findall(match.group(1)))
        count = int(match.group(2))
        source = fields.get("f", "")
        if "/rtl/" not in source or not {"l", "n", "o", "t"} <= fields.keys():
            fail(f"{path} line {number} has no RTL source position")
        name = "rtl/" + source.split("/rtl/")[-1]
        if fields["t"] == "user":
            if name.endswith("/lx_cover.sv"):
                covers[fields["o"]] += count
        elif name.count("/") == 1:
            # One point per source position, whatever the build or instance
            kind = "branch" if fields["t"] == "branch" else "line"
            design[(name, int(fields["l"]), int(fields["n"]), fields["o"], kind)] += count
    return design, covers


# ---- Exclusions ---------------------------------------------------------------
def read_waivers(path):
    waivers = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        lines = re.fullmatch(r"(\d+)(?:-(\d+))?", parts[1]) if len(parts) == 3 else None
        if not lines:
            fail(f"{path} line {number} is not 'file line-or-range reason'")
        first = int(lines.group(1))
        last = int(lines.group(2) or first)
        waivers.append({"file": parts[0], "first": first, "last": last, "reason": parts[2],
                        "where": f"{path}:{number}", "used": 0})
    return waivers


def waived(point, waivers):
    for waiver in waivers:
        if point[0] == waiver["file"] and waiver["first"] <= point[1] <= waiver["last"]:
            waiver["used"] += 1
            return True
    return False


# ---- Report -------------------------------------------------------------------
def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "     -"


def main():
    parser = argparse.ArgumentParser(description="Coverage report with exclusions")
    parser.add_argument("merged")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--covers", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    args = parser.parse_args()

    design, covers = read_points(args.merged)
    waivers = read_waivers(args.waivers)
    names = COVER.findall(Path(args.covers).read_text())
    if not design:
        fail(f"{args.merged} holds no RTL line or branch")
    if not names:
        fail(f"{args.covers} holds no cover property")

    # Per-file counts after exclusions
    files = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    missed = []
    for point, count in sorted(design.items()):
        row = files[point[0]]
        if waived(point, waivers):
            row["excluded"] += 1
            continue
        row[point[4]][0] += count > 0
        row[point[4]][1] += 1
        if count == 0:
            missed.append(point)

    print(f"{'file':24} {'lines':>16} {'branches':>16} {'excluded':>9}")
    total = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    for name, row in sorted(files.items()):
        for kind in ("line", "branch"):
            total[kind][0] += row[kind][0]
            total[kind][1] += row[kind][1]
        total["excluded"] += row["excluded"]
        print(f"{name:24} {row['line'][0]:4}/{row['line'][1]:<4} {percent(*row['line'])} "
              f"{row['branch'][0]:4}/{row['branch'][1]:<4} {percent(*row['branch'])} {row['excluded']:9}")
    print(f"{'total':24} {total['line'][0]:4}/{total['line'][1]:<4} {percent(*total['line'])} "
          f"{total['branch'][0]:4}/{total['branch'][1]:<4} {percent(*total['branch'])} "
          f"{total['excluded']:9}")

    # Uncovered and excluded points
    print("\nUncovered after exclusions")
    for point in missed:
        print(f"  {point[0]}:{point[1]} {point[4]} {point[3]}")
    if not missed:
        print("  none")
    print("\nExclusions")
    for waiver in waivers:
        print(f"  {waiver['file']}:{waiver['first']}-{waiver['last']} {waiver['used']} points: "
              f"{waiver['reason']}")

    # Cover points
    print(f"\nCover points of {args.covers}")
    for name in names:
        print(f"  {name:32} {covers.get(name, 0)}")

    errors = []
    line_percent = 100.0 * total["line"][0] / max(total["line"][1], 1)
    branch_percent = 100.0 * total["branch"][0] / max(total["branch"][1], 1)
    if line_percent < args.minimum or branch_percent < args.minimum:
        errors.append(f"lines {line_percent:.1f}% or branches {branch_percent:.1f}% "
                      f"below {args.minimum:.0f}%")
    unused = [waiver["where"] for waiver in waivers if waiver["used"] == 0]
    if unused:
        errors.append("exclusions that match no point: " + ", ".join(unused))
    never = [name for name in names if covers.get(name, 0) == 0]
    if never:
        errors.append("cover points never hit: " + ", ".join(never))
    unknown = sorted(set(covers) - set(names))
    if unknown:
        errors.append("cover points in the data but not in the source: " + ", ".join(unknown))

    print(f"\ncoverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"{len(names) - len(never)} of {len(names)} cover points hit")
    for error in errors:
        print(f"coverage: {error}")
    print("coverage: " + ("FAILED" if errors else "PASS"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

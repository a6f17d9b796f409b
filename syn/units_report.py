#!/usr/bin/env python3
# =============================================================================
# units_report.py : per-unit table of a linked synthesis
# =============================================================================

import re
import sys
from pathlib import Path

SIZE_KEYS = ("design", "cells_synthesized", "buffers_ports", "buffers_repair", "cells", "flops", "macros",
             "ideal_reset_nets", "worst_setup")
NUMBER = r"-?\d+(?:\.\d+)?"
PATH = re.compile(rf"^({NUMBER})\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)$")
RANKED_PATH = re.compile(rf"^(\d+)\s+({NUMBER}\s+\S+\s+\S+\s+\S+\s+\S+)$")
UNIT_WORST = re.compile(r"^(\S+)\s+(.*)$")
UNIT_FAILING = re.compile(r"^\s+(\d+) failing endpoints, through (.*)$")
CELLS = re.compile(r"^(\S+)\s+(\d+)\s+(\d+)\s+(\d+)$")
RESET = re.compile(r"^(recovery|removal)\s+(.*)$")


class ReportError(Exception):
    pass


def unparsed(path, line):
    raise ReportError(f"unparsed line in {path}: {line!r}")


def read_text(path):
    try:
        return path.read_text()
    except OSError as error:
        raise ReportError(f"missing report {path} ({error})")


def parse_path(text, path_name):
    match = PATH.match(text.strip())
    if not match:
        unparsed(path_name, text)
    slack, start_unit, end_unit, start, end = match.groups()
    return {"slack": float(slack), "start_unit": start_unit, "end_unit": end_unit, "start": start, "end": end}


def read_size(path):
    figures = {}
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        key, _, value = line.partition(" ")
        if key not in SIZE_KEYS or not value.strip():
            unparsed(path, line)
        figures[key] = value.strip()
    missing = [key for key in SIZE_KEYS if key not in figures]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    for key in SIZE_KEYS[1:-1]:
        if not figures[key].isdigit():
            unparsed(path, f"{key} {figures[key]}")
        figures[key] = int(figures[key])
    if figures["worst_setup"] != "none":
        parts = figures["worst_setup"].split()
        if len(parts) != 3:
            unparsed(path, f"worst_setup {figures['worst_setup']}")
        figures["worst_setup"] = {"slack": float(parts[0]), "start": parts[1], "end": parts[2]}
    return figures


def read_sections(path):
    sections = {}
    for block in read_text(path).split("\n\n"):
        lines = [line for line in block.splitlines() if line.strip()]
        if lines:
            sections[lines[0]] = lines[1:]
    return sections


def section(sections, prefix, path):
    for title, lines in sections.items():
        if title.startswith(prefix):
            return lines
    raise ReportError(f"no section '{prefix}' in {path}")


def read_link(report_dir):
    summary_path = report_dir / "link_timing_paths.txt"
    sections = read_sections(summary_path)
    link = {"paths": [], "units": {}, "cells": {}, "reset": {}}

    lines = section(sections, "worst paths, every group", summary_path)
    for line in lines[1:]:
        match = RANKED_PATH.match(line.strip())
        if not match:
            unparsed(summary_path, line)
        link["paths"].append(parse_path(match.group(2), summary_path))
    if not link["paths"]:
        raise ReportError(f"no worst path in {summary_path}")

    unit = None
    for line in section(sections, "worst endpoint per unit", summary_path):
        failing = UNIT_FAILING.match(line)
        if failing and unit is not None:
            link["units"][unit]["failing"] = int(failing.group(1))
            continue
        match = UNIT_WORST.match(line)
        if not match:
            unparsed(summary_path, line)
        unit, rest = match.groups()
        worst = None if rest.strip() == "no timed path" else parse_path(rest, summary_path)
        link["units"][unit] = {"worst": worst, "failing": None}

    for line in section(sections, "reset recovery and removal", summary_path):
        match = RESET.match(line)
        if not match:
            unparsed(summary_path, line)
        check, rest = match.groups()
        link["reset"][check] = None if rest.strip() == "no timed path" else parse_path(rest, summary_path)
    if set(link["reset"]) != {"recovery", "removal"}:
        raise ReportError(f"recovery or removal missing from {summary_path}")

    for line in section(sections, "cells per unit", summary_path)[1:]:
        match = CELLS.match(line.strip())
        if not match:
            unparsed(summary_path, line)
        name, cells, flops, macros = match.groups()
        link["cells"][name] = (int(cells), int(flops), int(macros))

    failing = [title for title in sections if title.startswith("failing endpoints:")]
    if len(failing) != 1 or not re.fullmatch(r"failing endpoints: \d+", failing[0]):
        raise ReportError(f"no failing endpoint count in {summary_path}")
    link["failing"] = int(failing[0].split(":")[1])

    checks_path = report_dir / "link_checks.txt"
    link["black_boxes"] = []
    link["over_fanout"] = []
    data_over = None
    for line in read_text(checks_path).splitlines():
        if re.fullmatch(r"black boxes: \d+", line):
            continue
        if re.fullmatch(rf"setup allowance: {NUMBER}", line):
            link["allowance"] = float(line.rsplit(" ", 1)[1])
            continue
        if line.startswith("black box: "):
            link["black_boxes"].append(line[len("black box: "):])
        elif re.fullmatch(r"over fanout limit: (reset|data) \S+ \d+", line):
            link["over_fanout"].append(line[len("over fanout limit: "):])
        elif re.fullmatch(r"data nets over fanout limit: \d+", line):
            data_over = int(line.rsplit(" ", 1)[1])
        else:
            unparsed(checks_path, line)
    if data_over is None:
        raise ReportError(f"no fanout count in {checks_path}")
    if "allowance" not in link:
        raise ReportError(f"no setup allowance in {checks_path}")
    link["data_over_fanout"] = data_over
    return link


def slack_text(path):
    if path is None:
        return "no timed path"
    return f"{path['slack']:+.1f} ps, {path['start']} to {path['end']}"


def read_unit_size(name, directory):
    size = read_size(Path(directory) / "synth_size.txt")
    if size["design"] != name:
        raise ReportError(f"{directory} holds the size report of {size['design']}, not {name}")
    return size


# A unit sized alone fails on negative setup slack, as a layout does in
# pnr_check.py, so that make synth-units stops before the link.
def check_alone(name, directory):
    try:
        size = read_unit_size(name, directory)
    except ReportError as error:
        sys.exit(f"units_report.py: {error}")
    worst = size["worst_setup"]
    if worst == "none":
        sys.exit(f"units_report.py: {name} has no timed path alone")
    print(f"{name} alone: worst setup {slack_text(worst)}")
    if worst["slack"] < 0:
        sys.exit(f"units_report.py: {name} misses setup alone")


def main():
    if len(sys.argv) == 3 and sys.argv[1] == "--alone":
        name, _, directory = sys.argv[2].partition("=")
        check_alone(name, directory)
        return
    if len(sys.argv) < 3:
        sys.exit("usage: units_report.py LINK_REPORT_DIR UNIT=REPORT_DIR... | --alone UNIT=REPORT_DIR")
    report_dir = Path(sys.argv[1])
    try:
        link = read_link(report_dir)
        units = []
        for argument in sys.argv[2:]:
            name, _, directory = argument.partition("=")
            size = read_unit_size(name, directory)
            instance = "u_" + name.removeprefix("lx_")
            if instance not in link["units"] or instance not in link["cells"]:
                raise ReportError(f"{instance} ({name}) is not in the link reports of {report_dir}")
            units.append((name, instance, size))
    except ReportError as error:
        sys.exit(f"units_report.py: {error}")

    print(f"Setup allowance for wires and clock skew (clock uncertainty): {link['allowance']:.1f} ps")
    print("Units left out of the link (black boxes, paths to and from them untimed):")
    print("  " + (", ".join(link["black_boxes"]) if link["black_boxes"] else "none"))

    print("\nUnits, buffered and sized alone, then linked")
    header = f"{'unit':<10} {'cells':>9} {'port_buf':>9} {'repair_buf':>10} {'flops':>8} {'macros':>6}"
    print(header + "  worst setup alone (register to register)")
    for name, instance, size in units:
        cells, flops, macros = link["cells"][instance]
        if (cells, flops, macros) != (size["cells"], size["flops"], size["macros"]):
            sys.exit(f"units_report.py: {name} has {cells} cells, {flops} flops and {macros} macros in the "
                     f"link but {size['cells']}, {size['flops']} and {size['macros']} alone")
        alone = "no timed path" if size["worst_setup"] == "none" else slack_text(size["worst_setup"])
        print(f"{name:<10} {cells:>9} {size['buffers_ports']:>9} {size['buffers_repair']:>10} {flops:>8} "
              f"{macros:>6}  {alone}")
    for name in sorted(set(link["cells"]) - {instance for _, instance, _ in units} - {"total"}):
        cells, flops, macros = link["cells"][name]
        print(f"{name:<10} {cells:>9} {'-':>9} {'-':>10} {flops:>8} {macros:>6}  linked as synthesized")
    if "total" not in link["cells"]:
        sys.exit("units_report.py: no total in the cells per unit of the link")
    cells, flops, macros = link["cells"]["total"]
    buffers = sum(size["buffers_ports"] + size["buffers_repair"] for _, _, size in units)
    print(f"{'total':<10} {cells:>9} {buffers:>20} {flops:>8} {macros:>6}")

    print("\nWorst endpoint of each unit in the link, any start")
    for name in sorted(link["units"]):
        entry = link["units"][name]
        failing = "" if entry["failing"] is None else f", {entry['failing']} failing endpoints"
        print(f"{name:<12} {slack_text(entry['worst'])}{failing}")

    print("\nTen worst paths of the link")
    print(f"{'slack_ps':>9}  {'start_unit':<12} {'end_unit':<12} startpoint -> endpoint")
    for path in link["paths"][:10]:
        print(f"{path['slack']:>+9.1f}  {path['start_unit']:<12} {path['end_unit']:<12} "
              f"{path['start']} -> {path['end']}")

    print("\nReset, ideal net from the synchronizer (buffered at placement)")
    for check in ("recovery", "removal"):
        print(f"{check:<9} {slack_text(link['reset'][check])}")

    print(f"\nNets over the fanout limit: {len(link['over_fanout'])}, "
          f"of which data nets: {link['data_over_fanout']}")
    for line in link["over_fanout"]:
        print(f"  {line}")
    print(f"Failing endpoints: {link['failing']}")


if __name__ == "__main__":
    main()

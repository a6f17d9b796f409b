#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RTL = ROOT / "rtl"
TABLE = ROOT / "dv" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "file", "line", "old", "new", "test"]
HEADER = (
    "# Deliberate test bugs. Each row is applied only to a copy of rtl/ under\n"
    "# build/mutants/<id>/ and run against the test named in its row.\n"
    + "\t".join(COLUMNS)
    + "\n"
)

# ---- Line selection ----------------------------------------------------------
SKIPPED = re.compile(
    r"^\s*(`|input\b|output\b|inout\b|logic\b|wire\b|reg\b|bit\b|int\b|integer\b|"
    r"localparam\b|parameter\b|typedef\b|import\b|module\b|endmodule\b|function\b|"
    r"endfunction\b|task\b|endtask\b|genvar\b|for\b|assert\b|assume\b|cover\b|"
    r"initial\b|final\b)|.*\brst_n\b"
)
CONTROL = re.compile(r"\b(if|case|casez|unique|priority)\b|state|enable|valid", re.I)
MACRO_START = re.compile(r"^\s*`ifdef\s+LX_RAM_MACRO\b")
MACRO_END = re.compile(r"^\s*`(else|endif)\b")


# ---- Fault operators ---------------------------------------------------------
def outside_brackets(code):
    depth = 0
    mask = []
    for char in code:
        if char == "[":
            depth += 1
        mask.append(depth == 0)
        if char == "]" and depth > 0:
            depth -= 1
    return mask


def regex_sites(code, pattern, replace):
    mask = outside_brackets(code)
    sites = []
    for match in re.finditer(pattern, code):
        if mask[match.start()]:
            text = replace(match.group(0))
            sites.append(code[: match.start()] + text + code[match.end() :])
    return sites


def flip_constant(text):
    return text[:-1] + ("1" if text[-1] == "0" else "0")


def swap_ternary(code):
    question = code.find("?")
    if question < 0:
        return []
    depth = 0
    colon = None
    end = len(code)
    for index in range(question + 1, len(code)):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                end = index
                break
            depth -= 1
        elif depth == 0 and char == ":" and colon is None:
            if code[index : index + 2] == "::" or code[index - 1] == ":":
                continue
            colon = index
        elif depth == 0 and char in ";," and colon is not None:
            end = index
            break
    if colon is None:
        return []
    then_part = code[question + 1 : colon].strip()
    else_part = code[colon + 1 : end].strip()
    if not then_part or not else_part or then_part == else_part:
        return []
    return [code[: question + 1] + f" {else_part} : {then_part}" + code[end:]]


def invert_if(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return []
    depth = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                condition = code[match.end() : index]
                return [code[: match.end()] + f"!({condition})" + code[index:]]
    return []


OPERATORS = [
    ("== to !=", lambda c: regex_sites(c, r"(?<![=!<>])==(?!=)", lambda t: "!=")),
    ("& to |", lambda c: regex_sites(c, r"&&|(?<!&)&(?![&=])", lambda t: t.replace("&", "|"))),
    ("+ to -", lambda c: regex_sites(c, r"(?<!\+)\+(?![+:=])", lambda t: "-")),
    ("constant flip", lambda c: regex_sites(c, r"1'b[01]|(?<![\w'])'[01](?!\w)", flip_constant)),
    ("< to <=", lambda c: regex_sites(c, r"(?<![<])<(?![<=])", lambda t: "<=")),
    ("drop ~", lambda c: regex_sites(c, r"~", lambda t: "")),
    ("swap branch", lambda c: swap_ternary(c) or invert_if(c)),
]


def split_comment(line):
    position = line.find("//")
    if position < 0:
        return line, ""
    return line[:position], line[position:]


def faults(line):
    code, comment = split_comment(line)
    result = []
    for name, operator in OPERATORS:
        sites = [site.rstrip() + comment for site in operator(code.rstrip())]
        sites = [site for site in sites if site != line]
        if sites:
            result.append((name, sites))
    return result


def candidate_lines():
    control = []
    data = []
    for path in sorted(RTL.glob("lx_*.sv")):
        if path.name == "lx_pkg.sv":
            continue
        in_macro = False
        for number, line in enumerate(path.read_text().splitlines(), start=1):
            if MACRO_START.match(line):
                in_macro = True
            elif in_macro and MACRO_END.match(line):
                in_macro = False
                continue
            code, _ = split_comment(line)
            if in_macro or not code.strip() or SKIPPED.match(code) or '"' in code:
                continue
            if not faults(line):
                continue
            key = f"{path.relative_to(ROOT)}:{number}"
            (control if CONTROL.search(code) else data).append(key)
    return control, data


# ---- Table -------------------------------------------------------------------
def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def unescape(text):
    return re.sub(r"\\(.)", lambda m: "\t" if m.group(1) == "t" else m.group(1), text)


def read_table():
    rows = []
    if not TABLE.exists():
        return rows
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: malformed row in {TABLE.relative_to(ROOT)}: {line}")
        row = dict(zip(COLUMNS, fields))
        row["old"] = unescape(row["old"])
        row["new"] = unescape(row["new"])
        rows.append(row)
    return rows


def default_test(path):
    stem = Path(path).stem
    units = [entry.parent.name for entry in (ROOT / "dv" / "unit").glob("*/Makefile")]
    owners = [name for name in units if stem == name or stem.startswith(name + "_")]
    if owners:
        return "unit/" + max(owners, key=len)
    listed = subprocess.run(
        ["make", "-s", "--no-print-directory", "-C", str(ROOT), "test-list"],
        capture_output=True,
        text=True,
        check=False,
    ).stdout.split()
    tops = [test for test in listed if test.startswith("top/")]
    return tops[0] if tops else "all"


# ---- Draw --------------------------------------------------------------------
def random_source(seed, label):
    WORK.mkdir(parents=True, exist_ok=True)
    path = WORK / f"random-{label}.bin"
    with path.open("wb") as stream:
        for block in range(1 << 14):
            stream.write(hashlib.sha256(f"{seed}:{label}:{block}".encode()).digest())
    return path


def shuffle_pick(keys, count, seed, label):
    if count <= 0 or not keys:
        return []
    source = random_source(seed, label)
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def draw(arguments):
    rows = read_table()
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    control, data = candidate_lines()
    control = [key for key in control if key not in taken]
    data = [key for key in data if key not in taken]

    control_count = min(arguments.count // 2, len(control))
    data_count = min(arguments.count - control_count, len(data))
    picked = shuffle_pick(control, control_count, arguments.seed, "control")
    picked += shuffle_pick(data, data_count, arguments.seed, "data")
    if len(picked) < arguments.count:
        print(f"mutants: only {len(picked)} lines could be drawn", file=sys.stderr)

    next_number = 1 + max((int(row["id"].lstrip("m")) for row in rows), default=0)
    new_rows = []
    for key in picked:
        file, number = key.rsplit(":", 1)
        old = (ROOT / file).read_text().splitlines()[int(number) - 1]
        digest = hashlib.sha256(f"{arguments.seed}:{key}".encode()).digest()
        name, sites = faults(old)[digest[0] % len(faults(old))]
        new = sites[digest[1] % len(sites)]
        new_rows.append(
            {
                "id": f"m{next_number:02d}",
                "file": file,
                "line": number,
                "old": old,
                "new": new,
                "test": default_test(file),
            }
        )
        print(f"m{next_number:02d} {key} {name}")
        next_number += 1

    # Rows are only ever appended
    if not TABLE.exists():
        TABLE.write_text(HEADER)
    with TABLE.open("a") as stream:
        for row in new_rows:
            stream.write("\t".join(escape(str(row[column])) for column in COLUMNS) + "\n")
    print(f"mutants: {len(new_rows)} rows added to {TABLE.relative_to(ROOT)}")


# ---- Run ---------------------------------------------------------------------
def run_test(test, rtl_dir, build_root, log):
    variables = [f"RTL_DIR={rtl_dir}", f"BUILD_ROOT={build_root}", "COMPILE_JOBS=1", "JOBS=1"]
    if test == "all":
        command = ["make", "--no-print-directory", "-C", str(ROOT), "test", *variables]
    else:
        command = ["make", "--no-print-directory", "-C", str(ROOT), "test-one", f"TEST={test}", *variables]
    with open(log, "w") as stream:
        subprocess.run(command, stdout=stream, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, check=False)
    statuses = [
        path.read_text().split()[0] for path in Path(build_root, "test", "results").rglob("*.result")
    ]
    if not statuses:
        return "build-error"
    if "BUILD-ERROR" in statuses:
        return "build-error"
    return "pass" if all(status == "PASS" for status in statuses) else "fail"


# Compile check at the smallest shipped build, which elaborates in seconds
def builds(rtl_dir, log):
    command = [
        "verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "+define+LX_PORTS=8", "+define+LX_CLASSES=1", "+define+LX_SLOT_CYCLES=10",
        "-F", str(Path(rtl_dir, "lx.f")),
    ]
    with open(log, "w") as stream:
        result = subprocess.run(command, stdout=stream, stderr=subprocess.STDOUT, check=False)
    return result.returncode == 0


def run_mutant(row, baseline):
    directory = WORK / row["id"]
    shutil.rmtree(directory, ignore_errors=True)
    shutil.copytree(RTL, directory / "rtl")
    target = directory / row["file"]
    lines = target.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        return "stale"
    lines[index] = row["new"]
    target.write_text("\n".join(lines))

    if baseline.get(row["test"]) != "pass":
        return "baseline-fails"
    if not builds(directory / "rtl", directory / "lint.log"):
        return "build-error"
    outcome = run_test(row["test"], directory / "rtl", directory / "build", directory / "test.log")
    if outcome == "pass" and not mentions(directory / "build", directory / "rtl"):
        return "copy-unused"
    return {"pass": "survived", "fail": "killed"}.get(outcome, outcome)


# A testbench that ignores RTL_DIR would pass every mutant, so a survivor only
# counts where some build log names the copy.
def mentions(directory, rtl_copy):
    needle = str(rtl_copy).encode()
    for path in directory.rglob("*.log"):
        with open(path, "rb") as stream:
            if needle in stream.read():
                return True
    return False


def run(arguments):
    rows = read_table()
    if arguments.id:
        rows = [row for row in rows if row["id"] in arguments.id]
    if not rows:
        sys.exit("mutants: no rows to run")
    WORK.mkdir(parents=True, exist_ok=True)

    # Unmutated baseline
    baseline = {}
    for test in sorted({row["test"] for row in rows}):
        label = test.replace("/", "_")
        baseline[test] = run_test(test, RTL, WORK / "baseline" / label, WORK / f"baseline-{label}.log")
        print(f"baseline {test}: {baseline[test]}")

    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_mutant(row, baseline), rows))

    report = WORK / "report.tsv"
    with report.open("w") as stream:
        stream.write("id\tfile\tline\ttest\toutcome\n")
        for row, outcome in zip(rows, outcomes):
            stream.write(f"{row['id']}\t{row['file']}\t{row['line']}\t{row['test']}\t{outcome}\n")
            print(f"{row['id']}  {outcome:<14} {row['test']:<20} {row['file']}:{row['line']}")
    totals = {name: outcomes.count(name) for name in sorted(set(outcomes))}
    print(", ".join(f"{count} {name}" for name, count in totals.items()))
    return 0 if set(outcomes) == {"killed"} else 1


# ---- Command line ------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Draw and run one-line RTL faults.")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append newly drawn rows to the table")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="1")
    run_parser = commands.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("--id", nargs="*", help="row ids to run, all by default")
    run_parser.add_argument("--jobs", type=int, default=2)
    arguments = parser.parse_args()
    os.environ["TMPDIR"] = "/tmp"
    if arguments.command == "draw":
        draw(arguments)
        return 0
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())

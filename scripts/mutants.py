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
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RTL = ROOT / "rtl"
TABLE = ROOT / "dv" / "mutants.tsv"
COLUMNS = ["id", "kind", "file", "line", "operator", "test", "old", "new", "waiver"]
HEADER = (
    "# Mutant table. Every row is a deliberate test bug, applied by scripts/mutants.py\n"
    "# to a copy of rtl/ under the build folder and never present in the product.\n"
    "# test is unit/NAME:SET,SET, top/NAME or proof/NAME, the equivalence proof\n"
    "# formal/mutants/NAME.eqy, or NAME.sby for a miter. A row with a waiver may survive.\n"
    + "\t".join(COLUMNS)
    + "\n"
)
MAX_WAIVERS = 2

# Smallest builds of each unit testbench
UNIT_SETS = {
    "lx_crx": "8_4_12,24_1_10",
    "lx_mcsel": "8_1_10,24_2_16",
    "lx_ucm": "8_1_10,8_4_16",
    "lx_voq": "8_4_10,8_1_10",
}
DEFAULT_TOP = "top/smoke_light_unicast"
PROOFS = ROOT / "formal" / "mutants"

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
HUNK = re.compile(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@")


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


def changed_lines(revision):
    result = subprocess.run(
        ["git", "-C", str(ROOT), "diff", "--unified=0", revision, "--", "rtl"],
        capture_output=True,
        text=True,
        check=True,
    )
    changed = {}
    path = None
    for line in result.stdout.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            match = HUNK.match(line)
            first = int(match.group(1))
            count = int(match.group(2)) if match.group(2) is not None else 1
            changed.setdefault(path, set()).update(range(first, first + count))
    return changed


def candidate_lines(since=None):
    control = []
    data = []
    changed = changed_lines(since) if since else None
    for path in sorted(RTL.glob("lx_*.sv")):
        if path.name == "lx_pkg.sv":
            continue
        if changed is not None and str(path.relative_to(ROOT)) not in changed:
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
            if changed is not None and number not in changed[str(path.relative_to(ROOT))]:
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
        if len(fields) == len(COLUMNS) - 1:
            fields.append("")
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: malformed row in {TABLE.relative_to(ROOT)}: {line}")
        row = dict(zip(COLUMNS, fields))
        row["old"] = unescape(row["old"])
        row["new"] = unescape(row["new"])
        rows.append(row)
    return rows


def default_test(path):
    stem = Path(path).stem
    owners = [name for name in UNIT_SETS if stem == name or stem.startswith(name + "_")]
    if owners:
        unit = max(owners, key=len)
        return f"unit/{unit}:{UNIT_SETS[unit]}"
    return DEFAULT_TOP


# ---- Draw --------------------------------------------------------------------
def random_source(seed, label, work):
    work.mkdir(parents=True, exist_ok=True)
    path = work / f"random-{label}.bin"
    with path.open("wb") as stream:
        for block in range(1 << 14):
            stream.write(hashlib.sha256(f"{seed}:{label}:{block}".encode()).digest())
    return path


def shuffle_pick(keys, count, seed, label, work):
    if count <= 0 or not keys:
        return []
    source = random_source(seed, label, work)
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
    control, data = candidate_lines(arguments.since)
    control = [key for key in control if key not in taken]
    data = [key for key in data if key not in taken]

    # Later draws top the table up to the count, keeping half in control logic
    control_rows = sum(row["kind"] == "control" for row in rows)
    wanted = max(arguments.count - len(rows), 0)
    control_count = min(max(arguments.count // 2 - control_rows, 0), wanted, len(control))
    data_count = min(wanted - control_count, len(data))
    picked = [("control", key) for key in shuffle_pick(control, control_count, arguments.seed, "control", arguments.work)]
    picked += [("data", key) for key in shuffle_pick(data, data_count, arguments.seed, "data", arguments.work)]
    if len(picked) < wanted:
        print(f"mutants: only {len(picked)} of {wanted} lines could be drawn", file=sys.stderr)

    next_number = 1 + max((int(row["id"].lstrip("m")) for row in rows), default=0)
    new_rows = []
    for kind, key in picked:
        file, number = key.rsplit(":", 1)
        old = (ROOT / file).read_text().splitlines()[int(number) - 1]
        digest = hashlib.sha256(f"{arguments.seed}:{key}".encode()).digest()
        choices = faults(old)
        name, sites = choices[digest[0] % len(choices)]
        new = sites[digest[1] % len(sites)]
        new_rows.append(
            {
                "id": f"m{next_number:02d}",
                "kind": kind,
                "file": file,
                "line": number,
                "operator": name,
                "test": default_test(file),
                "old": old,
                "new": new,
                "waiver": "",
            }
        )
        print(f"m{next_number:02d} {kind:<7} {key} {name}")
        next_number += 1

    # Rows are only ever appended
    if not TABLE.exists():
        TABLE.write_text(HEADER)
    with TABLE.open("a") as stream:
        for row in new_rows:
            stream.write("\t".join(escape(str(row[column])) for column in COLUMNS) + "\n")
    print(f"mutants: {len(new_rows)} rows added to {TABLE.relative_to(ROOT)}")


# ---- Run ---------------------------------------------------------------------
def split_test(test):
    name, _, sets = test.partition(":")
    return name, sets.replace(",", " ")


def run_test(test, rtl_dir, build_root, log, timeout):
    name, sets = split_test(test)
    command = [
        "make", "--no-print-directory", "-C", str(ROOT), "test-one", f"TEST={name}",
        f"RTL_DIR={rtl_dir}", f"ONE_ROOT={build_root}", "COMPILE_JOBS=1", "JOBS=1",
        "OUTPUT_GROUPS=0", "RELATIVE_RTL=1",
    ]
    if sets:
        command.append(f"CONFIGS={sets}")
    environment = dict(os.environ, TEST_TIMEOUT=str(timeout + 60))
    with open(log, "w") as stream:
        process = subprocess.Popen(
            command, stdout=stream, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
            env=environment, start_new_session=True,
        )
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"

    result = Path(build_root, "results", f"{name}.result")
    status = result.read_text().split()[0] if result.exists() else "BUILD-ERROR"
    if status == "BUILD-ERROR":
        return "build-error"

    # Unit testbenches without a build target report a failed compile as a failed test
    if name.startswith("unit/"):
        unit_build = Path(build_root, "unit", name.split("/", 1)[1])
        for build_set in sets.split():
            if not any(path.name.startswith("V") for path in unit_build.glob(f"{build_set}/V*") if path.is_file()
                       and os.access(path, os.X_OK)):
                return "build-error"
    return "pass" if status == "PASS" else "fail"


# ---- Equivalence proofs ------------------------------------------------------
def sby_files(sby):
    files = []
    in_files = False
    for line in sby.read_text().splitlines():
        text = line.strip()
        if text.startswith("["):
            in_files = text == "[files]"
        elif in_files and text and not text.startswith("#"):
            files.append(text)
    return files


# Sources named on the read_slang lines of the gold and gate scripts. The gate
# names the mutated copy of a unit as mutant/UNIT.sv.
def eqy_files(eqy):
    files = []
    section = None
    for line in eqy.read_text().splitlines():
        text = line.strip()
        if text.startswith("["):
            section = text
        elif section in ("[gold]", "[gate]") and text.startswith("read_slang "):
            for word in text.split()[1:]:
                if word.endswith(".sv") and word not in files:
                    files.append(word)
    return files


def proof_file(name):
    for suffix in (".eqy", ".sby"):
        if (PROOFS / f"{name}{suffix}").exists():
            return PROOFS / f"{name}{suffix}"
    return None


# A miter proof reads UNIT_mutant.sv, the mutated copy's UNIT.sv with every
# module of those files renamed, declarations and instances alike, so that both
# copies can be instantiated side by side. An eqy proof reads the gold and gate
# designs apart and takes the mutated copy unchanged as mutant/UNIT.sv.
def stage_proof(name, gold_rtl, mutant_rtl, stage):
    proof = proof_file(name)
    if proof is None:
        return None
    shutil.rmtree(stage, ignore_errors=True)
    stage.mkdir(parents=True)
    shutil.copy(proof, stage / proof.name)
    if proof.suffix == ".eqy":
        files = eqy_files(proof)
        (stage / "mutant").mkdir()
        units = [Path(file).stem for file in files if file.startswith("mutant/")]
    else:
        files = sby_files(proof)
        units = [file[: -len("_mutant.sv")] for file in files if file.endswith("_mutant.sv")]
    for file in files:
        if file.startswith("mutant/"):
            source = Path(mutant_rtl, Path(file).name)
            if not source.is_file():
                return None
            shutil.copy(source, stage / file)
            continue
        if file.endswith("_mutant.sv"):
            unit = file[: -len("_mutant.sv")]
            text = Path(mutant_rtl, f"{unit}.sv").read_text()
            if not re.search(rf"\bmodule\s+{unit}\b", text):
                return None
            for renamed in units:
                text = re.sub(rf"\b{renamed}\b", f"{renamed}_mutant", text)
            (stage / file).write_text(text)
            continue
        for folder in (Path(gold_rtl), PROOFS, PROOFS.parent):
            if (folder / file).is_file():
                shutil.copy(folder / file, stage / file)
                break
        else:
            return None
    return units


def run_proof(test, gold_rtl, mutant_rtl, stage, log, timeout):
    name = test.partition("/")[2]
    if stage_proof(name, gold_rtl, mutant_rtl, stage) is None:
        return "build-error"

    # eqy leaves an empty file named after its status in its work folder
    if proof_file(name).suffix == ".eqy":
        command = ["eqy", "-f", f"{name}.eqy"]
        verdict = stage / name / "PASS"
    else:
        command = ["sby", "-f", f"{name}.sby", "prove"]
        verdict = stage / f"{name}_prove" / "PASS"
    if shutil.which(command[0]) is None:
        Path(log).write_text(f"mutants: {command[0]} is not on PATH\n")
        return "missing-tool"
    with open(log, "w") as stream:
        process = subprocess.Popen(
            command, cwd=stage, stdout=stream, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
            env=dict(os.environ, TMPDIR="/tmp"), start_new_session=True,
        )
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"
    if process.returncode == 0 and verdict.exists():
        return "pass"
    return "fail"


# The mutated file must be among the inputs of some Verilator build of the
# copy, or a testbench that ignores RTL_DIR would let every mutant survive.
# Builds may name their sources relative to where Verilator ran, so the file
# is matched by its inode and size in the list of files that Verilator read.
def compiled(build_root, source):
    status = os.stat(source)
    for path in Path(build_root).rglob("*__verFiles.dat"):
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) > 2 and fields[0] == "S" and fields[1:3] == [str(status.st_size), str(status.st_ino)]:
                return True
    return False


# Compile check at the smallest shipped build, which elaborates in seconds
def builds(rtl_dir, log):
    command = [
        "verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", "lx_top",
        "+define+LX_PORTS=8", "+define+LX_CLASSES=1", "+define+LX_SLOT_CYCLES=10",
        "-F", str(Path(rtl_dir, "lx.f")), "-F", str(Path(rtl_dir, "lx_chk.f")),
    ]
    with open(log, "w") as stream:
        result = subprocess.run(command, stdout=stream, stderr=subprocess.STDOUT, check=False)
    return result.returncode == 0


def locate(lines, row):
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index] == row["old"]:
        return index
    matches = [number for number, text in enumerate(lines) if text == row["old"]]
    return matches[0] if len(matches) == 1 else None


# Keep only logs and results
def prune(build_root):
    for path in Path(build_root).rglob("*"):
        if path.is_file() and path.suffix not in (".log", ".result", ".txt", ".d"):
            path.unlink()


def run_mutant(row, source, work, timeout):
    directory = work / row["id"]
    shutil.rmtree(directory, ignore_errors=True)
    shutil.copytree(source, directory / "rtl")
    target = directory / row["file"]
    lines = target.read_text().split("\n")
    index = locate(lines, row)
    if index is None:
        return "stale", 0
    lines[index] = row["new"]
    target.write_text("\n".join(lines))

    # A top-level test builds the whole design itself and reports a failed
    # build as BUILD-ERROR, so only the other rows take the compile check.
    start = time.monotonic()
    if not row["test"].startswith("top/") and not builds(directory / "rtl", directory / "lint.log"):
        return "build-error", time.monotonic() - start
    if row["test"].startswith("proof/"):
        outcome = prove_mutant(row, source, directory, timeout)
        if outcome == "survived" and row["waiver"]:
            outcome = "waived"
        return outcome, time.monotonic() - start
    build_root = directory / "build"
    outcome = run_test(row["test"], directory / "rtl", build_root, directory / "test.log", timeout)
    if outcome in ("pass", "fail") and not compiled(build_root, target):
        outcome = "copy-unused"
    prune(build_root)
    outcome = {"pass": "survived", "fail": "killed"}.get(outcome, outcome)
    if outcome == "survived" and row["waiver"]:
        outcome = "waived"
    return outcome, time.monotonic() - start


# A proof that passes shows the mutant equivalent, and anything else leaves it
# a survivor. The proof must read the mutated file, as a test must compile it.
def prove_mutant(row, source, directory, timeout):
    proof = proof_file(row["test"].partition("/")[2])
    stem = Path(row["file"]).stem
    if proof is None:
        return "copy-unused"
    if proof.suffix == ".eqy" and f"mutant/{stem}.sv" not in eqy_files(proof):
        return "copy-unused"
    if proof.suffix == ".sby" and f"{stem}_mutant.sv" not in sby_files(proof):
        return "copy-unused"
    stage = directory / "proof"
    outcome = run_proof(row["test"], source, directory / "rtl", stage, directory / "proof.log", timeout)
    prune(stage)
    return {"pass": "proved", "fail": "survived"}.get(outcome, outcome)


def label(test):
    return test.replace("/", "_").replace(":", "_").replace(",", "_")


# Top-level tests of one parameter set share the harness build of their baseline
def baseline_group(tests, source, work, timeout):
    build_root = work / "baseline" / label(tests[0])
    shutil.rmtree(build_root, ignore_errors=True)
    if tests[0].startswith("proof/"):
        # The unmutated unit against itself must prove
        outcome = run_proof(tests[0], source, source, build_root, work / f"baseline-{label(tests[0])}.log", timeout)
        prune(build_root)
        return [outcome]
    outcomes = [run_test(test, source, build_root, work / f"baseline-{label(test)}.log", timeout) for test in tests]
    prune(build_root)
    return outcomes


def top_set(test):
    name = test.partition("/")[2]
    for line in (ROOT / "dv" / "tests" / "cases" / "top.list").read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == name and len(fields) > 1:
            return fields[1]
    return test


def default_jobs():
    return max(len(os.sched_getaffinity(0)), 1)


def run(arguments):
    rows = read_table()
    if not rows:
        sys.exit(f"mutants: {TABLE.relative_to(ROOT)} has no rows")
    waived = [row["id"] for row in rows if row["waiver"]]
    if arguments.id:
        rows = [row for row in rows if row["id"] in arguments.id]
    work = arguments.work
    work.mkdir(parents=True, exist_ok=True)

    # Compiler cache shared by the nearly identical models of the mutants. make
    # mutants passes the cache of the other harness builds.
    if shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"
        os.environ.setdefault("CCACHE_DIR", str(work / "ccache"))
        os.environ.setdefault("CCACHE_MAXSIZE", "5G")
        os.environ["CCACHE_NOHASHDIR"] = "1"
    else:
        print("mutants: ccache is not on PATH, so every model is compiled in full")

    start = time.monotonic()
    tests = sorted({row["test"] for row in rows})
    groups = {}
    for test in tests:
        groups.setdefault(top_set(test) if test.startswith("top/") else test, []).append(test)
    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        results = pool.map(lambda group: baseline_group(group, arguments.rtl, work, arguments.timeout), groups.values())
        for group, outcomes in zip(groups.values(), results):
            baseline.update(zip(group, outcomes))
    for test in tests:
        print(f"baseline {test:<40} {baseline[test]}", flush=True)

    def one(row):
        if baseline[row["test"]] != "pass":
            return "baseline-fails", 0
        outcome, seconds = run_mutant(row, arguments.rtl, work, arguments.timeout)
        print(f"{row['id']}  {outcome:<12} {seconds:6.0f} s  {row['test']}", flush=True)
        return outcome, seconds

    # Harness builds are the longest, so they are started first
    order = sorted(range(len(rows)), key=lambda index: not rows[index]["test"].startswith("top/"))
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        finished = dict(zip(order, pool.map(one, [rows[index] for index in order])))
    outcomes = [finished[index] for index in range(len(rows))]

    report = work / "report.tsv"
    with report.open("w") as stream:
        stream.write("id\tfile\tline\ttest\toutcome\tseconds\n")
        for row, (outcome, seconds) in zip(rows, outcomes):
            stream.write(f"{row['id']}\t{row['file']}\t{row['line']}\t{row['test']}\t{outcome}\t{seconds:.0f}\n")

    # Summary
    print()
    for row, (outcome, seconds) in zip(rows, outcomes):
        print(f"{row['id']}  {outcome:<14} {row['test']:<44} {row['file']}:{row['line']}")
    names = [outcome for outcome, _ in outcomes]
    totals = ", ".join(f"{names.count(name)} {name}" for name in sorted(set(names)))
    passed = sum(name in ("killed", "proved", "waived") for name in names)
    failed = len(names) - passed
    if len(waived) > MAX_WAIVERS:
        print(f"mutants: {len(waived)} rows are waived ({' '.join(waived)}), at most {MAX_WAIVERS} may be")
        failed += 1
    print(f"mutants: {totals} in {time.monotonic() - start:.0f} s on {arguments.jobs} jobs")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


# ---- Command line ------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Draw and run one-line RTL faults.")
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "mutants", help="folder for copies and builds")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append newly drawn rows to the table")
    draw_parser.add_argument("--count", type=int, default=30, help="rows the table should hold")
    draw_parser.add_argument("--seed", default="1")
    draw_parser.add_argument("--since", help="draw only from lines changed since this commit")
    run_parser = commands.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("--id", nargs="*", help="row ids to run, all by default")
    run_parser.add_argument("--jobs", type=int, default=default_jobs())
    run_parser.add_argument("--timeout", type=int, default=1200, help="wall-clock seconds per test")
    run_parser.add_argument("--rtl", type=Path, default=RTL, help="design folder that each mutant copies")
    arguments = parser.parse_args()
    arguments.work = arguments.work.resolve()
    if arguments.command == "run":
        arguments.rtl = arguments.rtl.resolve()
    os.environ["TMPDIR"] = "/tmp"
    if arguments.command == "draw":
        draw(arguments)
        return 0
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# pnr_check.py : sign-off gate on a finished layout
# =============================================================================

import json
import math
import re
import subprocess
import sys
import tempfile
from pathlib import Path

CORNERS = ("WC", "BC")
STA_TIMEOUT = 1800

# The PDK's fast-corner library times the XOR, XNOR and half-adder cells with
# arcs that the slow-corner library lacks (OpenSTA warning STA-1111), so at BC
# those cells keep their slow-corner delay and hold slack reads high. At 20 ps
# input slew and 3 fF load the slow arc is 9 to 26 ps longer than the fast one,
# so BC hold slack must clear 30 ps, about one large or two small such cells.
HOLD_MARGIN = {"WC": 0.0, "BC": 30.0}

# The flow's combined slack is the worst over every corner, so slack is also
# timed per corner on the final database, and must agree with the flow's
# figure to within rounding.
SLACK_AGREEMENT = 1.0

# Flow metric, the test applied to it and the rule it stands for
RULES = [
    ("5_2_route.json", "detailedroute__route__drc_errors", lambda value: value == 0, "no router DRC violation"),
    ("5_2_route.json", "detailedroute__antenna__violating__nets", lambda value: value == 0, "no antenna violation"),
    ("6_report.json", "finish__timing__setup__ws", lambda value: value >= 0, "no negative setup slack, all corners"),
    ("6_report.json", "finish__timing__hold__ws", lambda value: value >= 0, "no negative hold slack, all corners"),
    ("6_report.json", "finish__timing__drv__max_slew", lambda value: value == 0, "no pin over the maximum slew"),
    ("6_report.json", "finish__timing__drv__max_cap", lambda value: value == 0, "no pin over the maximum capacitance"),
    ("6_report.json", "finish__timing__drv__max_fanout", lambda value: value == 0, "no net over the maximum fanout"),
]

# Figures printed for the results table only
FIGURES = [
    ("6_report.json", "finish__design__instance__count__stdcell"),
    ("6_report.json", "finish__design__instance__count__macros"),
    ("6_report.json", "finish__design__instance__utilization"),
    ("6_report.json", "finish__design__die__area"),
    ("6_report.json", "finish__timing__drv__max_slew_limit"),
    ("6_report.json", "finish__timing__drv__max_cap_limit"),
]

STA_SCRIPT = """\
define_corners {corners}
{liberty}
read_db {{{odb}}}
read_sdc {{{sdc}}}
read_spef {{{spef}}}
set_propagated_clock [all_clocks]

# Unrouted nets are listed in the log by the verbose form
puts "pnr_check routed [design_is_routed -verbose]"

# Ports whose budgets the final SDC must carry
foreach port [all_inputs -no_clocks] {{
  puts "pnr_check port input [get_full_name $port]"
}}
foreach port [all_outputs] {{
  puts "pnr_check port output [get_full_name $port]"
}}

foreach corner_name {{{corners}}} {{
  puts "pnr_check slack $corner_name setup [worst_slack -corner $corner_name -max]"
  puts "pnr_check slack $corner_name hold [worst_slack -corner $corner_name -min]"

  # Insertion delay of the tree
  sta::redirect_string_begin
  report_clock_latency -clocks clk -scenes $corner_name -digits 1
  set latency_text [sta::redirect_string_end]
  if {{[regexp -line {{^\\s*(\\S+)\\s+(\\S+) latency$}} $latency_text -> earliest latest]}} {{
    puts "pnr_check insertion $corner_name $earliest $latest"
  }}
}}
puts "pnr_check done"
"""

LINE_ROUTED = re.compile(r"^pnr_check routed ([01])$")
LINE_SLACK = re.compile(r"^pnr_check slack (\w+) (setup|hold) (\S+)$")
LINE_INSERTION = re.compile(r"^pnr_check insertion (\w+) (\S+) (\S+)$")
LINE_PORT = re.compile(r"^pnr_check port (input|output) (\S+)$")
LINE_PORT_DELAY = re.compile(r"^set_(input|output)_delay ")
LINE_PORT_REFERENCE = re.compile(r" -reference_pin \[get_pins \{(\S+)\}\] ")
LINE_PORT_BUDGET = re.compile(r"^(set_input_delay|set_output_delay|set_load|set_driving_cell|set_input_transition) ")
SDC_PORTS = re.compile(r"\[get_ports (?:\{([^}]*)\}|([^\s\]]+))\]")
SDC_VALUE = re.compile(r"^\S+ (?:-pin_load )?(-?[0-9.]+) ")
BUDGET_AGREEMENT = 0.01
LINE_LIBERTY = re.compile(r"^read_liberty -corner (\w+) (\S+)$")
LINE_ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\. .* Peak memory: (\d+)KB\.$")


class Gate:
    def __init__(self):
        self.failures = 0

    def result(self, passed, rule, detail):
        self.failures += 0 if passed else 1
        print(f"{'PASS' if passed else 'FAIL'} {rule}: {detail}")

    def fail(self, rule, detail):
        self.result(False, rule, detail)


def read_metric(log_dir, file, key):
    """Returns a number, or an error text."""
    path = log_dir / file
    try:
        value = json.loads(path.read_text())[key]
    except (OSError, KeyError, ValueError) as error:
        return None, f"{key} not read from {path} ({error})"
    if isinstance(value, bool) or not isinstance(value, (int, float)) or math.isnan(value):
        return None, f"{key} in {path} is not a number ({value!r})"
    return value, None


def read_liberty_files(log_dir, gate):
    """Liberty files per corner, as the final report read them."""
    path = log_dir / "6_report.log"
    files = {corner: [] for corner in CORNERS}
    try:
        lines = path.read_text().splitlines()
    except OSError as error:
        gate.fail("liberty per corner", f"{path} not read ({error})")
        return None
    for line in lines:
        match = LINE_LIBERTY.match(line.strip())
        if not match:
            continue
        corner, file = match.groups()
        if corner not in files:
            gate.fail("liberty per corner", f"unexpected corner in {path}: {line.strip()}")
            return None
        files[corner].append(file)
    for corner in CORNERS:
        print(f"read {path.name}: corner {corner}, {len(files[corner])} liberty files")
        if not files[corner]:
            gate.fail("liberty per corner", f"no liberty file read for corner {corner}")
            return None
    return files


def time_corners(log_dir, results_dir, gate):
    """Routes and slack per corner from the final database, or None."""
    liberty = read_liberty_files(log_dir, gate)
    if liberty is None:
        return None

    inputs = {
        "odb": results_dir / "6_final.odb",
        "sdc": results_dir / "6_final.sdc",
        "spef": results_dir / "6_final.spef",
    }
    for name, path in inputs.items():
        print(f"read {path}")
        if not path.is_file():
            gate.fail("final database", f"{path} missing")
            return None

    liberty_lines = "\n".join(
        f"read_liberty -corner {corner} {{{file}}}" for corner in CORNERS for file in liberty[corner]
    )
    script = STA_SCRIPT.format(corners=" ".join(CORNERS), liberty=liberty_lines, **inputs)
    log_path = log_dir / "6_check.log"
    with tempfile.NamedTemporaryFile("w", suffix=".tcl", dir="/tmp", delete=False) as handle:
        handle.write(script)
        script_path = Path(handle.name)
    try:
        run = subprocess.run(
            ["openroad", "-no_splash", "-no_init", "-exit", str(script_path)],
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            timeout=STA_TIMEOUT,
            check=False,
        )
    except (OSError, subprocess.TimeoutExpired) as error:
        gate.fail("corner timing", f"openroad did not finish ({error})")
        return None
    finally:
        script_path.unlink(missing_ok=True)
    log_path.write_text(run.stdout)
    print(f"read {log_path}")

    if run.returncode != 0:
        gate.fail("corner timing", f"openroad exited with {run.returncode}, see {log_path}")
        return None

    # Every tagged line must parse, and every expected one must be there
    routed = None
    slack = {}
    insertion = {}
    ports = {"input": [], "output": []}
    done = False
    for line in run.stdout.splitlines():
        line = line.strip()
        if not line.startswith("pnr_check"):
            continue
        match_routed = LINE_ROUTED.match(line)
        match_slack = LINE_SLACK.match(line)
        match_insertion = LINE_INSERTION.match(line)
        match_port = LINE_PORT.match(line)
        if match_routed:
            routed = match_routed.group(1) == "1"
        elif match_slack and match_slack.group(1) in CORNERS:
            corner, check, text = match_slack.groups()
            try:
                slack[(corner, check)] = float(text)
            except ValueError:
                gate.fail("corner timing", f"unparsed slack in {log_path}: {line}")
                return None
        elif match_insertion and match_insertion.group(1) in CORNERS:
            corner, earliest, latest = match_insertion.groups()
            insertion[corner] = (earliest, latest)
        elif match_port:
            ports[match_port.group(1)].append(match_port.group(2))
        elif line == "pnr_check done":
            done = True
        else:
            gate.fail("corner timing", f"unparsed line in {log_path}: {line}")
            return None
    missing = [f"{corner} {check}" for corner in CORNERS for check in ("setup", "hold") if (corner, check) not in slack]
    missing += [f"{corner} insertion" for corner in CORNERS if corner not in insertion]
    if routed is None or missing or not done:
        gate.fail("corner timing", f"incomplete output in {log_path} (routed {routed}, missing {missing})")
        return None
    for corner in CORNERS:
        earliest, latest = insertion[corner]
        print(f"read {log_path.name}: clock insertion delay {corner} {earliest} to {latest} ps")
    return routed, slack, ports


def read_port_reference(results_dir, gate):
    """Every port delay of the final SDC is timed from a register clock pin."""
    path = results_dir / "6_final.sdc"
    try:
        lines = path.read_text().splitlines()
    except OSError as error:
        gate.fail("port clock reference", f"{path} not read ({error})")
        return
    delays = [line for line in lines if LINE_PORT_DELAY.match(line)]
    pins = {match.group(1) for line in delays for match in [LINE_PORT_REFERENCE.search(line)] if match}
    missing = sum(1 for line in delays if not LINE_PORT_REFERENCE.search(line))
    passed = bool(delays) and missing == 0 and len(pins) == 1
    detail = f"{len(delays)} port delays, {missing} without a reference pin, reference {sorted(pins)}"
    gate.result(passed, "port clock reference", detail)


def sdc_ports(line):
    names = []
    for braced, bare in SDC_PORTS.findall(line):
        names += braced.split() if braced else [bare]
    return names


def check_port_budgets(results_dir, ports, gate):
    """Every port keeps each of its budgets in the final SDC."""
    rule = "port budgets"
    path = results_dir / "6_final.sdc"
    try:
        lines = path.read_text().splitlines()
    except OSError as error:
        gate.fail(rule, f"{path} not read ({error})")
        return
    if not ports["input"] or not ports["output"]:
        gate.fail(rule, f"the design lists {len(ports['input'])} inputs and {len(ports['output'])} outputs")
        return

    # Budgets per port, as written
    budgets = {}
    values = {"input min": set(), "output min": set(), "load": set()}
    for line in lines:
        match = LINE_PORT_BUDGET.match(line)
        if not match:
            continue
        command = match.group(1)
        value = SDC_VALUE.match(line)
        kinds = [command]
        if command in ("set_input_delay", "set_output_delay"):
            bounds = [bound for bound in ("min", "max") if f" -{bound} " in line] or ["min", "max"]
            kinds = [f"{command} -{bound}" for bound in bounds]
            if "min" in bounds and value:
                direction = "input" if command == "set_input_delay" else "output"
                values[f"{direction} min"].add(float(value.group(1)))
        elif command == "set_load" and value:
            values["load"].add(float(value.group(1)))
        for name in sdc_ports(line):
            budgets.setdefault(name, set()).update(kinds)

    needed = {
        "input": [("set_input_delay -min",), ("set_input_delay -max",), ("set_driving_cell", "set_input_transition")],
        "output": [("set_output_delay -min",), ("set_output_delay -max",), ("set_load",)],
    }
    missing = []
    for direction, names in ports.items():
        for requirement in needed[direction]:
            lacking = [name for name in names if not budgets.get(name, set()) & set(requirement)]
            if lacking:
                missing.append(f"{len(lacking)} of {len(names)} {direction} ports lack {' or '.join(requirement)} "
                               f"(first {', '.join(sorted(lacking)[:3])})")
    for detail in missing:
        gate.fail(rule, detail)

    # An input is timed for hold from the earliest change that every output promises
    input_min, output_min, load = values["input min"], values["output min"], values["load"]
    meet = (len(input_min) == 1 and len(output_min) == 1
            and abs(next(iter(input_min)) + next(iter(output_min))) <= BUDGET_AGREEMENT)
    gate.result(meet, "minimum port budgets meet",
                f"input minimum {sorted(input_min)} ps, output minimum {sorted(output_min)} ps")
    gate.result(bool(load) and min(load) > 0.0, "output load", f"{sorted(load)} fF")
    if not missing:
        gate.result(True, rule, f"{len(ports['input'])} inputs and {len(ports['output'])} outputs, "
                                "each with a minimum and a maximum delay and a driver or a load")


def read_run_time(log_dir, gate):
    """Run time and peak memory summed over the step logs of the flow."""
    seconds = 0.0
    peak = 0
    steps = 0
    for path in sorted(log_dir.glob("[1-6]_*.log")):
        for line in path.read_text().splitlines():
            if not line.startswith("Elapsed time:"):
                continue
            match = LINE_ELAPSED.match(line)
            if not match:
                gate.fail("run time", f"unparsed line in {path}: {line}")
                return
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak = max(peak, int(memory))
            steps += 1
    if steps == 0:
        gate.fail("run time", f"no step time in {log_dir}")
        return
    print(f"read step logs: {steps} steps, run time {seconds / 60:.1f} min, peak memory {peak / 1048576:.2f} GB")


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: pnr_check.py LOG_DIR")
    log_dir = Path(sys.argv[1]).resolve()
    parts = log_dir.parts
    if "logs" not in parts:
        sys.exit(f"pnr_check.py: {log_dir} is not a flow log directory")
    index = len(parts) - 1 - parts[::-1].index("logs")
    results_dir = Path(*parts[:index], "results", *parts[index + 1 :])
    gate = Gate()

    # Figures
    for file, key in FIGURES:
        value, error = read_metric(log_dir, file, key)
        print(f"read {file}: {key} = {value if error is None else error}")

    read_run_time(log_dir, gate)
    read_port_reference(results_dir, gate)

    # Flow metrics
    combined = {}
    for file, key, test, rule in RULES:
        value, error = read_metric(log_dir, file, key)
        if error is not None:
            gate.fail(rule, error)
            continue
        combined[key] = value
        gate.result(test(value), rule, f"{key} = {value}")

    # Routes and corners
    timed = time_corners(log_dir, results_dir, gate)
    if timed is None:
        gate.fail("port budgets", "not checked, because the ports were not read")
    else:
        routed, slack, ports = timed
        check_port_budgets(results_dir, ports, gate)
        gate.result(routed, "every net routed", f"design_is_routed = {int(routed)}")
        for corner in CORNERS:
            for check in ("setup", "hold"):
                value = slack[(corner, check)]
                if abs(value) >= 1e29:
                    gate.fail(f"{check} slack at {corner}", f"no timed path ({value})")
                else:
                    margin = HOLD_MARGIN[corner] if check == "hold" else 0.0
                    gate.result(value >= margin, f"{check} slack at {corner}", f"worst slack = {value:.2f} ps, at least {margin:.0f} ps")
        for check in ("setup", "hold"):
            key = f"finish__timing__{check}__ws"
            worst = min(slack[(corner, check)] for corner in CORNERS)
            if key in combined:
                agree = abs(worst - combined[key]) <= SLACK_AGREEMENT
                gate.result(agree, f"{check} slack agrees with the flow", f"{worst:.2f} against {combined[key]:.2f} ps")

    print(f"pnr_check: {'clean' if gate.failures == 0 else f'{gate.failures} failures'}")
    return 1 if gate.failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# pnr_check.py : sign-off gate on the flow's own metrics
# =============================================================================

import json
import sys
from pathlib import Path

# Flow metric, the test applied to it and the rule it stands for
RULES = [
    ("5_2_route.json", "detailedroute__route__drc_errors", lambda value: value == 0, "no router DRC violation"),
    ("5_2_route.json", "detailedroute__antenna__violating__nets", lambda value: value == 0, "no antenna violation"),
    ("6_report.json", "finish__timing__setup__ws", lambda value: value >= 0, "no negative setup slack"),
    ("6_report.json", "finish__timing__hold__ws", lambda value: value >= 0, "no negative hold slack"),
]


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: pnr_check.py LOG_DIR")
    log_dir = Path(sys.argv[1])
    failures = 0
    for file, key, test, rule in RULES:
        path = log_dir / file
        try:
            value = json.loads(path.read_text())[key]
        except (OSError, KeyError, ValueError) as error:
            print(f"FAIL {rule}: {key} not read from {path} ({error})")
            failures += 1
            continue
        passed = test(value)
        failures += 0 if passed else 1
        print(f"{'PASS' if passed else 'FAIL'} {rule}: {key} = {value}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

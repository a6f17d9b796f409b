#!/usr/bin/env python3
# =============================================================================
# link_units.py : one netlist from the glue and unit netlists
# =============================================================================

import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(.*?^endmodule\s*$", re.M | re.S)
INSTANCE_PARAMETERS = re.compile(r"^(\s*\w+)\s+#\(.*?^\s*\)(\s+\w+\s*\()", re.M | re.S)


def read_modules(path):
    with open(path) as netlist:
        text = netlist.read()
    return [(match.group(1), match.group(0)) for match in MODULE.finditer(text)]


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: link_units.py OUTPUT GLUE UNIT...")
    output_path, glue_path, unit_paths = sys.argv[1], sys.argv[2], sys.argv[3:]

    # Black-box instances in the glue keep the parameters of their RTL, which
    # the gate-level reader does not take, and the unit netlists already carry
    # them.
    glue = [(name, INSTANCE_PARAMETERS.sub(r"\1\2", text)) for name, text in read_modules(glue_path)]

    # Shared sub-modules are read once where their gates are identical
    defined = {}
    kept = []
    for path, modules in [(glue_path, glue)] + [(path, read_modules(path)) for path in unit_paths]:
        if not modules:
            sys.exit(f"link_units.py: no module in {path}")
        for name, text in modules:
            if name in defined:
                if defined[name][1] != text:
                    sys.exit(f"link_units.py: {name} differs between {defined[name][0]} and {path}")
                continue
            defined[name] = (path, text)
            kept.append(text)

    with open(output_path, "w") as output:
        output.write("\n\n".join(kept) + "\n")
    print(f"link_units.py: {len(kept)} modules from {len(unit_paths) + 1} netlists")


if __name__ == "__main__":
    main()

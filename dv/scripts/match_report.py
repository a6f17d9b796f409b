#!/usr/bin/env python3
# =============================================================================
# match_report.py : RTL unicast match size against the maximum matching
# =============================================================================
"""RTL unicast match size against a maximum bipartite matching, per slot and overall."""

import argparse
import collections
import sys

import numpy as np
from scipy.sparse import csr_matrix
from scipy.sparse.csgraph import maximum_bipartite_matching


def mask_bits(mask, ports):
    return np.array([(mask >> port) & 1 for port in range(ports)], dtype=bool)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", help="dump written by the harness with --dump")
    parser.add_argument("--per-slot", help="write 'slot rtl maximum' lines to this file")
    options = parser.parse_args()

    ports = None
    slots = 0
    rtl_total = 0
    maximum_total = 0
    short_slots = 0
    deficits = collections.Counter()
    per_slot = open(options.per_slot, "w") if options.per_slot else None

    with open(options.dump) as dump:
        for line in dump:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "ports":
                ports = int(fields[1])
                continue
            if ports is None or len(fields) != 6 + ports:
                sys.exit(f"match_report: malformed line: {line.strip()[:80]}")

            slot = int(fields[0])
            rtl = int(fields[1])
            in_mask, out_mask, mc_inputs, mc_outputs = (int(field, 16) for field in fields[2:6])
            rows = np.array([int(field, 16) for field in fields[6:]], dtype=np.uint64)
            requests = np.unpackbits(rows.view(np.uint8), bitorder="little").reshape(ports, 64)[:, :ports]
            # Ports taken by multicast grants are left out of the maximum too
            free_inputs = mask_bits(in_mask & ~mc_inputs, ports)
            free_outputs = mask_bits(out_mask & ~mc_outputs, ports)
            requests = requests.astype(bool) & free_inputs[:, None] & free_outputs[None, :]

            matching = maximum_bipartite_matching(csr_matrix(requests), perm_type="column")
            maximum = int(np.count_nonzero(matching >= 0))
            if rtl > maximum:
                sys.exit(f"match_report: slot {slot} matches {rtl} pairs, more than the maximum {maximum}")

            slots += 1
            rtl_total += rtl
            maximum_total += maximum
            deficits[maximum - rtl] += 1
            if rtl < maximum:
                short_slots += 1
            if per_slot:
                per_slot.write(f"{slot} {rtl} {maximum}\n")

    if per_slot:
        per_slot.close()
    if slots == 0:
        sys.exit("match_report: the dump holds no matching")

    print(f"matchings            {slots}")
    print(f"rtl pairs            {rtl_total}")
    print(f"maximum pairs        {maximum_total}")
    ratio = rtl_total / maximum_total if maximum_total else 1.0
    print(f"rtl over maximum     {ratio:.4f}")
    print(f"slots below maximum  {short_slots} ({100.0 * short_slots / slots:.1f}%)")
    print("pairs short  slots")
    for deficit in sorted(deficits):
        print(f"{deficit:11d}  {deficits[deficit]}")


if __name__ == "__main__":
    main()

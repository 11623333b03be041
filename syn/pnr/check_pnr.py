#!/usr/bin/env python3
# =============================================================================
# check_pnr.py : routed-unit table, fails on any open check
# =============================================================================
"""Usage: check_pnr.py PNR_DIR UNIT..

Reads each unit's figures from PNR_DIR/UNIT: the synthesis summary, the
flow's corner report and route metrics, the step times and the proof's exit
code. Layout cells leave out fillers and taps. A unit passes when
every net with two or more pins is routed, the router reports no DRC
violation, setup, hold, recovery and removal slack are not negative at
either corner, every set or clear pin that the reset reaches has a timed
recovery and removal check at both corners, and the routed netlist was
proved equal to the RTL."""

import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
DRC_KEY = "detailedroute__route__drc_errors"


def read_pairs(path):
    pairs = {}
    extra = []
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            pairs[words[0]] = words[1]
        elif len(words) == 3:
            pairs[f"{words[0]} {words[1]}"] = words[2]
        elif words:
            extra.append(line)
    return pairs, extra


def number(pairs, key, errors, unit, kind=float):
    if key not in pairs:
        errors.append(f"{unit}: no figure '{key}'")
        return None
    try:
        return kind(pairs[key])
    except ValueError:
        errors.append(f"{unit}: figure '{key}' unparsed: {pairs[key]}")
        return None


def check_unit(pnr_dir, unit, errors):
    base = pnr_dir / unit
    flow = base / "flow"
    figures_path = flow / "reports" / "asap7" / unit / "base" / "pnr_figures.txt"
    route_path = flow / "logs" / "asap7" / unit / "base" / "5_2_route.json"
    time_path = base / "time.txt"
    synth_path = base / "synth" / "summary.txt"
    for path in (figures_path, route_path, time_path, synth_path):
        if not path.is_file():
            errors.append(f"{unit}: missing {path}")
            return None

    figures, _ = read_pairs(figures_path)
    times, _ = read_pairs(time_path)
    synth, _ = read_pairs(synth_path)
    try:
        route = json.loads(route_path.read_text())
    except json.JSONDecodeError as error:
        errors.append(f"{unit}: {route_path} unparsed: {error}")
        return None

    row = {"unit": unit}
    row["synth cells"] = number(synth, "cells", errors, unit, int)
    row["cells"] = number(figures, "cells", errors, unit, int)
    row["area"] = number(figures, "area", errors, unit)
    for corner in CORNERS:
        for side in CHECKS:
            slack = number(figures, f"{side} {corner}", errors, unit)
            row[f"{side} {corner}"] = slack
            if slack is not None and slack < 0:
                errors.append(f"{unit}: {side} slack {slack} ps at {corner}")

    # Reset pins left without a check
    reset_pins = number(figures, "reset_pins", errors, unit, int)
    if reset_pins == 0:
        errors.append(f"{unit}: the reset reaches no set or clear pin")
    for corner in CORNERS:
        for side in ("recovery", "removal"):
            timed = number(figures, f"{side}_pins {corner}", errors, unit, int)
            if None not in (reset_pins, timed) and timed != reset_pins:
                errors.append(f"{unit}: {reset_pins - timed} of {reset_pins} reset pins "
                              f"without a {side} check at {corner}")

    nets = number(figures, "nets", errors, unit, int)
    routed = number(figures, "routed", errors, unit, int)
    faults = number(figures, "wiring_faults", errors, unit, int)
    row["nets"] = f"{routed}/{nets}"
    if nets is not None and routed is not None and (routed != nets or nets == 0):
        errors.append(f"{unit}: {nets - routed} of {nets} nets unrouted")
    if faults is not None and faults != 0:
        errors.append(f"{unit}: {faults} wiring faults (opens or dead ends)")

    if DRC_KEY not in route or not isinstance(route[DRC_KEY], int):
        errors.append(f"{unit}: route metrics lack {DRC_KEY}")
        row["drc"] = None
    else:
        row["drc"] = route[DRC_KEY] + route.get(DRC_KEY + "_not_counted", 0)
        if row["drc"] != 0:
            errors.append(f"{unit}: {row['drc']} router DRC violations")

    steps = [number(times, key, errors, unit, int) for key in ("synth", "flow", "proof")]
    row["seconds"] = sum(steps) if None not in steps else None
    proof = number(times, "proof_exit", errors, unit, int)
    row["proof"] = {None: None, 0: "equal"}.get(proof, f"exit {proof}")
    if proof is not None and proof != 0:
        errors.append(f"{unit}: equivalence not proved (exit {proof})")
    return row


def main():
    if len(sys.argv) < 3:
        print(__doc__)
        return 2
    pnr_dir = Path(sys.argv[1])
    errors = []
    rows = []
    for unit in sys.argv[2:]:
        row = check_unit(pnr_dir, unit, errors)
        if row is not None:
            rows.append(row)

    slacks = tuple(f"{side} {corner}" for corner in CORNERS for side in CHECKS)
    columns = ("unit", "synth cells", "cells", "area") + slacks + ("drc", "nets", "seconds", "proof")
    headers = (("unit", "synth cells", "layout cells", "area um2") + tuple(f"{slack} ps" for slack in slacks)
               + ("DRC", "routed nets", "seconds", "proof"))
    table = [headers]
    for row in rows:
        table.append(tuple("?" if row[key] is None else
                           f"{row[key]:.1f}" if isinstance(row[key], float) else str(row[key])
                           for key in columns))
    widths = [max(len(line[i]) for line in table) for i in range(len(headers))]
    for line in table:
        print("  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())

    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

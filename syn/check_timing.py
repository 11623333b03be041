#!/usr/bin/env python3
# =============================================================================
# check_timing.py : slack and area table, fails on unlisted misses
# =============================================================================
"""Usage: check_timing.py SYNTH_DIR KNOWN_MISSES TOP..

A top meets timing when the estimate of the layout shows no negative slack,
both on its paths by module and on the timing of the whole, which also
follows paths across the borders of modules built apart. The timer slack
(ideal clock, wires by fan-out, wide nets unbuffered) is listed beside it
for reference. A listed miss that no longer misses is named in a note, so
that its line can be dropped."""

import fnmatch
import sys
from pathlib import Path

REQUIRED_KEYS = ("top", "cells", "registers", "area", "slack", "tns",
                 "macros", "estimate_slack", "whole_slack")
ERRORS_PER_TOP = 3


def read_summary(path):
    summary = {"paths": [], "estimate_paths": [], "modules": []}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in ("path", "estimate_path") and len(words) == 4:
            summary[words[0] + "s"].append((float(words[1]), words[2], words[3]))
        elif words[0] == "whole_path" and len(words) == 3:
            summary["whole_path"] = (words[1], words[2])
        elif words[0] == "module" and len(words) == 4:
            summary["modules"].append((words[1], int(words[2]), float(words[3])))
        elif len(words) == 2:
            summary[words[0]] = words[1]
    return summary


def read_known_misses(path):
    misses = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        unit, start, end = line.split()[:3]
        misses.append((unit, start, end))
    return misses


def matches(miss, unit, start, end):
    miss_unit, miss_start, miss_end = miss
    return (unit == miss_unit and fnmatch.fnmatchcase(start, miss_start)
            and fnmatch.fnmatchcase(end, miss_end))


def is_known(misses, unit, start, end):
    return any(matches(miss, unit, start, end) for miss in misses)


def main():
    if len(sys.argv) < 4:
        print(__doc__)
        return 2
    synth_dir = Path(sys.argv[1])
    misses = read_known_misses(Path(sys.argv[2]))
    tops = sys.argv[3:]
    errors = []
    notes = []
    rows = []

    for top in tops:
        summary_path = synth_dir / top / "summary.txt"
        if not summary_path.is_file():
            errors.append(f"{top}: no summary")
            continue
        summary = read_summary(summary_path)
        missing = [key for key in REQUIRED_KEYS if key not in summary]
        if missing or not summary["estimate_paths"] or not summary["paths"]:
            errors.append(f"{top}: summary lacks {' '.join(missing) or 'paths'}")
            continue

        seconds = "?"
        time_path = synth_dir / top / "time.txt"
        if time_path.is_file():
            seconds = time_path.read_text().split()[-1]

        # A miss of the whole beyond the worst path by module is judged on
        # the latest path that the whole timing names
        whole_slack = float(summary["whole_slack"])
        if whole_slack < 0:
            if "whole_path" not in summary:
                errors.append(f"{top}: the whole misses by {-whole_slack:.0f} ps on no named path")
                continue
            if whole_slack < min(summary["estimate_paths"])[0]:
                summary["estimate_paths"].append((whole_slack, *summary["whole_path"]))

        worst_slack, worst_start, worst_end = min(summary["estimate_paths"])
        unknown = sorted((slack, start, end)
                         for slack, start, end in summary["estimate_paths"]
                         if slack < 0 and not is_known(misses, top, start, end))
        if worst_slack >= 0:
            state = "met"
        elif unknown:
            state = "FAIL"
        else:
            state = "known miss"
        rows.append((top, worst_slack, float(summary["slack"]), float(summary["area"]),
                     summary["cells"], summary["macros"], seconds, state,
                     f"{worst_start} -> {worst_end}"))
        # The report is cut at a path count, so a listed miss is known to meet
        # only when the report reaches a path that meets
        failing = [(start, end) for slack, start, end in summary["estimate_paths"] if slack < 0]
        complete = len(failing) < len(summary["estimate_paths"])
        for miss in misses:
            if complete and miss[0] == top and not any(matches(miss, top, start, end)
                                                       for start, end in failing):
                notes.append(f"{top}: listed miss {miss[1]} -> {miss[2]} now meets")

        for slack, start, end in unknown[:ERRORS_PER_TOP]:
            errors.append(f"{top}: {start} -> {end} misses by {-slack:.0f} ps")
        if len(unknown) > ERRORS_PER_TOP:
            errors.append(f"{top}: {len(unknown) - ERRORS_PER_TOP} more paths miss")

    header = ("top", "slack ps", "timer ps", "area um2", "cells", "macros",
              "seconds", "state", "worst path")
    table = [header] + [tuple(f"{value:.0f}" if isinstance(value, float) else str(value)
                              for value in row) for row in rows]
    widths = [max(len(row[i]) for row in table) for i in range(len(header))]
    for row in table:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())

    for note in notes:
        print(f"note: {note}")
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

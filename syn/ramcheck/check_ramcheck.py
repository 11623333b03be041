#!/usr/bin/env python3
# =============================================================================
# check_ramcheck.py : RAM wrapper runs, both builds alike
# =============================================================================
"""Usage: check_ramcheck.py OUT_DIR "SIMULATORS" "SEEDS"

Every run of the behavioural build (OUT_DIR/rtl) and the synthesis build
(OUT_DIR/syn) must pass, and for each simulator and seed both must print the
same read signature for every shape."""

import re
import sys
from pathlib import Path

BUILDS = ("rtl", "syn")
SIGNATURE = re.compile(r"^SIGNATURE case (\d+) width (\d+) depth (\d+) checks (\d+) "
                       r"same_word (\d+) signature (\S+)$")


def read_run(out_dir, build, sim, seed):
    result_path = out_dir / build / "results" / f"ram_{build}.{sim}.s{seed}"
    log_path = out_dir / build / "logs" / f"ram_{build}.{sim}.s{seed}.log"
    if not result_path.is_file() or not log_path.is_file():
        return None, {}
    signatures = {}
    for line in log_path.read_text(errors="replace").splitlines():
        match = SIGNATURE.match(line.strip())
        if match:
            signatures[int(match.group(1))] = match.groups()[1:]
    return result_path.read_text().strip(), signatures


def main():
    if len(sys.argv) != 4:
        print(__doc__)
        return 2
    out_dir = Path(sys.argv[1])
    sims = sys.argv[2].split()
    seeds = sys.argv[3].replace(",", " ").split()
    errors = []
    rows = []
    if not sims or not seeds:
        errors.append("no simulator or no seed given")

    for sim in sims:
        for seed in seeds:
            runs = {build: read_run(out_dir, build, sim, seed) for build in BUILDS}
            for build, (result, signatures) in runs.items():
                if result != "PASS":
                    errors.append(f"{build} {sim} seed {seed}: {result or 'no result'}")
                if not signatures:
                    errors.append(f"{build} {sim} seed {seed}: no signature")
            reference = runs["rtl"][1]
            candidate = runs["syn"][1]
            for case in sorted(set(reference) | set(candidate)):
                same = case in reference and case in candidate and reference[case] == candidate[case]
                shape = (reference.get(case) or candidate.get(case))[:2]
                rows.append((sim, seed, str(case), f"{shape[0]}x{shape[1]}",
                             "same" if same else "DIFFERENT"))
                if not same:
                    errors.append(f"{sim} seed {seed} case {case}: signatures differ")

    header = ("simulator", "seed", "case", "width x depth", "signature")
    table = [header] + rows
    widths = [max(len(row[i]) for row in table) for i in range(len(header))]
    for row in table:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

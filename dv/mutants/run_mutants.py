#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each table row to a copy and run its test
# =============================================================================
"""Run every mutant of the table against its test and report the verdicts.

A row passes when its test fails on the mutant (killed), when it survives
and its note proves it equivalent ("equivalent: MODULE from FILELISTS",
proved again here from reset), or waives it ("waived: REASON"), or when
dv/known_issues.list names it (mutant.ID). A build error, a wall-clock
time-out, a line that is gone and a test that fails without the fault all
fail the run.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)
import draw  # noqa: E402

COPIED = ("rtl", "dv", "include", "tools")
MAX_WAIVED = 2
TIMEOUT_FACTOR = 10
TIMEOUT_LEAST = 120
ERROR_LIMIT = 20
PROOF_TIMEOUT = 600
EQUIVALENT = re.compile(r"^equivalent: (\w+) from (.+)$")

# Equivalence of the module holding the fault. Each side is read on its own,
# memories are mapped to logic and resets made synchronous, and the miter of
# the two is proved by property-directed reachability.
PROOF_SIDE = """read_slang -D SYNTHESIS {incdirs} {files} --top {top}
prep -top {top}
flatten
memory_map
opt_clean
async2sync
rename {top} {side}
write_rtlil {side}.il
"""

# Every register starts at zero in both copies and the reset is a free input,
# so the copies agree until the first reset and every run from a reset is
# covered. An undriven bit is tied low in both copies alike.
PROOF_MITER = """read_rtlil gold.il
read_rtlil gate.il
miter -equiv -flatten -ignore_gold_x gold gate miter
hierarchy -top miter
setundef -undriven -zero
setundef -init -zero
techmap
opt_clean
dffunmap
aigmap
opt_clean
write_aiger -zinit miter.aig
"""
PROOF_ENGINE = "read_aiger miter.aig; strash; pdr"
PROVED = "Property proved."

# -----------------------------------------------------------------------------
# Tests and rows
# -----------------------------------------------------------------------------

def read_tests():
    tests = {}
    for unit_dir in sorted(os.listdir(os.path.join(ROOT, "dv"))):
        base = os.path.join(ROOT, "dv", unit_dir)
        if not os.path.isdir(base):
            continue
        for sub in sorted(os.listdir(base)):
            path = os.path.join(base, sub, "tests.list")
            if not os.path.exists(path):
                continue
            with open(path) as handle:
                for raw in handle:
                    fields = raw.split()
                    if not fields or fields[0].startswith("#"):
                        continue
                    name, top, filelist, seeds = fields[:4]
                    tests[name] = {"top": top, "filelist": filelist,
                                   "seed": seeds.split(",")[0], "plusargs": fields[4:]}
    return tests


def plusargs_for(info, sim):
    """The test's plusargs in one simulator, without those of the other."""
    chosen = []
    for token in info["plusargs"]:
        prefix, _, rest = token.partition(":")
        if prefix in ("fourstate", "verilator"):
            if prefix == sim:
                chosen.append(rest)
        else:
            chosen.append(token)
    return chosen


def read_known():
    path = os.path.join(ROOT, "dv", "known_issues.list")
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        return {raw.split()[0] for raw in handle if raw.strip() and not raw.startswith("#")}


def locate(row):
    """Line number of the row's old text nearest its recorded line, or 0."""
    path = os.path.join(ROOT, row["file"])
    if not os.path.exists(path):
        return 0
    with open(path) as handle:
        lines = handle.read().split("\n")
    recorded = int(row["line"])
    found = [n for n, text in enumerate(lines, start=1)
             if draw.strip_comment(text).strip() == row["old"]]
    return min(found, key=lambda n: abs(n - recorded)) if found else 0


# -----------------------------------------------------------------------------
# One run in a copy
# -----------------------------------------------------------------------------

def run_copy(key, test, sim, info, work, timeout, change=None):
    """Copy the sources, apply change (path, line, new text), run the test."""
    folder = tempfile.mkdtemp(prefix=f"{key}.", dir=work)
    try:
        for name in COPIED:
            shutil.copytree(os.path.join(ROOT, name), os.path.join(folder, name),
                            symlinks=True)
        if change:
            path, number, new = change
            target = os.path.join(folder, path)
            with open(target) as handle:
                lines = handle.read().split("\n")
            indent = re.match(r"\s*", lines[number - 1]).group(0)
            lines[number - 1] = indent + new
            with open(target, "w") as handle:
                handle.write("\n".join(lines))
        env = dict(os.environ, SIM_TIMEOUT=str(timeout), SIM_ERROR_LIMIT=str(ERROR_LIMIT),
                   FOURSTATE_THREADS="1", VERILATOR_BUILD_JOBS="1", SIM_RUN="tools/run_sim")
        start = time.time()
        # Through bash, not by its own path: another thread's fork can still
        # hold this copy's script open for writing, and exec then fails busy
        subprocess.run(["bash", "tools/run_sim", sim, test, info["top"], info["filelist"], "out",
                        info["seed"]] + plusargs_for(info, sim), cwd=folder, env=env,
                       stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, check=False)
        seconds = time.time() - start
        stem = f"{test}.{sim}.s{info['seed']}"
        result_path = os.path.join(folder, "out", "results", stem)
        result = open(result_path).read().strip() if os.path.exists(result_path) else "FAIL build"
        log = os.path.join(folder, "out", "logs", stem + ".log")
        if os.path.exists(log):
            shutil.copy(log, os.path.join(work, "..", "logs", key + ".log"))
        return result, seconds
    finally:
        shutil.rmtree(folder, ignore_errors=True)


def read_filelist(folder, path, incdirs, files):
    with open(os.path.join(folder, path)) as handle:
        for raw in handle:
            entry = raw.strip()
            if entry.startswith("+incdir+"):
                incdirs.append(os.path.join(folder, entry[len("+incdir+"):]))
            elif entry.startswith("-f "):
                read_filelist(folder, entry[3:].strip(), incdirs, files)
            elif entry.endswith((".sv", ".v")):
                files.append(os.path.join(folder, entry))


def prove(row, work):
    """Prove the row's mutant equal to the design at its module's ports."""
    match = EQUIVALENT.match(row["note"])
    if not match:
        return "no proof named"
    top, lists = match.group(1), match.group(2).split()
    folder = tempfile.mkdtemp(prefix=f"{row['id']}.proof.", dir=work)
    try:
        for side in ("gold", "gate"):
            shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, side, "rtl"))
            incdirs, files = [], []
            for filelist in lists:
                read_filelist(os.path.join(folder, side), filelist, incdirs, files)
            with open(os.path.join(folder, side + ".ys"), "w") as handle:
                handle.write(PROOF_SIDE.format(side=side, top=top, files=" ".join(files),
                                               incdirs=" ".join("-I " + d for d in incdirs)))
        target = os.path.join(folder, "gate", row["file"])
        with open(target) as handle:
            lines = handle.read().split("\n")
        indent = re.match(r"\s*", lines[row["now"] - 1]).group(0)
        lines[row["now"] - 1] = indent + row["new"]
        with open(target, "w") as handle:
            handle.write("\n".join(lines))
        with open(os.path.join(folder, "miter.ys"), "w") as handle:
            handle.write(PROOF_MITER)

        # Any step that fails or runs out of time leaves the row unproved
        log = os.path.join(work, "..", "logs", row["id"] + ".proof.log")
        steps = [["yosys", "-q", "gold.ys"], ["yosys", "-q", "gate.ys"],
                 ["yosys", "-q", "miter.ys"], ["yosys-abc", "-c", PROOF_ENGINE]]
        deadline = time.time() + PROOF_TIMEOUT
        with open(log, "w") as handle:
            for step in steps:
                left = int(deadline - time.time())
                if left <= 0:
                    return "not proved (time limit)"
                handle.write("$ " + " ".join(step) + "\n")
                handle.flush()
                done = subprocess.run(["timeout", str(left)] + step, cwd=folder, stdout=handle,
                                      stderr=subprocess.STDOUT, check=False)
                if done.returncode != 0:
                    return f"not proved ({step[0]} exit {done.returncode})"
        with open(log) as handle:
            return "proved" if PROVED in handle.read() else "not proved (no proof found)"
    finally:
        shutil.rmtree(folder, ignore_errors=True)


def verdict(row, result, proof, known):
    """Verdict of a mutant and whether it passes."""
    if result == "PASS":
        if row["note"].startswith("equivalent"):
            return f"survived, equivalent {proof}", proof == "proved"
        if row["note"].startswith("waived"):
            return "survived, waived", True
        if f"mutant.{row['id']}" in known:
            return "survived, listed", True
        return "SURVIVED", False
    if result == "FAIL build":
        return "NO BUILD (remove the row and draw again)", False
    if result == "FAIL timeout":
        return "TIMEOUT (no kill)", False
    return "killed", True


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", help="output folder")
    parser.add_argument("jobs", type=int, nargs="?", default=os.cpu_count())
    parser.add_argument("--only", default="", help="comma-separated row IDs")
    parser.add_argument("--try", dest="trial", default="",
                        help="comma-separated tests to run each row against instead")
    args = parser.parse_args()

    os.chdir(ROOT)
    build = os.path.abspath(args.build)
    work = os.path.join(build, "work")
    shutil.rmtree(build, ignore_errors=True)
    os.makedirs(work)
    os.makedirs(os.path.join(build, "logs"))

    rows = draw.read_table()
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    tests = read_tests()
    known = read_known()
    if not rows:
        print("mutants: the table has no rows")
        return 1
    waived = sum(1 for row in draw.read_table() if row["note"].startswith("waived"))

    # Each row's line in today's files
    problems = []
    for row in rows:
        row["now"] = locate(row)
        if not row["now"]:
            problems.append(f"{row['id']}: line gone from {row['file']}")
        if row["test"] not in tests:
            problems.append(f"{row['id']}: test {row['test']} is not registered")

    # Search for the test that catches a row, without verdicts
    if args.trial:
        trials = [(row, name) for row in rows if row["now"]
                  for name in args.trial.split(",") if name in tests]
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            found = pool.map(lambda pair: run_copy(
                f"{pair[0]['id']}.{pair[1]}", pair[1], pair[0]["sim"], tests[pair[1]], work,
                600, (pair[0]["file"], pair[0]["now"], pair[0]["new"])), trials)
            for (row, name), (result, seconds) in zip(trials, found):
                print(f"{row['id']:4s} {name:24s} {result:12s} {seconds:6.1f} s")
        shutil.rmtree(work, ignore_errors=True)
        return 0

    # Every test without its fault first, which also sets the time limit
    pairs = sorted({(row["test"], row["sim"]) for row in rows if row["test"] in tests})
    start = time.time()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        plain = dict(zip(pairs, pool.map(
            lambda pair: run_copy(f"plain.{pair[0]}", pair[0], pair[1], tests[pair[0]], work,
                                  900), pairs)))
    for pair, (result, seconds) in plain.items():
        print(f"{'plain':5s} {pair[0]:20s} {pair[1]:10s} {result:12s} {seconds:6.1f} s")
        if result != "PASS":
            problems.append(f"test {pair[0]} fails without a fault ({result})")

    def one(row):
        if not row["now"] or (row["test"], row["sim"]) not in plain:
            return "not run", 0.0
        limit = max(TIMEOUT_LEAST, int(TIMEOUT_FACTOR * plain[(row["test"], row["sim"])][1]))
        return run_copy(row["id"], row["test"], row["sim"], tests[row["test"]], work, limit,
                        (row["file"], row["now"], row["new"]))

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        proving = {row["id"]: pool.submit(prove, row, work) for row in rows
                   if row["now"] and row["note"].startswith("equivalent")}
        outcomes = list(pool.map(one, rows))
        proofs = {key: future.result() for key, future in proving.items()}

    # Report
    passed = 0
    lines = ["# ID\tUNIT\tCLASS\tTEST\tSIM\tRESULT\tSECONDS\tVERDICT"]
    for row, (result, seconds) in zip(rows, outcomes):
        if result == "not run":
            text, good = "NOT RUN", False
        else:
            text, good = verdict(row, result, proofs.get(row["id"], ""), known)
        passed += good
        print(f"{row['id']:4s} {row['unit']:8s} {row['class']:8s} {row['operator']:12s}"
              f" {row['test']:16s} {seconds:6.1f} s  {text}")
        lines.append("\t".join([row["id"], row["unit"], row["class"], row["test"], row["sim"],
                                result, f"{seconds:.1f}", text]))
    with open(os.path.join(build, "results.tsv"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    if waived > MAX_WAIVED:
        problems.append(f"{waived} rows waived, at most {MAX_WAIVED} may be")
    for problem in problems:
        print(f"mutants: {problem}")
    print(f"mutants: {passed} of {len(rows)} rows killed, waived or listed,"
          f" {time.time() - start:.0f} s")
    shutil.rmtree(work, ignore_errors=True)
    return 0 if passed == len(rows) and not problems else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and faults into the table
# =============================================================================
"""Add rows to the mutant table until every landed unit holds its share.

Existing rows are never changed or redrawn. A unit whose test column in
units.list is "-" has not landed: its share is reserved and drawn once the
column names its test.
"""

import argparse
import glob
import os
import re
import subprocess
import sys

TOTAL = 30
CONTROL = 15
HERE = os.path.dirname(os.path.abspath(__file__))
TABLE = os.path.join(HERE, "mutants.tsv")
UNITS = os.path.join(HERE, "units.list")
COLUMNS = ["id", "unit", "class", "operator", "file", "line", "test", "sim",
           "old", "new", "note"]

# -----------------------------------------------------------------------------
# Line filters
# -----------------------------------------------------------------------------

SKIP = re.compile(
    r"^\s*(input|output|inout|logic|wire|localparam|parameter|typedef|import"
    r"|module|endmodule|function|endfunction|genvar|for\s*\(|\.\w+\s*\(|`|\)"
    r"|begin|end\b|else\s*(begin)?$|always|unique|default\s*:\s*(begin)?$"
    r"|case|endcase|\$|return\b)")
CONTROL_NAME = re.compile(
    r"(valid|ready|_en\b|_en_|enable|state|count|cnt|credit|ptr|full|empty"
    r"|grant|gnt|req|busy|stall|active|run|pop|push|fire|take|hit|match"
    r"|sel|room|pend|done|lock|err|wait|hold|load|advance|flush|kill"
    r"|clear|owe|free|alloc|retry|last|first|win|ack|timer|idle|tick|age"
    r"|head|tail|outstanding|landed|held|attempt|ops_|rr_)", re.I)
ENABLE_NAME = re.compile(
    r"(_en|enable|ready|pop|push|advance|load|we|take|fire|clear)$", re.I)
LHS = re.compile(r"^\s*(?:assign\s+)?([A-Za-z_][\w\.]*)\s*(?:\[[^=]*\])?\s*(<=|=|\|=|&=)")
IF_COND = re.compile(r"\bif\s*\(")
PROPERTY = re.compile(r"\b(assert|assume|cover|property|sequence)\b")
RESET_IF = re.compile(r"\bif\s*\(\s*!\s*rst_ni\s*\)")


def bracket_depths(text):
    """Depth of square brackets at each character."""
    depth, out = 0, []
    for ch in text:
        if ch == "[":
            depth += 1
        out.append(depth)
        if ch == "]":
            depth -= 1
    return out


def assign_end(text):
    """Index just past the assignment operator of a statement, or 0."""
    match = LHS.match(text)
    return match.end() if match else 0


# -----------------------------------------------------------------------------
# Fault operators: each yields (operator, new line) for every place it applies
# -----------------------------------------------------------------------------

def op_invert_if(text, ctx):
    match = IF_COND.search(text)
    if not match or ctx["reset_if"]:
        return
    start = match.end()
    depth = 1
    for pos in range(start, len(text)):
        if text[pos] == "(":
            depth += 1
        elif text[pos] == ")":
            depth -= 1
            if depth == 0:
                cond = text[start:pos]
                yield text[:start] + "!(" + cond + ")" + text[pos:]
                return


def swap_tokens(text, pattern, table, skip_brackets=False, after_assign=True):
    depths = bracket_depths(text)
    begin = assign_end(text) if after_assign else 0
    for match in re.finditer(pattern, text):
        if match.start() < begin:
            continue
        if skip_brackets and depths[match.start()] > 0:
            continue
        yield text[:match.start()] + table[match.group(0)] + text[match.end():]


def op_and_or(text, ctx):
    yield from swap_tokens(text, r"&&|\|\|", {"&&": "||", "||": "&&"})


def op_eq_ne(text, ctx):
    yield from swap_tokens(text, r"==|!=", {"==": "!=", "!=": "=="})


def op_lt_le(text, ctx):
    table = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    pattern = r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])"
    yield from swap_tokens(text, pattern, table, skip_brackets=True)


def op_inc_dec(text, ctx):
    table = {"+": "-", "-": "+"}
    depths = bracket_depths(text)
    begin = assign_end(text)
    one = r"([+-])(\s*)(\d*'[bdh]1|1|\w+'\(1\))\b"
    for match in re.finditer(one, text):
        if match.start() < begin or depths[match.start()] > 0:
            continue
        if re.match(r"\s*\)'", text[match.end():]):
            continue
        sign = table[match.group(1)]
        yield text[:match.start()] + sign + text[match.start() + 1:]


def op_reset_flip(text, ctx):
    if not ctx["in_reset"]:
        return
    table = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}
    for match in re.finditer(r"<=\s*(1'b[01]|'[01])\s*;", text):
        value = match.group(1)
        yield text[:match.start(1)] + table[value] + text[match.end(1):]


def op_stuck_enable(text, ctx):
    match = re.match(r"^(\s*(?:assign\s+)?)([A-Za-z_]\w*)(\s*=\s*)(.+);\s*$", text)
    if not match or ctx["in_reset"]:
        return
    name, value = match.group(2), match.group(4).strip()
    if ENABLE_NAME.search(name) and value not in ("1'b1", "'1"):
        yield match.group(1) + name + match.group(3) + "1'b1;"


def op_ternary_swap(text, ctx):
    if text.count("?") != 1:
        return
    match = re.search(r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*;\s*$", text)
    if not match or "[" in match.group(0):
        return
    first, second = match.group(1), match.group(2)
    if first == second or any(part.count("(") != part.count(")") for part in (first, second)):
        return
    yield (text[:match.start(1)] + second + text[match.end(1):match.start(2)]
           + first + text[match.end(2):])


def op_bit_and_or(text, ctx):
    yield from swap_tokens(text, r"(?<![&|])[&|](?![&|=-])", {"&": "|", "|": "&"},
                           skip_brackets=True)


def op_xor_or(text, ctx):
    yield from swap_tokens(text, r"(?<!~)\^(?!~)", {"^": "|"}, skip_brackets=True)


def op_drop_not(text, ctx):
    begin = assign_end(text)
    for match in re.finditer(r"[!~](?!=)", text):
        if match.start() < begin and not IF_COND.search(text):
            continue
        if "rst_ni" in text[match.start():match.start() + 10]:
            continue
        yield text[:match.start()] + text[match.end():]


DATA_OPERATORS = ("ternary_swap", "bit_and_or", "xor_or", "drop_not", "inc_dec")

OPERATORS = [
    ("invert_if", op_invert_if),
    ("and_or", op_and_or),
    ("eq_ne", op_eq_ne),
    ("lt_le", op_lt_le),
    ("inc_dec", op_inc_dec),
    ("reset_flip", op_reset_flip),
    ("stuck_enable", op_stuck_enable),
    ("ternary_swap", op_ternary_swap),
    ("bit_and_or", op_bit_and_or),
    ("xor_or", op_xor_or),
    ("drop_not", op_drop_not),
]

# -----------------------------------------------------------------------------
# Candidate lines of a file
# -----------------------------------------------------------------------------

def strip_comment(text):
    pos = text.find("//")
    return text if pos < 0 else text[:pos].rstrip()


def candidates(path):
    """Yield (line number, class, text, faults) for each line a fault applies to."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    in_reset = False
    reset_depth = 0
    macro_depth = 0
    for number, raw in enumerate(lines, start=1):
        text = strip_comment(raw)
        stripped = text.strip()

        # Assertions, assertion macros and their continuation lines
        if macro_depth > 0 or stripped.startswith("`") or PROPERTY.search(text):
            macro_depth += text.count("(") - text.count(")")
            macro_depth = max(macro_depth, 0)
            continue

        # Reset branch of a register process
        ctx = {"in_reset": in_reset, "reset_if": bool(RESET_IF.search(text))}
        if ctx["reset_if"]:
            in_reset = True
            reset_depth = 0
        elif in_reset:
            reset_depth += len(re.findall(r"\bbegin\b", text))
            reset_depth -= len(re.findall(r"\bend\b", text))
            if reset_depth < 0:
                in_reset = False

        if not stripped or raw.strip().startswith("//") or raw.strip().startswith("*"):
            continue
        if SKIP.match(text) and not IF_COND.search(text):
            continue
        if raw.rstrip() != text:
            continue

        faults = []
        for name, operator in OPERATORS:
            for new in operator(text, ctx):
                if new != text:
                    faults.append((name, new))
        if not faults:
            continue
        faults = [(name, new) for name, new in faults
                  if not (ctx["in_reset"] and name != "reset_flip")]
        if not faults:
            continue

        # Datapath: a data operator on a line that is neither a condition
        # nor a control signal, and only data faults are drawn for it
        lhs = LHS.match(text)
        if lhs and lhs.group(1).startswith("unused"):
            continue
        data_faults = [(name, new) for name, new in faults if name in DATA_OPERATORS
                       and not (name == "drop_not" and "~" not in text)]
        is_control = (IF_COND.search(text) or ctx["in_reset"] or not data_faults
                      or (lhs and CONTROL_NAME.search(lhs.group(1))))
        if not is_control:
            faults = data_faults
        yield number, "control" if is_control else "data", text, faults


# -----------------------------------------------------------------------------
# Units, table and shares
# -----------------------------------------------------------------------------

def read_units():
    """Units in file order, each with its file groups and fixed share."""
    units = {}
    with open(UNITS) as handle:
        for raw in handle:
            fields = raw.split()
            if not fields or fields[0].startswith("#"):
                continue
            unit, share, control, test, sim = fields[:5]
            entry = units.setdefault(unit, {"groups": [], "landed": test != "-",
                                            "share": share, "control": control})
            entry["groups"].append((test, sim, fields[5:]))
    return units


def write_units(units):
    """Rewrite units.list with the shares fixed by this draw."""
    with open(UNITS) as handle:
        lines = handle.read().split("\n")
    out = []
    for raw in lines:
        fields = raw.split()
        if fields and not fields[0].startswith("#"):
            entry = units[fields[0]]
            fields[1], fields[2] = entry["share"], entry["control"]
            raw = (f"{fields[0]:10s} {fields[1]:6s} {fields[2]:8s} {fields[3]:15s}"
                   f" {fields[4]:6s} " + " ".join(fields[5:]))
        out.append(raw)
    with open(UNITS, "w") as handle:
        handle.write("\n".join(out))


def unit_files(groups):
    files = []
    for test, sim, patterns in groups:
        for pattern in patterns:
            for path in sorted(glob.glob(pattern)):
                if not path.endswith("_pkg.sv") and path not in [f for f, _, _ in files]:
                    files.append((path, test, sim))
    return files


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for raw in handle:
            if raw.startswith("#") or not raw.strip():
                continue
            fields = raw.rstrip("\n").split("\t")
            fields += [""] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def split_shares(total, sizes, least=1):
    """Largest-remainder shares of total, at least least each."""
    if not sizes:
        return {}
    shares = {name: least for name in sizes}
    left = total - least * len(sizes)
    whole = sum(sizes.values())
    exact = {name: left * size / whole for name, size in sizes.items()}
    for name in sizes:
        shares[name] += int(exact[name])
    rest = total - sum(shares.values())
    order = sorted(sizes, key=lambda name: exact[name] - int(exact[name]), reverse=True)
    for name in order[:rest]:
        shares[name] += 1
    return shares


def shuf(items, count):
    """Draw count items with the system's shuf."""
    if count <= 0 or not items:
        return []
    text = "".join(item + "\n" for item in items)
    out = subprocess.run(["shuf", "-n", str(count)], input=text, capture_output=True,
                         text=True, check=True).stdout
    return [line for line in out.split("\n") if line]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dry-run", action="store_true", help="print the shares only")
    args = parser.parse_args()

    os.chdir(os.path.join(HERE, "..", ".."))
    units = read_units()
    rows = read_table()

    # Logic lines of each unit; one not landed counts as the mean landed one
    pool = {}
    sizes = {}
    for unit, entry in units.items():
        pool[unit] = []
        for path, test, sim in unit_files(entry["groups"]):
            for number, kind, text, faults in candidates(path):
                pool[unit].append((path, number, kind, text, faults, test, sim))
        sizes[unit] = len(pool[unit])
    written = [size for unit, size in sizes.items() if units[unit]["landed"] and size]
    mean = sum(written) // max(len(written), 1)
    for unit in units:
        if not units[unit]["landed"]:
            sizes[unit] = mean

    # Shares are fixed when a unit lands, out of what earlier units left
    open_units = {u: sizes[u] for u in units if units[u]["share"] == "-"}
    landing = [u for u in open_units if units[u]["landed"]]
    if landing:
        fixed = [units[u] for u in units if units[u]["share"] != "-"]
        shares = split_shares(TOTAL - sum(int(e["share"]) for e in fixed), open_units)
        controls = {u: shares[u] // 2 for u in shares}
        extra = CONTROL - sum(int(e["control"]) for e in fixed) - sum(controls.values())
        odd = [u for u in shares if shares[u] % 2]
        for unit in (odd[0::2] + odd[1::2])[:max(extra, 0)]:
            controls[unit] += 1
        for unit in landing:
            units[unit]["share"] = str(shares[unit])
            units[unit]["control"] = str(min(controls[unit], shares[unit]))
        if not args.dry_run:
            write_units(units)

    for unit in units:
        have = sum(1 for row in rows if row["unit"] == unit)
        state = "landed" if units[unit]["landed"] else "pending"
        print(f"{unit:10s} {state:8s} logic lines {sizes[unit]:5d}"
              f"  share {units[unit]['share']:>2s} (control {units[unit]['control']:>2s})"
              f"  in table {have}")
    if args.dry_run:
        return 0

    # Draw the missing rows of each landed unit
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    used = {(row["file"], row["line"]) for row in rows}
    added = []
    for unit in units:
        if not units[unit]["landed"]:
            continue
        for kind in ("control", "data"):
            share, control = int(units[unit]["share"]), int(units[unit]["control"])
            want = control if kind == "control" else share - control
            have = sum(1 for row in rows + added if row["unit"] == unit and row["class"] == kind)
            keys = [f"{path}:{number}" for path, number, k, *_ in pool[unit]
                    if k == kind and (path, str(number)) not in used]
            for key in shuf(keys, want - have):
                path, number = key.rsplit(":", 1)
                entry = next(e for e in pool[unit] if e[0] == path and str(e[1]) == number)
                _, _, _, text, faults, test, sim = entry
                names = sorted({name for name, _ in faults},
                               key=[n for n, _ in OPERATORS].index)
                name = shuf(names, 1)[0]
                choices = [new for n, new in faults if n == name]
                new = choices[int(shuf([str(i) for i in range(len(choices))], 1)[0])]
                added.append({"id": f"M{next_id:02d}", "unit": unit, "class": kind,
                              "operator": name, "file": path, "line": number,
                              "test": test, "sim": sim, "old": text.strip(),
                              "new": new.strip(), "note": ""})
                used.add((path, number))
                next_id += 1

    if not added:
        print("no rows to add")
        return 0
    header = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if header:
            handle.write("# " + "\t".join(c.upper() for c in COLUMNS) + "\n")
        for row in added:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")
    for row in added:
        print(f"{row['id']} {row['unit']:8s} {row['class']:8s} {row['operator']:12s}"
              f" {row['file']}:{row['line']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

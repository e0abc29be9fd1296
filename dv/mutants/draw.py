#!/usr/bin/env python3
"""Mutant draw"""

# A line is eligible when it starts a statement (an if, an assignment or a port
# connection, never a loop header or a declaration of a port or parameter) and at
# least one operator of OPERATORS applies to it. A line is control when it is an if
# condition, or when the name it drives (or the port it connects) contains one of
# CONTROL_WORDS once its _reg or _next suffix is removed. Every other line is data.
#
# The candidates are listed in file and line order and shuffled once by shuf with
# the committed random source. The shuffled list is walked from the top, taking a
# line while its class has fewer than 15 live rows and its unit fewer than 3. Each
# line's operator is the applicable one at index crc32(file:text) modulo their count,
# where stuck-at is applicable only if no other operator is, and never to a named
# constant, whose value may already be the stuck one. Conditions on the reset
# alone and the assignments in their branch are left out, because every test kills the
# first and most reset values of datapath registers are never observed.
# The random source first held 8 KiB from /dev/urandom, made with head -c 8192. When
# the candidate list outgrew it, 24 KiB more were appended with head -c 24576, and
# shuf reads the source from its start, so a draw that fitted in the first 8 KiB
# gives the same order from the longer file.
#
# A later draw keeps every row and only adds rows, so run it after removing a row
# that does not build or whose line is gone. It reads the RTL of the commit that
# adds its rows, so deleting those rows from that commit's table and running the
# script there gives them back. New rows take ids above every id ever given.

import re
import subprocess
import sys
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
RANDOM_SOURCE = ROOT / "dv/mutants/random.bin"
COLUMNS = ["id", "file", "line", "old", "new", "unit", "class", "test", "result"]
HEADER = (
    "# Deliberate test bugs. Each row is planted in a copy of rtl/ under build/mutants/ID/ by\n"
    "# dv/mutants/run.py and never in rtl/ itself. Rows are drawn by dv/mutants/draw.py. The\n"
    "# test column names the test that must catch the row, and the runner runs that test alone.\n"
)
PER_CLASS = 15
PER_UNIT = 3

# Ids of rows that left the table, never given to a new row
RETIRED = ["m04", "m09", "m13", "m15", "m19", "m31"]

# Unit benches and the test expected to catch a mutant unless a row names another
BENCH = {
    "host": "unit_host.test_config_random",
    "mpu": "unit_mpu.test_window_faults",
    "marb": "unit_marb.test_random_traffic",
    "rob": "unit_rob.test_random_interleave",
    "cmd": "unit_cmd.test_work_units",
    "edge": "unit_edge.test_gcn_layer",
    "gather": "unit_gather.test_hits_within_interval",
    "agg": "agg.test_random_layers",
    "pipe": "pipe.test_rows_random",
    "comb": "comb_unit.test_random",
    "post": "post_unit.test_random",
}

CONTROL_WORDS = {
    "valid", "ready", "vld", "rdy", "state", "count", "cnt", "ptr", "credit", "deficit",
    "kill", "idle", "fault", "err", "error", "en", "enable", "grant", "gnt", "last",
    "busy", "done", "full", "empty", "take", "alloc", "free", "ok", "drop", "hit", "sel",
    "start", "stop", "irq", "open", "abort", "pend", "pending", "wait", "stall", "push",
    "pop", "we", "re", "rr", "go", "fire", "accept", "quiesce", "flush", "age", "lock",
    "sent", "active", "first",
}

# Operand of a sum and a constant one
OPERAND = r"[A-Za-z_`][\w`]*(?:\[[^\]]*\])*"
ONE = r"(?:\d+'[dDbBhH]0*1|1)\b(?!')"


def flip_constant(match):
    """Flip the lowest bit of a sized constant."""
    width, base, digits = match.group(1), match.group(2), match.group(3).replace("_", "")
    if base in "bB":
        digits = digits[:-1] + ("1" if digits[-1] == "0" else "0")
    elif base in "dD":
        digits = str(int(digits) ^ 1)
    else:
        flipped = format(int(digits[-1], 16) ^ 1, "x")
        digits = digits[:-1] + (flipped.upper() if digits[-1].isupper() else flipped)
    return f"{width}'{base}{digits}"


def outside_brackets(pattern):
    """Match pattern only outside bit ranges, indices and replication counts."""
    def replace(text, replacement):
        for match in re.finditer(pattern, text):
            before = text[:match.start()]
            opened = []
            for index, char in enumerate(before):
                if char == "(":
                    opened.append(index)
                elif char == ")" and opened:
                    opened.pop()
            in_count = bool(opened) and before[:opened[-1]].rstrip().endswith("{")
            if before.count("[") == before.count("]") and not in_count:
                return text[:match.start()] + replacement + text[match.end():]
        return text
    return replace


def constant_value(text):
    """Value of a constant made of one repeated bit, or None."""
    text = re.sub(r"\s", "", text)
    match = re.fullmatch(r"\{[\w`()*+-]+\{1'b([01])\}\}|\d*'[bdh]0*([01])|([01])", text)
    if not match:
        return None
    return next(group for group in match.groups() if group is not None)


# Each operator rewrites the first match in the line's expression
OPERATORS = [
    ("invert a condition", None, None),
    ("== to !=", r"==", "!="),
    ("!= to ==", r"!=", "=="),
    ("&& to ||", r"&&", "||"),
    ("|| to &&", r"\|\|", "&&"),
    ("< to <=", r"(?<![<=])<(?![<=])", "<="),
    ("<= to <", r"<=", "<"),
    ("> to >=", r"(?<![>=])>(?![>=])", ">="),
    (">= to >", r">=", ">"),
    ("+1 to -1", outside_brackets(r"\+(?=\s*" + ONE + ")"), "-"),
    ("-1 to +1", outside_brackets(r"-(?=\s*" + ONE + ")"), "+"),
    ("drop a term of a sum", r"\s*\+\s*(?!\s*" + ONE + ")" + OPERAND, ""),
    ("swap a constant bit", r"(\d+)'([bBdDhH])([0-9a-fA-F_]+)\b", flip_constant),
    ("drop a negation", r"[!~](?!=)", ""),
    ("stuck-at 0", None, None),
    ("stuck-at 1", None, None),
]


def matching_paren(text, start):
    """Index of the parenthesis closing the one at start."""
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return index
    return -1


def parse(code):
    """Return (kind, target, expression start, expression end) of a statement line."""
    match = re.match(r"(?:end\s+)?(?:else\s+)?if\s*\(", code)
    if match:
        close = matching_paren(code, match.end() - 1)
        if close < 0 or re.fullmatch(r"!?\s*rst_n", code[match.end():close].strip()):
            return None
        return "if", None, match.end(), close
    if re.match(r"(for|input|output|inout|parameter|localparam|module|function|case|casez)\b", code):
        return None
    match = re.match(r"\.(\w+)\s*\((.*)\)\s*,?$", code)
    if match:
        return "port", match.group(1), match.start(2), match.end(2)
    match = re.match(r"(?:assign\s+|wire\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)(\{[^}]*\}|\w+)(?:\[[^\]]*\])*\s*=(?!=)\s*", code)
    if not match:
        match = re.match(r"(\{[^}]*\}|[A-Za-z_]\w*)(?:\[[^\]]*\])*\s*(?:<=|=(?!=))\s*", code)
    if match:
        end = len(code) - 1 if code.endswith(";") else len(code)
        return "assign", match.group(1).strip("{}").split(",")[0].strip(), match.end(), end
    return None


def is_control(kind, target):
    if kind == "if":
        return True
    name = re.sub(r"_(reg|next)$", "", target)
    return bool(CONTROL_WORDS & set(name.lower().split("_")))


def mutations(code, kind, start, end, control):
    """Return every (operator, new code) that applies to a statement."""
    found = []
    expression = code[start:end]
    for name, pattern, replacement in OPERATORS:
        new = None
        if name == "invert a condition":
            if kind == "if":
                new = code[:start] + "!(" + expression + ")" + code[end:]
        elif name.startswith("stuck-at"):
            if kind == "assign" and code.endswith(";") and (control or name == "stuck-at 0"):
                named = re.fullmatch(r"`?[A-Z][A-Z0-9_]*", expression.strip())
                if constant_value(expression) != name[-1] and not named:
                    new = code[:start] + "1'b" + name[-1] + code[end:]
        elif name == "drop a negation" and kind == "if":
            continue
        elif callable(pattern):
            changed = pattern(expression, replacement)
            if changed != expression:
                new = code[:start] + changed + code[end:]
        else:
            changed = re.sub(pattern, replacement, expression, count=1)
            if changed != expression:
                new = code[:start] + changed + code[end:]
        if new is not None:
            found.append((name, new))
    return found


def candidates():
    """Yield (file, line, text, unit, class, operator, new text) for every eligible line."""
    for unit in BENCH:
        for path in sorted((ROOT / "rtl").glob(f"bw_{unit}*.v")):
            depth = 0
            reset_depth = None
            for number, line in enumerate(path.read_text().splitlines(), 1):
                code = line.split("//")[0].strip()
                closes = len(re.findall(r"\bend\b", code))
                if re.match(r"if\s*\(\s*!\s*rst_n\s*\)\s*begin", code):
                    reset_depth = depth
                elif reset_depth is not None and depth - closes <= reset_depth:
                    reset_depth = None
                depth += len(re.findall(r"\bbegin\b", code)) - closes
                if reset_depth is not None:
                    continue
                statement = parse(code) if code else None
                if statement is None:
                    continue
                kind, target, start, end = statement
                control = is_control(kind, target)
                found = mutations(code, kind, start, end, control)
                if any(not name.startswith("stuck-at") for name, _ in found):
                    found = [f for f in found if not f[0].startswith("stuck-at")]
                if not found:
                    continue
                name, new = found[zlib.crc32(f"{path.name}:{code}".encode()) % len(found)]
                yield (f"rtl/{path.name}", number, code, unit,
                       "control" if control else "data", name, new)


def read_table():
    if not TABLE.exists():
        return []
    lines = [l for l in TABLE.read_text().splitlines() if l and not l.startswith("#")]
    return [dict(zip(COLUMNS, l.split("\t"))) for l in lines[1:]]


def write_table(rows):
    body = "\t".join(COLUMNS) + "\n"
    body += "".join("\t".join(str(row[c]) for c in COLUMNS) + "\n" for row in rows)
    TABLE.write_text(HEADER + body)


def draw_new_logic(spans, count):
    """Add count rows, half of them control, on the lines of spans (file, first, last).

    A redesign whose lines the main draw did not reach gets rows of its own this way, walked
    in the same shuffled order, with no limit per unit.
    """
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [c for c in candidates()
            if any(c[0] == path and first <= c[1] <= last for path, first, last in spans)]
    print(f"draw: {len(pool)} eligible lines in the new logic, "
          f"{sum(c[4] == 'control' for c in pool)} of them control")
    listing = "".join(f"{index}\n" for index in range(len(pool)))
    order = subprocess.run(["shuf", f"--random-source={RANDOM_SOURCE}"], input=listing,
                           capture_output=True, text=True, check=True).stdout.split()
    limit = {"control": count // 2, "data": count - count // 2}
    added = {"control": 0, "data": 0}
    next_id = max([int(row["id"][1:]) for row in rows] + [int(i[1:]) for i in RETIRED]) + 1
    for index in order:
        path, number, code, unit, kind, operator, new = pool[int(index)]
        if (path, code) in taken or added[kind] >= limit[kind]:
            continue
        row = {"id": f"m{next_id:02d}", "file": path, "line": number, "old": code, "new": new,
               "unit": unit, "class": kind, "test": BENCH[unit], "result": "not run"}
        rows.append(row)
        taken.add((path, code))
        added[kind] += 1
        next_id += 1
        print(f"draw: {row['id']} {path}:{number} {kind}, {operator}")
    if added != limit:
        print(f"draw: only {added} of {limit} rows found in the new logic")
        return 1
    write_table(rows)
    print(f"draw: wrote {len(rows)} rows to {TABLE.relative_to(ROOT)}")
    return 0


def main():
    # draw.py --new FILE:FIRST-LAST ... --count N draws rows on a redesign's lines only
    if len(sys.argv) > 1 and sys.argv[1] == "--new":
        arguments = sys.argv[2:]
        count = int(arguments[arguments.index("--count") + 1])
        spans = []
        for span in arguments[:arguments.index("--count")]:
            path, lines = span.split(":")
            first, last = lines.split("-")
            spans.append((path, int(first), int(last)))
        return draw_new_logic(spans, count)
    # With --files F... --rows N, the draw takes N lines of the named files alone, past the
    # class and unit limits, for a unit whose logic was rebuilt after its share was drawn.
    only = None
    extra = 0
    if "--files" in sys.argv:
        at = sys.argv.index("--files")
        only = []
        for argument in sys.argv[at + 1:]:
            if argument.startswith("--"):
                break
            only.append(argument)
        extra = int(sys.argv[sys.argv.index("--rows") + 1])
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    per_class = {"control": 0, "data": 0}
    per_unit = {unit: 0 for unit in BENCH}
    for row in rows:
        per_class[row["class"]] += 1
        per_unit[row["unit"]] += 1
    print(f"draw: {len(rows)} rows in the table")

    # List the candidates and shuffle them once
    pool = [c for c in candidates() if only is None or c[0] in only]
    print(f"draw: {len(pool)} eligible lines, "
          f"{sum(c[4] == 'control' for c in pool)} of them control")
    listing = "".join(f"{index}\n" for index in range(len(pool)))
    order = subprocess.run(["shuf", f"--random-source={RANDOM_SOURCE}"], input=listing,
                           capture_output=True, text=True, check=True).stdout.split()

    # Take lines until each class is full
    next_id = max([int(row["id"][1:]) for row in rows] + [int(i[1:]) for i in RETIRED]) + 1
    for index in order:
        path, number, code, unit, kind, operator, new = pool[int(index)]
        if only is not None:
            if (path, code) in taken or extra == 0:
                continue
            extra -= 1
        elif (path, code) in taken or per_class[kind] >= PER_CLASS or per_unit[unit] >= PER_UNIT:
            continue
        row = {"id": f"m{next_id:02d}", "file": path, "line": number, "old": code, "new": new,
               "unit": unit, "class": kind, "test": BENCH[unit], "result": "not run"}
        rows.append(row)
        taken.add((path, code))
        per_class[kind] += 1
        per_unit[unit] += 1
        next_id += 1
        print(f"draw: {row['id']} {path}:{number} {kind}, {operator}")
    if only is not None and extra:
        print("draw: not enough eligible lines in the named files")
        return 1
    if only is None and min(per_class.values()) < PER_CLASS:
        print("draw: not enough eligible lines to fill both classes")
        return 1
    write_table(rows)
    print(f"draw: wrote {len(rows)} rows to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

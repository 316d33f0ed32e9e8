#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant check and append them to the table.

usage: scripts/draw_mutants.py UNIT.. [--seed N]
       scripts/draw_mutants.py --batch N [--exclude FILE].. [--add FILE=UNIT:TEST,..]..
                               [--only FILE].. [--class control|data] [--seed N]
       scripts/draw_mutants.py --remove ID "no build"|"line gone"

A draw tops a unit up to its share, so once the share is drawn it adds rows
only in place of removed ones. A batch adds N rows across the files of every
unit, each row going to the file with the fewest live rows, so files without
rows are drawn first. With --only a batch is drawn across the named files
alone. Existing rows are never rewritten, except that --remove marks one as
removed.
"""

import argparse
import hashlib
import json
import os
import re
import subprocess
import sys
import tempfile

SEED = 7321
TABLE = "dv/mutants/mutants.tsv"
TEST_LIST = "dv/tests.list"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
NOTICE = ("# Deliberate faults for testing the testbenches. Each row is applied to a copy "
          "of the repository by dv/mutants/run_mutant.sh and never to the design.")

# each unit's share, control lines in it, its own control signal names, its
# files with the tests that cover them, and generate blocks that exist at one
# width only
UNITS_FILE = "dv/mutants/units.json"

OPERATORS = [
    "invert_condition",
    "equality",
    "relational",
    "increment_sign",
    "increment_two",
    "and_or",
    "xor_to_or",
    "drop_xor_term",
    "constant",
    "swap_indices",
    "stuck_zero",
]

# a signal is control when the last word of its name, before a stage suffix,
# is one of these
CONTROL_WORDS = {
    "valid", "first", "last", "start", "end", "active", "busy", "count", "cycle", "index",
    "ptr", "open", "launch", "done", "full", "allocate", "cut", "final", "complete", "skew",
    "gap", "restart", "commit", "ok", "known", "ready", "discard", "apply", "correctable",
    "uncorrectable", "located", "clean", "single", "error", "correct1", "correct2", "load",
    "advance", "scrambled", "seen", "slot", "tag", "emit", "change", "jump", "empty",
    "state", "lock", "locked", "hunt", "miss", "hit", "enable", "en", "irq", "req", "ack",
    "grant", "sel", "select", "write", "read", "pending", "clear", "strobe", "pulse",
    "flag", "flags", "limit", "timer", "fail", "length", "addr", "side", "parity", "half",
    "cw",
}
RESET_BLOCK = "reset branch"
STAGE_SUFFIXES = {"q", "2q", "3q", "next", "d", "n", "r", "reg"}

DECLARATION = re.compile(
    r"^(module|parameter|localparam|input|output|inout|logic|wire|reg|bit|int|integer|"
    r"typedef|import|genvar|always_ff|always_comb|always_latch|initial|final|endcase|"
    r"endmodule|`)\b|^(end\s+)?(else\s+)?(begin|end)?(\s*:\s*\w+)?$|^default\s*:\s*begin$")
TYPED_DECLARATION = re.compile(
    r"^[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(,|;)$")
ASSIGNMENT = re.compile(
    r"^(?P<head>(assign\s+)?[\w.]+(\[[^\]]*\])*(\.\w+)*(\[[^\]]*\])*\s*(<=|\^=|\|=|&=|=)\s*)"
    r"(?P<expr>.*?)(?P<tail>;?)$")
CONDITION = re.compile(r"^(?P<head>(end\s+)?(else\s+)?if\s*\()(?P<expr>.*)(?P<tail>\)\s*begin)$")
CONDITION_ONE_LINE = re.compile(r"^(?P<head>(end\s+)?(else\s+)?if\s*\()(?P<expr>.*)(?P<tail>\))$")
CONNECTION = re.compile(r"^(?P<head>\.(?P<port>\w+)\s*\()(?P<expr>.*)(?P<tail>\),?)$")
RETURN = re.compile(r"^(?P<head>return\s+)(?P<expr>.*?)(?P<tail>;)$")
FIELD = re.compile(r"^(?P<head>(?P<port>\w+):\s+)(?P<expr>.*?)(?P<tail>,?)$")

OPERAND = r"(!?[\w']+(\([^()]*\))?(\[[^\]]*\])*(\.\w+)*|\([^()]*\))"


def load_units():
    with open(UNITS_FILE) as handle:
        return json.load(handle)


def random_source(seed, key, size=1 << 20):
    """A byte stream for shuf --random-source, fixed by the seed and a key."""
    handle = tempfile.NamedTemporaryFile(prefix="mutant_rand_", delete=False)
    handle.write(hashlib.shake_256(f"{seed}/{key}".encode()).digest(size))
    handle.close()
    return handle.name


def shuffle(items, seed, key):
    """Order items with shuf, repeatably for a seed and key."""
    if not items:
        return []
    source = random_source(seed, key)
    try:
        text = "".join(f"{index}\n" for index in range(len(items)))
        result = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                                capture_output=True, text=True, check=True)
    finally:
        os.unlink(source)
    return [items[int(line)] for line in result.stdout.split()]


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def balanced(text):
    return text.count("(") == text.count(")") and text.count("[") == text.count("]")


def nesting(text):
    return [text.count(a) - text.count(b) for a, b in ("()", "[]", "{}")]


# operators: each takes the expression and returns a new one or None

def op_invert_condition(expr, kind):
    if kind == "condition":
        return f"!({expr})"
    match = re.search(OPERAND + r"(?=\s\?\s)", expr)
    if match and not match.group(0).startswith("!"):
        return expr[:match.start()] + "!" + expr[match.start():]
    return None


def op_equality(expr, kind):
    match = re.search(r"(?<![!=<>])(==|!=)(?!=)", expr)
    if not match:
        return None
    swapped = "!=" if match.group(1) == "==" else "=="
    return expr[:match.start()] + swapped + expr[match.end():]


def op_relational(expr, kind):
    match = re.search(r"(?<![<>=!\-])(<=|>=|<|>)(?![<>=])", expr)
    if not match:
        return None
    swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
    return expr[:match.start()] + swapped + expr[match.end():]


STEP = re.compile(r"(?<=\s)([+-]) (1'b1|1'd1|1|\w+'\(1\))(?![\w'(])")


def op_increment_sign(expr, kind):
    match = STEP.search(expr)
    if not match:
        return None
    sign = "-" if match.group(1) == "+" else "+"
    return expr[:match.start()] + f"{sign} {match.group(2)}" + expr[match.end():]


def op_increment_two(expr, kind):
    match = STEP.search(expr)
    if not match:
        return None
    two = {"1": "2", "1'b1": "2'd2", "1'd1": "2'd2"}.get(match.group(2))
    if two is None:
        two = match.group(2).replace("(1)", "(2)")
    return expr[:match.start()] + f"{match.group(1)} {two}" + expr[match.end():]


def op_and_or(expr, kind):
    match = re.search(r"(?:^|(?<= ))(&&|\|\|) ", expr)
    if not match:
        match = re.search(r"(?<= )(&|\|) ", expr)
    if not match:
        return None
    swapped = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group(1)]
    return expr[:match.start()] + f"{swapped} " + expr[match.end():]


def op_xor_to_or(expr, kind):
    match = re.search(r"(?:^|(?<= ))\^ ", expr)
    if not match:
        return None
    return expr[:match.start()] + "| " + expr[match.end():]


def op_drop_xor_term(expr, kind):
    match = re.search(r" \^ " + OPERAND, expr)
    if not match:
        return None
    new = expr[:match.start()] + expr[match.end():]
    return new if balanced(new) else None


def op_constant(expr, kind):
    match = re.search(r"1'b[01]|(?<![\w'])'[01](?!\w)", expr)
    if not match:
        return None
    swapped = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}[match.group(0)]
    return expr[:match.start()] + swapped + expr[match.end():]


def op_swap_indices(expr, kind):
    spans = [m for m in re.finditer(r"\[([^\[\]:]+)\]", expr)]
    for first in range(len(spans)):
        for second in range(first + 1, len(spans)):
            a, b = spans[first], spans[second]
            if a.group(1) == b.group(1):
                continue
            new = (expr[:a.start(1)] + b.group(1) + expr[a.end(1):b.start(1)] + a.group(1) +
                   expr[b.end(1):])
            if commutative_terms(new) != commutative_terms(expr):
                return new
    return None


def commutative_terms(expr):
    """The sorted terms of an expression joined by one commutative operator."""
    for operator in (" ^ ", " | ", " & ", " && ", " || ", " == ", " != "):
        if operator in expr:
            return sorted(term.strip() for term in expr.split(operator))
    return [expr.strip()]


def op_stuck_zero(expr, kind):
    if re.fullmatch(r"\s*(\d*'[bdh]?[0-9a-fA-F_]+|'[01]|\w+'\(\d+\)|[A-Z][A-Z0-9_]*)\s*", expr):
        return None
    if kind == "condition":
        return "1'b0"
    if kind == "continuation":
        return None
    return "'0"


OPERATOR_FUNCTIONS = {name: globals()[f"op_{name}"] for name in OPERATORS}


def control_name(name, extra_words=frozenset()):
    words = [word for word in re.split(r"[_.]", re.sub(r"\[[^\]]*\]", "", name.strip())) if word]
    while words and words[-1] in STAGE_SUFFIXES:
        words.pop()
    return bool(words) and (words[-1] in CONTROL_WORDS or words[-1] in extra_words)


def split_line(text, statement_open):
    """Split a code line into head, expression, tail and a kind, or None."""
    body = text.strip()
    if statement_open:
        return "", body, "", "continuation"
    for pattern, kind in ((CONDITION, "condition"), (CONDITION_ONE_LINE, "condition"),
                          (CONNECTION, "connection"), (RETURN, "assignment"),
                          (ASSIGNMENT, "assignment"),
                          (FIELD, "field")):
        match = pattern.match(body)
        if match and match.group("expr").strip():
            return match.group("head"), match.group("expr"), match.group("tail"), kind
    return None


def hardware_functions(lines):
    """Functions that become logic, as opposed to ones that only fill constants."""
    bodies = {}
    outside = []
    name = None
    skip_depth = 0
    for raw in lines:
        body = strip_comment(raw).strip()
        if re.match(r"`ifn?def\s+SYNTHESIS", body):
            skip_depth += 1
        elif skip_depth and body.startswith("`endif"):
            skip_depth -= 1
        elif skip_depth:
            continue
        header = re.match(r"function\s+(automatic\s+)?.*?(\w+)\s*\(", body)
        if header:
            name = header.group(2)
            bodies[name] = []
        elif name and body.startswith("endfunction"):
            name = None
        elif name:
            bodies[name].append(body)
        elif not re.match(r"(localparam|parameter)\b", body):
            outside.append(body)

    def called(text_lines):
        return {function for function in bodies
                if any(re.search(rf"\b{function}\s*\(", text) for text in text_lines)}

    used = called(outside)
    while True:
        grown = used | set().union(*[called(bodies[function]) for function in used])
        if grown == used:
            return used
        used = grown


def candidates(path, tests, blocks, control_words=frozenset()):
    """Every line of one file where an operator applies, with its class."""
    with open(path) as handle:
        lines = handle.read().split("\n")

    found = []
    hardware = hardware_functions(lines)
    function_name = None
    skip_depth = 0
    in_header = False
    in_struct = False
    in_parameters = False
    statement_open = False
    statement_name = ""
    block_stack = []

    for number, raw in enumerate(lines, start=1):
        code = strip_comment(raw)
        body = code.strip()

        # regions never mutated
        if re.match(r"`ifn?def\s+SYNTHESIS", body):
            skip_depth += 1
            continue
        if skip_depth:
            if body.startswith("`endif"):
                skip_depth -= 1
            continue
        if body.startswith("module "):
            in_header = True
        if in_header:
            if body.startswith(");"):
                in_header = False
            continue
        # functions that only fill constants are skipped, and the others are
        # mutated as datapath
        header = re.match(r"function\s+(automatic\s+)?.*?(\w+)\s*\(", body)
        if header:
            function_name = header.group(2)
            continue
        if function_name:
            if body.startswith("endfunction"):
                function_name = None
                continue
            if function_name not in hardware:
                continue
        if "struct" in body and body.endswith("{"):
            in_struct = True
        if in_struct:
            if body.startswith("}"):
                in_struct = False
            continue

        # parameter overrides of an instance
        if re.search(r"#\($", body):
            in_parameters = True
            continue
        if in_parameters:
            if body.startswith(")"):
                in_parameters = False
            continue

        # generate block labels
        reset_branch = re.match(r"if\s*\(\s*!\s*rst_n\s*\)", body)
        for token in re.finditer(r"\bbegin\b(\s*:\s*(\w+))?|\bend\b", body):
            if token.group(0).startswith("begin"):
                block_stack.append(RESET_BLOCK if reset_branch else token.group(2))
            elif block_stack:
                block_stack.pop()

        if not body or DECLARATION.match(body) or TYPED_DECLARATION.match(body):
            statement_open = False
            continue
        if re.match(r"for\s*\(|case\b|unique\b|priority\b|assert\b|\)\s*\w+\s*\($", body):
            continue

        # the reset branch and clock or reset connections stay whole. A changed
        # condition is no longer a flop with an asynchronous reset, and a reset
        # value is mostly unseen once the register loads, which the reset tests
        # of the top level check instead.
        if reset_branch or RESET_BLOCK in block_stack or re.match(r"\.(clk|rst_n)\s*\(", body):
            continue

        parts = split_line(code, statement_open)
        ends = body.endswith(";") or body.endswith("begin") or body.endswith(",") or \
            body.endswith(")")
        if parts is None:
            statement_open = not ends and statement_open
            continue
        head, expr, tail, kind = parts
        if kind == "assignment":
            statement_name = re.sub(r"^assign\s+", "", head).split("<=")[0].split("=")[0]
        elif kind in ("connection", "field"):
            statement_name = re.match(r"\.?(\w+)", head).group(1)
        elif kind == "condition":
            statement_name = ""
        statement_open = not body.endswith(";") and kind in ("assignment", "continuation")

        if function_name:
            klass = "data"
        elif kind == "condition" or control_name(statement_name, control_words):
            klass = "control"
        else:
            klass = "data"

        options = []
        for name in OPERATORS:
            if name == "stuck_zero" and kind == "assignment" and not body.endswith(";"):
                continue
            new_expr = OPERATOR_FUNCTIONS[name](expr, kind)
            if new_expr is None or new_expr == expr:
                continue
            new = f"{head}{new_expr}{tail}"
            if nesting(new) == nesting(body):
                options.append((name, new))
        if not options:
            continue

        # a stuck signal only where no operator changes the logic itself
        if len(options) > 1:
            options = [option for option in options if option[0] != "stuck_zero"]

        test_choices = list(tests)
        for label in block_stack:
            if label in blocks:
                test_choices = [blocks[label]]
        found.append({
            "file": path,
            "line": number,
            "class": klass,
            "old": body,
            "options": options,
            "tests": test_choices,
        })
    return found


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line or line.startswith("#") or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def append_rows(path, rows):
    new_file = not os.path.exists(path)
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "a") as handle:
        if new_file:
            handle.write(NOTICE + "\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def draw(unit, seed, table):
    spec = load_units()[unit]
    existing = read_table(table)
    taken = {(row["file"], row["old"]) for row in existing}
    live = [row for row in existing if row["unit"] == unit and row["status"] == "drawn"]
    next_id = 1 + max([int(row["id"][1:]) for row in existing] or [0])

    wanted = {
        "control": spec["control"] - sum(row["class"] == "control" for row in live),
        "data": spec["share"] - spec["control"] - sum(row["class"] == "data" for row in live),
    }

    pool = []
    for path, tests in spec["files"].items():
        if not os.path.exists(path):
            sys.exit(f"{path}: missing, unit {unit} cannot be drawn")
        pool.extend(candidates(path, tests, spec["blocks"], set(spec.get("control_words", []))))
    pool = [entry for entry in pool if (entry["file"], entry["old"]) not in taken]

    rows = []
    for klass in ("control", "data"):
        if wanted[klass] <= 0:
            continue
        lines = [entry for entry in pool if entry["class"] == klass]
        order = shuffle(lines, seed, f"{unit}/{klass}")
        if len(order) < wanted[klass]:
            sys.exit(f"unit {unit}: {len(order)} {klass} lines for {wanted[klass]} mutants")
        for entry in order[:wanted[klass]]:
            rows.append(mutant_row(entry, unit, klass, next_id, seed))
            next_id += 1
    append_rows(table, rows)
    return rows


def mutant_row(entry, unit, klass, number, seed):
    """A drawn row for one line: its operator and test picked by the seed."""
    key = f"{entry['file']}:{entry['line']}:{entry['old']}"
    operator, new = shuffle(entry["options"], seed, f"operator/{key}")[0]
    test = shuffle(entry["tests"], seed, f"test/{key}")[0]
    return {
        "id": f"M{number:02d}",
        "unit": unit,
        "file": entry["file"],
        "line": entry["line"],
        "class": klass,
        "operator": operator,
        "old": entry["old"],
        "new": new.strip(),
        "test": test,
        "status": "drawn",
    }


def batch_files(units, excluded, added, only=()):
    """Every file of the units with its unit, tests, blocks and control words."""
    files = {}
    for unit, spec in units.items():
        for path, tests in spec["files"].items():
            files[path] = (unit, tests)
    for entry in added:
        path, _, target = entry.partition("=")
        unit, _, tests = target.partition(":")
        if not unit or not tests:
            sys.exit(f"--add {entry}: expected FILE=UNIT:TEST,..")
        files[path] = (unit, tests.split(","))
    for path in excluded:
        if path not in files:
            sys.exit(f"--exclude {path}: not a file of any unit")
        del files[path]
    for path in only:
        if path not in files:
            sys.exit(f"--only {path}: not a file of any unit")
    if only:
        files = {path: files[path] for path in files if path in only}
    return files


def draw_batch(size, seed, table, excluded, added, only_class=None, only_files=()):
    units = load_units()
    existing = read_table(table)
    taken = {(row["file"], row["old"]) for row in existing}
    next_id = 1 + max([int(row["id"][1:]) for row in existing] or [0])
    files = batch_files(units, excluded, added, only_files)

    # untaken lines of each file, per class, in shuf order
    lines = {}
    for path, (unit, tests) in files.items():
        if not os.path.exists(path):
            sys.exit(f"{path}: missing, it cannot be drawn")
        spec = units.get(unit, {"blocks": {}})
        pool = [entry for entry in
                candidates(path, tests, spec["blocks"], set(spec.get("control_words", [])))
                if (entry["file"], entry["old"]) not in taken]
        lines[path] = {klass: shuffle([entry for entry in pool if entry["class"] == klass],
                                      seed, f"batch/{path}/{klass}")
                       for klass in ("control", "data")}

    # Each row goes to the file with the fewest live and new rows that still
    # has a line left, ties broken in shuf order, and takes the class that
    # keeps the batch closest to half control.
    live = {path: sum(row["file"] == path and row["status"] == "drawn" for row in existing)
            for path in files}
    order = shuffle(sorted(files), seed, "batch/files")
    quota = {path: {"control": 0, "data": 0} for path in files}
    chosen = {"control": 0, "data": 0}
    for _ in range(size):
        def left(path, klass):
            return len(lines[path][klass]) - quota[path][klass]

        open_files = [path for path in order if left(path, "control") + left(path, "data") > 0]
        if not open_files:
            sys.exit(f"batch: only {sum(chosen.values())} lines left for {size} mutants")
        path = min(open_files, key=lambda p: live[p] + sum(quota[p].values()))
        want = "control" if chosen["control"] <= chosen["data"] else "data"
        if quota[path][want] > quota[path]["data" if want == "control" else "control"]:
            want = "data" if want == "control" else "control"
        if left(path, want) == 0:
            want = "data" if want == "control" else "control"
        if only_class:
            open_files = [p for p in open_files if left(p, only_class) > 0]
            if not open_files:
                sys.exit(f"batch: no {only_class} lines left")
            path = min(open_files, key=lambda p: live[p] + sum(quota[p].values()))
            want = only_class
        quota[path][want] += 1
        chosen[want] += 1

    rows = []
    for path in sorted(files, key=lambda p: (files[p][0], p)):
        unit = files[path][0]
        for klass in ("control", "data"):
            for entry in lines[path][klass][:quota[path][klass]]:
                rows.append(mutant_row(entry, unit, klass, next_id, seed))
                next_id += 1
    append_rows(table, rows)
    return rows


def remove(identifier, reason, table):
    with open(table) as handle:
        lines = handle.read().split("\n")
    hits = 0
    for index, line in enumerate(lines):
        fields = line.split("\t")
        if fields[0] == identifier and len(fields) == len(COLUMNS):
            if fields[-1] != "drawn":
                sys.exit(f"{identifier}: already {fields[-1]}")
            fields[-1] = f"removed ({reason})"
            lines[index] = "\t".join(fields)
            hits += 1
    if hits != 1:
        sys.exit(f"{identifier}: not in {table}")
    with open(table, "w") as handle:
        handle.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("units", nargs="*", metavar="UNIT")
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--remove", nargs=2, metavar=("ID", "REASON"))
    parser.add_argument("--batch", type=int, metavar="N")
    parser.add_argument("--exclude", action="append", default=[], metavar="FILE")
    parser.add_argument("--add", action="append", default=[], metavar="FILE=UNIT:TEST,..")
    parser.add_argument("--only", action="append", default=[], metavar="FILE",
                        help="draw the batch across these files alone")
    parser.add_argument("--class", dest="only_class", choices=("control", "data"),
                        help="draw the batch in one class, as when replacing a removed row")
    arguments = parser.parse_args()

    if arguments.remove:
        if arguments.remove[1] not in ("no build", "line gone"):
            sys.exit("a row is removed only because it does not build or its line is gone")
        remove(arguments.remove[0], arguments.remove[1], arguments.table)
        return
    if arguments.batch is None and not arguments.units:
        parser.error("name at least one unit, or give --batch")
    if arguments.batch is not None and arguments.units:
        parser.error("a batch draws across all units, so name none")
    for unit in arguments.units:
        if unit not in load_units():
            parser.error(f"unknown unit {unit}, expected one of {', '.join(load_units())}")
    listed = set()
    if os.path.exists(TEST_LIST):
        with open(TEST_LIST) as handle:
            listed = {line.split()[0] for line in handle if line.strip() and line[0] != "#"}
    if arguments.batch is not None:
        drawn = draw_batch(arguments.batch, arguments.seed, arguments.table, arguments.exclude,
                           arguments.add, arguments.only_class, arguments.only)
    else:
        drawn = [row for unit in arguments.units
                 for row in draw(unit, arguments.seed, arguments.table)]
    for row in drawn:
        print("\t".join(str(row[column]) for column in COLUMNS))
        if row["test"] not in listed:
            print(f"{row['id']}: test {row['test']} is not in {TEST_LIST}", file=sys.stderr)


if __name__ == "__main__":
    main()

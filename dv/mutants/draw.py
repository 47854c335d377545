#!/usr/bin/env python3
"""Draws RTL lines with shuf and picks a one-line fault for each."""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD_LIST = ROOT / "rtl" / "hb_top.f"
SEED = "humpback-bp mutants"
FIRST_DRAW = 30
UNIT_CAP = 3

COLUMNS = ("id", "draw", "unit", "kind", "operator", "file", "line", "test", "resolution",
           "old", "new")

HEADING = """\
# Mutant table. Every row is a deliberate test bug: a one-line fault that the
# named test must catch when it is applied to a copy of the tree. The rows
# were drawn by dv/mutants/draw.py and are never applied to the product.
# The draw names a default test for the unit, and a row names another test
# where that one exercises the line more directly or in less time.
# A row leaves the table only when it does not build or its line is gone,
# and later draws (draw.py --add N) only append rows. The resolution column
# is "-", "eqy <module>: <reason>" for a survivor that eqy proves equivalent,
# "sby <harness>: <reason>" for a survivor that the miter harness
# dv/formal/hb_<harness>_fv.sv proves equivalent, or "waived: <reason>".
# make mutants runs either proof on the mutant copy in place of the test.
# A waived row and a survivor listed as a known issue both count toward the
# limit of two rows that are neither killed nor proved.
"""

# unit of each file, by path prefix
UNITS = (
    ("rtl/eng/hb_cnu", "cnu"),
    ("rtl/eng/hb_vnu", "vnu"),
    ("rtl/eng/hb_emem", "emem"),
    ("rtl/eng/hb_relay", "relay"),
    ("rtl/eng/hb_eng", "eng"),
    ("rtl/eng/hb_gamma_hash", "eng"),
    ("rtl/ctab/", "ctab"),
    ("rtl/top/hb_ing", "ing"),
    ("rtl/top/hb_sched", "sched"),
    ("rtl/top/hb_ctx", "ctx"),
    ("rtl/top/hb_cmt", "cmt"),
    ("rtl/top/hb_csr", "csr"),
    ("rtl/top/hb_top", "top"),
    ("rtl/lib/", "lib"),
)

# Test that a new row names. Units inside the engine are tested on the
# engine testbench, and so is the RAM model that the engine uses.
DEFAULT_TESTS = (
    ("rtl/lib/hb_ram_1p", "eng_288_basic"),
    ("rtl/eng/hb_relay", "eng_cap_solution"),
    ("rtl/eng/", "eng_288_basic"),
    ("rtl/ctab/", "top_class_rewrite"),
    ("rtl/top/hb_ing", "top_gaps"),
    ("rtl/top/hb_csr", "top_registers"),
    ("rtl/top/", "top_one_stream_144"),
    ("rtl/lib/", "top_one_stream_144"),
)

# A line counts as control logic when one of its names holds one of these words.
CONTROL_WORDS = {
    "state", "valid", "ready", "fire", "busy", "done", "start", "stop", "count", "cnt",
    "ptr", "credit", "grant", "arb", "req", "ack", "pop", "push", "full", "empty", "abort",
    "halt", "stall", "stalled", "enable", "en", "phase", "iter", "leg", "retire", "pending",
    "tick", "free", "owner", "cap", "wait", "head", "tail", "level", "run", "idle", "last",
    "converged", "scan", "solved", "pick", "offer", "dispatched", "committed", "trunc",
}
ENABLE_WORDS = {
    "en", "we", "valid", "ready", "fire", "start", "stop", "done", "push", "pop", "req",
    "ack", "busy", "tick", "load", "clr", "inc", "set", "abort", "halt", "write", "read",
}

DATA_WORDS = {"data", "word", "addr", "value", "index", "mask", "detail"}

SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|integer|genvar|localparam|parameter|function|"
    r"endfunction|task|endtask|generate|endgenerate|for|`|/\*|\*|\)|begin|end\b|else\s*begin|"
    r"always|initial|case|endcase|default:\s*begin|casez|casex)")
DECLARATION = re.compile(r"^(wire|reg)\b[^=]*$")
TOKEN = re.compile(
    r"\d+'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|[A-Za-z_][\w$]*|\d+|"
    r"<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+:|-:|\S")
SIZED = re.compile(r"^(\d+)'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)$")
ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+|(?:wire|reg)\b[^=]*?\s)?)([^=<>!]+?)\s*(<=|=)(?!=)")
OPERATORS = ("invert_condition", "drop_negation", "swap_operands", "off_by_one", "drop_term",
             "swap_and_or", "relational", "plus_minus", "stuck_enable")


def unit_of(path):
    for prefix, unit in UNITS:
        if path.startswith(prefix):
            return unit
    sys.exit(f"draw: {path} belongs to no unit")


def default_test(path):
    for prefix, test in DEFAULT_TESTS:
        if path.startswith(prefix):
            return test
    sys.exit(f"draw: no test for {path}")


def rtl_files():
    files = [line.strip() for line in BUILD_LIST.read_text().splitlines()
             if line.strip().endswith(".v")]
    if not files:
        sys.exit(f"draw: no RTL file in {BUILD_LIST.relative_to(ROOT)}")
    return files


def matching(text, start, opening, closing):
    """Index of the bracket that closes text[start], or None."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == opening:
            depth += 1
        elif text[index] == closing:
            depth -= 1
            if depth == 0:
                return index
    return None


def region_of(code):
    """The span of a line that holds an expression, or None."""
    stripped = code.strip()
    condition = re.match(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(", code)
    if condition:
        close = matching(code, condition.end() - 1, "(", ")")
        return (condition.end(), close if close is not None else len(code))
    if not stripped or SKIP_START.match(stripped) or DECLARATION.match(stripped):
        return None
    port = re.match(r"^\s*\.\w+\s*\(", code)
    if port and re.match(r"^\s*\.[A-Z]", code):
        return None
    if port:
        close = matching(code, port.end() - 1, "(", ")")
        return (port.end(), close if close is not None else len(code))
    assignment = ASSIGNMENT.match(code)
    if assignment:
        return (assignment.end(), len(code))
    return (len(code) - len(code.lstrip()), len(code))


def tokens_of(code, span):
    """Tokens of the span as (text, start, end, eligible); eligible is False inside
    brackets and replication counts, where a change would alter a width."""
    excluded = []
    for repeat in re.finditer(r"\{([^{},]+)\{", code):
        excluded.append((repeat.start(1), repeat.end(1)))
    tokens = []
    depth = 0
    for match in TOKEN.finditer(code, span[0], span[1]):
        text = match.group(0)
        if text == "[":
            depth += 1
        elif text == "]":
            depth -= 1
        inside = any(start <= match.start() < end for start, end in excluded)
        tokens.append((text, match.start(), match.end(), depth == 0 and not inside and
                       text not in "[]"))
    return tokens


def is_operand_end(token):
    return bool(re.match(r"^[\w']", token)) or token in (")", "]", "}")


def operand_span(tokens, index):
    """Token index range [index, end) of the operand starting at index, or None."""
    if index >= len(tokens):
        return None
    end = index
    while end < len(tokens) and tokens[end][0] in ("!", "~"):
        end += 1
    if end >= len(tokens):
        return None
    text = tokens[end][0]
    if text in ("(", "{"):
        closing = ")" if text == "(" else "}"
        depth = 0
        for position in range(end, len(tokens)):
            if tokens[position][0] == text:
                depth += 1
            elif tokens[position][0] == closing:
                depth -= 1
                if depth == 0:
                    return (index, position + 1)
        return None
    if not re.match(r"^[\w']", text):
        return None
    end += 1
    while end < len(tokens) and tokens[end][0] == "[":
        depth = 0
        for position in range(end, len(tokens)):
            if tokens[position][0] == "[":
                depth += 1
            elif tokens[position][0] == "]":
                depth -= 1
                if depth == 0:
                    end = position + 1
                    break
        else:
            return None
    return (index, end)


def operand_before(tokens, index):
    """Token index range of the simple operand that ends just before index, or None."""
    end = index
    position = index - 1
    if position < 0:
        return None
    if tokens[position][0] in (")", "}"):
        opening = "(" if tokens[position][0] == ")" else "{"
        depth = 0
        while position >= 0:
            if tokens[position][0] == tokens[end - 1][0]:
                depth += 1
            elif tokens[position][0] == opening:
                depth -= 1
                if depth == 0:
                    return (position, end)
            position -= 1
        return None
    while position >= 0 and tokens[position][0] == "]":
        depth = 0
        while position >= 0:
            if tokens[position][0] == "]":
                depth += 1
            elif tokens[position][0] == "[":
                depth -= 1
                if depth == 0:
                    break
            position -= 1
        position -= 1
    if position < 0 or not re.match(r"^[\w']", tokens[position][0]):
        return None
    return (position, end)


def replace(code, start, end, text):
    return code[:start] + text + code[end:]


def literal_change(text):
    sized = SIZED.match(text)
    if not sized:
        return None
    width, signed, base, digits = sized.groups()
    radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
    try:
        value = int(digits.replace("_", ""), radix)
    except ValueError:
        return None
    top = (1 << int(width)) - 1
    value = value + 1 if value < top else value - 1
    digits = {2: format(value, "b"), 8: format(value, "o"), 10: str(value),
              16: format(value, "x")}[radix]
    return f"{width}'{signed}{base}{digits}"


def mutations(code):
    """Every (operator, new line) that the fixed operator list gives for a line."""
    span = region_of(code)
    if span is None:
        return []
    tokens = tokens_of(code, span)
    found = []

    # inverted condition
    condition = re.match(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(", code)
    if condition and span[1] < len(code) and code[span[1]] == ")":
        found.append(("invert_condition",
                      replace(code, span[0], span[1], "!(" + code[span[0]:span[1]] + ")")))

    for index, (text, start, end, eligible) in enumerate(tokens):
        if not eligible:
            continue
        previous = tokens[index - 1][0] if index > 0 else None
        binary = previous is not None and is_operand_end(previous)

        # dropped negation
        if text in ("!", "~") and not binary:
            found.append(("drop_negation", replace(code, start, end, "")))

        # swapped operands
        if text in ("-", "<", ">", "<=", ">=", "<<", ">>") and binary:
            left = operand_before(tokens, index)
            right = operand_span(tokens, index + 1)
            if left and right:
                left_text = code[tokens[left[0]][1]:tokens[left[1] - 1][2]]
                right_text = code[tokens[right[0]][1]:tokens[right[1] - 1][2]]
                if left_text != right_text:
                    found.append(("swap_operands", code[:tokens[left[0]][1]] + right_text +
                                  code[tokens[left[1] - 1][2]:tokens[right[0]][1]] +
                                  left_text + code[tokens[right[1] - 1][2]:]))

        # off-by-one constant
        changed = literal_change(text)
        if changed:
            found.append(("off_by_one", replace(code, start, end, changed)))
        elif re.match(r"^[A-Z][A-Za-z0-9_]*$", text) and text[1:2].islower() or \
                re.match(r"^HB_[A-Z0-9_]+$", text):
            following = tokens[index + 1][0] if index + 1 < len(tokens) else None
            if following not in ("(", "["):
                found.append(("off_by_one", replace(code, start, end, f"({text} + 1)")))

        # dropped term
        if text in ("&&", "||", "&", "|", "^", "+", "-") and binary:
            right = operand_span(tokens, index + 1)
            if right:
                found.append(("drop_term", code[:start].rstrip() + code[tokens[right[1] - 1][2]:]))

        # and and or swapped
        swaps = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
        if text in swaps and binary:
            found.append(("swap_and_or", replace(code, start, end, swaps[text])))

        # relational operator changed
        relations = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        if text in relations and binary:
            found.append(("relational", replace(code, start, end, relations[text])))

        # plus and minus swapped
        if text in ("+", "-") and binary:
            found.append(("plus_minus", replace(code, start, end, "-" if text == "+" else "+")))

    # stuck enable
    assignment = ASSIGNMENT.match(code)
    if assignment and not condition:
        names = re.findall(r"[A-Za-z_]\w*", assignment.group(2))
        words = set(names[-1].lower().split("_")) if names else set()
        if words & ENABLE_WORDS and not words & DATA_WORDS:
            statement = code[assignment.end():].strip()
            if statement.endswith(";") and statement not in ("1'b0;", "1'b1;"):
                value = "1'b0" if int(hashlib.sha256(code.encode()).hexdigest(), 16) % 2 else "1'b1"
                found.append(("stuck_enable", code[:assignment.end()] + " " + value + ";"))
    return [(operator, new) for operator, new in found if new != code]


def control_line(code):
    names = re.findall(r"[A-Za-z_]\w*", code.split("//")[0])
    return any(word in CONTROL_WORDS for name in names for word in name.lower().split("_"))


def changed_lines(path, revision):
    """Numbers of the lines of path that are new or changed since a git revision."""
    listed = subprocess.run(["git", "-C", str(ROOT), "cat-file", "-e", f"{revision}:{path}"],
                            capture_output=True)
    if listed.returncode != 0:
        return set(range(1, len((ROOT / path).read_text().splitlines()) + 1))
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", revision, "--", path],
                          capture_output=True, text=True)
    if diff.returncode != 0:
        sys.exit(f"draw: git diff {revision} -- {path} failed: {diff.stderr.strip()}")
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff.stdout, re.M):
        first = int(hunk.group(1))
        count = int(hunk.group(2)) if hunk.group(2) is not None else 1
        numbers.update(range(first, first + count))
    return numbers


def candidates(units=None, files=None, since=None):
    """Every line of the build list's RTL that some operator can change, in the
    given units only when units is set, in the given files only when files is
    set, and among the lines new or changed since a git revision when since is set."""
    found = []
    for path in rtl_files():
        if units and unit_of(path) not in units:
            continue
        if files and path not in files:
            continue
        wanted = changed_lines(path, since) if since else None
        lines = (ROOT / path).read_text().splitlines()
        skipping = False
        reset_indent = None
        for number, line in enumerate(lines, 1):
            directive = line.strip()
            # the first branch of an `ifdef holds synthesis-only hookups
            if directive.startswith("`ifdef"):
                skipping = True
                continue
            if directive.startswith(("`else", "`endif")):
                skipping = False
                continue
            code = line.split("//")[0].rstrip()
            if skipping or not code.strip():
                continue

            # Reset branches are left out. Most of them clear pipeline registers
            # that are written before use, which only gives equivalent mutants.
            indent = len(code) - len(code.lstrip())
            if reset_indent is not None:
                if indent == reset_indent and code.strip().startswith("end"):
                    reset_indent = None
                else:
                    continue
            if re.match(r"^\s*if\s*\(\s*!\s*rst_n\s*\)", code):
                reset_indent = indent
                continue

            if wanted is not None and number not in wanted:
                continue
            options = mutations(code)
            if options:
                found.append((path, number, code, options))
    return found


def random_source(label, path):
    """Fixed bytes for shuf --random-source, so a draw is reproducible."""
    with open(path, "wb") as stream:
        for block in range(1 << 14):
            stream.write(hashlib.sha256(f"{label}/{block}".encode()).digest())


def shuffled(items, label):
    with tempfile.TemporaryDirectory() as scratch:
        source = Path(scratch) / "random"
        random_source(label, source)
        keys = "\n".join(f"{path}:{number}" for path, number, _, _ in items) + "\n"
        order = subprocess.run(["shuf", f"--random-source={source}"], input=keys,
                               capture_output=True, text=True, check=True).stdout.split()
    by_key = {f"{path}:{number}": item for item in items for path, number, _, _ in [item]}
    return [by_key[key] for key in order]


def pick(options, label):
    """Operator first, then the place on the line, from the fixed operator order."""
    digest = int(hashlib.sha256(label.encode()).hexdigest(), 16)
    operators = [operator for operator in OPERATORS if any(o == operator for o, _ in options)]
    operator = operators[digest % len(operators)]
    places = [new for o, new in options if o == operator]
    return operator, places[(digest // len(operators)) % len(places)]


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"draw: {TABLE.name}: a row needs {len(COLUMNS)} fields: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def draw(count, rows, draw_number, units=None, files=None, since=None, cap=UNIT_CAP):
    taken = {(row["file"], row["old"]) for row in rows}

    # The cap holds within one draw, so a later draw over changed units can
    # reach units whose earlier rows are still in the table.
    per_unit = {}
    total = len(rows) + count
    control_wanted = max(0, (total + 1) // 2 - sum(row["kind"] == "control" for row in rows))
    control_wanted = min(control_wanted, count)
    data_wanted = count - control_wanted

    label = f"{SEED} {draw_number}"
    added = []
    for path, number, code, options in shuffled(candidates(units, files, since), label):
        if len(added) == count:
            break
        unit = unit_of(path)
        if (path, code.strip()) in taken or per_unit.get(unit, 0) >= cap:
            continue
        kind = "control" if control_line(code) else "data"
        if (kind == "control" and control_wanted == 0) or (kind == "data" and data_wanted == 0):
            continue
        operator, new = pick(options, f"{label} {path}:{number}")
        if kind == "control":
            control_wanted -= 1
        else:
            data_wanted -= 1
        per_unit[unit] = per_unit.get(unit, 0) + 1
        taken.add((path, code.strip()))
        added.append({"draw": str(draw_number), "unit": unit, "kind": kind,
                      "operator": operator, "file": path, "line": str(number),
                      "test": default_test(path), "resolution": "-", "old": code.strip(),
                      "new": new.strip()})
    if len(added) < count:
        sys.exit(f"draw: only {len(added)} of {count} lines could be drawn")
    return added


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--add", type=int, metavar="N",
                        help="append N rows drawn over the current tree")
    parser.add_argument("--units", metavar="U,U",
                        help="with --add, draw only over the files of these units")
    parser.add_argument("--files", metavar="F,F",
                        help="with --add, draw only over these files of the build list")
    parser.add_argument("--since", metavar="REV",
                        help="with --add, draw only over lines new or changed since this "
                        "git revision")
    parser.add_argument("--cap", type=int, default=UNIT_CAP, metavar="N",
                        help=f"with --add, at most N rows per unit (default {UNIT_CAP})")
    options = parser.parse_args()
    files = set(options.files.split(",")) if options.files else None
    if files and files - set(rtl_files()):
        sys.exit(f"draw: not in {BUILD_LIST.relative_to(ROOT)}: "
                 f"{', '.join(sorted(files - set(rtl_files())))}")
    if (files or options.since or options.cap != UNIT_CAP) and options.add is None:
        sys.exit("draw: --files, --since and --cap need --add N")
    if options.cap < 1:
        sys.exit("draw: --cap needs at least 1")
    units = set(options.units.split(",")) if options.units else None
    known_units = {unit for _, unit in UNITS}
    if units and units - known_units:
        sys.exit(f"draw: no unit {', '.join(sorted(units - known_units))}")
    if units and options.add is None:
        sys.exit("draw: --units needs --add N")

    rows = read_table()
    if options.add is None:
        if rows:
            sys.exit(f"draw: {TABLE.relative_to(ROOT)} exists, use --add N for a later draw")
        count, draw_number = FIRST_DRAW, 1
    else:
        if not rows:
            sys.exit("draw: --add needs an existing table")
        count = options.add
        draw_number = max(int(row["draw"]) for row in rows) + 1

    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    added = draw(count, rows, draw_number, units, files, options.since, options.cap)
    for offset, row in enumerate(added):
        row["id"] = f"m{next_id + offset:02d}"

    # existing rows are written back unchanged
    if rows:
        text = TABLE.read_text()
        if not text.endswith("\n"):
            text += "\n"
    else:
        text = HEADING + "\t".join(COLUMNS) + "\n"
    text += "".join("\t".join(row[column] for column in COLUMNS) + "\n" for row in added)
    TABLE.write_text(text)
    print(f"draw {draw_number}: {len(added)} rows added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()

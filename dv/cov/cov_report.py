#!/usr/bin/env python3
"""Coverage report behind `make coverage`."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

sys.path.insert(0, str(ROOT / "dv/cov"))
import gen_port_cov  # noqa: E402

# requirement floor for lines and branches, and the goal for lines, in percent
FLOOR = 90.0
GOAL = 95.0

# units in report order: the first matching file pattern names a file's unit
UNITS = [
    ("hb_ing", r"rtl/(top/hb_ing\w*\.v|include/hb_ing\w*\.vh)"), ("hb_ctab", r"rtl/ctab/\w+\.v"),
    ("hb_sched", r"rtl/top/hb_sched\w*\.v"), ("hb_ctx", r"rtl/top/hb_ctx\w*\.v"),
    ("hb_cmt", r"rtl/top/hb_cmt\w*\.v"), ("hb_csr", r"rtl/top/hb_csr\w*\.v"),
    ("hb_cnu", r"rtl/eng/hb_cnu\w*\.v"), ("hb_vnu", r"rtl/eng/hb_(vnu|gamma_hash)\w*\.v"),
    ("hb_emem", r"rtl/eng/hb_emem\w*\.v"), ("hb_relay", r"rtl/eng/hb_relay\w*\.v"),
    ("lib", r"rtl/lib/\w+\.v"), ("hb_eng", r"rtl/eng/hb_eng\.v"), ("hb_top", r"rtl/top/hb_top\w*\.v"),
]
# The test plan's cover points are the bins of its covergroup table, and a bin
# that no run hits must be in its table of bins not hit, with the reason.
PLAN = ROOT / "doc/test_plan.rst"
PLAN_BINS_HEADER = ["Covergroup", "Sampled", "Points and bins"]
PLAN_UNREACHED_HEADER = ["Bins", "Why no test hits them"]
PORT_MODULES = {"hb_top": ROOT / "rtl/top/hb_top.v", "hb_eng": ROOT / "rtl/eng/hb_eng.v"}
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def fail(message):
    print(f"FAIL coverage: {message}")
    sys.exit(1)


def read_dat(path):
    """Coverage points of one data file as (fields, count)."""
    points = []
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        fail(f"{path} is not a coverage data file")
    for number, line in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
        points.append((fields, int(match.group(2))))
    return points


def line_set(text):
    lines = set()
    for part in filter(None, (text or "").split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def code_of(text):
    """A source line without its comment and outer blanks, as the mutant table keys it."""
    return text.split("//")[0].strip()


def read_exclusions(path):
    """Excluded RTL lines by file, excluded branch arms, excluded port toggles, and the
    exclusion row of each, all keyed on the code text of the RTL line."""
    lines, arms, toggles, rows = defaultdict(set), set(), set(), {}
    sources = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        where = f"{path.name}:{number}"
        fields = text.split("\t")
        if fields[0] == "toggle":
            match = len(fields) == 3 and fields[2].strip() and \
                re.fullmatch(r"(hb_\w+)\.(\w+)(?:\[(\d+):(\d+)\])?", fields[1])
            if not match:
                fail(f"{where}: expected toggle, <module>.<port>[<msb>:<lsb>] and a reason, "
                     "separated by tabs")
            msb, lsb = match.group(3), match.group(4)
            bits = [None] if msb is None else range(int(lsb), int(msb) + 1)
            toggles.update((match.group(1), match.group(2), bit) for bit in bits)
            continue
        if len(fields) != 4 or not all(field.strip() for field in fields):
            fail(f"{where}: expected <RTL file>, line or a branch arm, the code text and a "
                 "reason, separated by tabs")
        file, what, code, _ = fields
        if not re.fullmatch(r"rtl/\S+\.v", file) or not (ROOT / file).exists():
            fail(f"{where}: {file} is not an RTL file of the tree")
        if what != "line" and what not in ARMS:
            fail(f"{where}: {what} is neither line nor a branch arm ({', '.join(sorted(ARMS))})")
        if file not in sources:
            sources[file] = [code_of(line) for line in (ROOT / file).read_text().splitlines()]
        found = [index + 1 for index, line in enumerate(sources[file]) if line == code.strip()]
        if len(found) != 1:
            fail(f"{where}: the code text is {'not found' if not found else 'found on lines '}"
                 f"{', '.join(map(str, found))} in {file}, it must be on exactly one line")
        if what == "line":
            lines[file].add(found[0])
        else:
            arms.add((file, found[0], what))
        rows[(file, found[0], what)] = where
    return lines, arms, toggles, rows


def unit_of(file):
    for unit, pattern in UNITS:
        if re.fullmatch(pattern, file):
            return unit
    fail(f"{file} belongs to no unit of the report")


def ranges(numbers):
    numbers, out = sorted(numbers), []
    for n in numbers:
        if out and n == out[-1][1] + 1:
            out[-1][1] = n
        else:
            out.append([n, n])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in out)


def list_tables(text):
    """Header and body rows of every list-table of an RST text, each cell a list of
    its lines with the list markers taken off."""
    lines = text.splitlines()
    tables = []
    for start, line in enumerate(lines):
        if line.strip() != ".. list-table::":
            continue
        indent = len(line) - len(line.lstrip())
        rows, header = [], 0
        for line in lines[start + 1:]:
            depth = len(line) - len(line.lstrip())
            if line.strip() and depth <= indent:
                break
            stripped = line.strip()
            if stripped.startswith(":header-rows:"):
                header = int(stripped.split()[1])
            elif stripped.startswith("* - "):
                rows.append([[stripped[4:]]])
            elif stripped == "* -":
                rows.append([[]])
            elif stripped.startswith("- ") and rows:
                rows[-1].append([stripped[2:]])
            elif stripped == "-" and rows:
                rows[-1].append([])
            elif stripped and rows:
                rows[-1][-1].append(stripped)
        tables.append((rows[:header], rows[header:]))
    return tables


def plan_table(tables, header):
    """The body of the one table whose header row reads header."""
    found = [body for head, body in tables
             if head and [" ".join(cell) for cell in head[0]] == header]
    if len(found) != 1:
        fail(f"{PLAN.name}: expected one table headed {' | '.join(header)}, found {len(found)}")
    return found[0]


def plan_cover_points():
    """The bins that the test plan lists for each covergroup, and the bins that it
    lists as not hit, each with its reason."""
    text = PLAN.read_text()
    tables = list_tables(text)
    listed = []
    for row in plan_table(tables, PLAN_BINS_HEADER):
        group = re.fullmatch(r"``(cg_\w+)``", " ".join(row[0]))
        if len(row) != 3 or not group:
            fail(f"{PLAN.name}: a row of the covergroup table does not start with ``cg_<name>``")
        points = {}
        items = []
        for line in row[2]:
            if line.startswith("* "):
                items.append(line[2:])
            elif items:
                items[-1] += " " + line
            else:
                fail(f"{PLAN.name}: {group.group(1)}: unparsed bins '{line}'")
        for item in items:
            plain = re.fullmatch(r"``(cp_\w+)``: ``\w+``(?:, ``\w+``)*", item)
            cross = re.fullmatch(r"``(x_\w+)``: ``(cp_\w+)`` by ``(cp_\w+)``", item)
            if plain:
                points[plain.group(1)] = re.findall(r"``(\w+)``", item)[1:]
            elif cross and cross.group(2) in points and cross.group(3) in points:
                points[cross.group(1)] = [f"{a}_x_{b}" for a in points[cross.group(2)]
                                          for b in points[cross.group(3)]]
            else:
                fail(f"{PLAN.name}: {group.group(1)}: unparsed bins '{item}' (a cross names "
                     "two points listed above it)")
        if not points:
            fail(f"{PLAN.name}: {group.group(1)} lists no bins")
        listed += [(group.group(1), f"{point}.{name}") for point, names in points.items()
                   for name in names]
    unreached = {}
    for row in plan_table(tables, PLAN_UNREACHED_HEADER):
        names = " ".join(row[0])
        reason = " ".join(row[1]) if len(row) == 2 else ""
        if not reason or not re.fullmatch(r"``cg_\w+\.\w+\.\w+``(?:,? ``cg_\w+\.\w+\.\w+``)*",
                                          names):
            fail(f"{PLAN.name}: unparsed row of the table of bins not hit: '{names}'")
        for name in re.findall(r"``(\w+)\.(\w+\.\w+)``", names):
            if name in unreached:
                fail(f"{PLAN.name}: {'.'.join(name)} is listed twice as not hit")
            unreached[name] = reason
    duplicates = {point for point in listed if listed.count(point) > 1}
    if duplicates:
        fail(f"{PLAN.name}: bins listed twice: "
             f"{', '.join('.'.join(b) for b in sorted(duplicates))}")
    return set(listed), unreached


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", type=Path, required=True, help="folder of make coverage runs")
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    options = parser.parse_args()
    excluded, arms_excluded, toggle_excluded, exclusion_rows = read_exclusions(options.exclusions)
    planned, unreached = plan_cover_points()

    # every run listed must have left a readable data file
    runs = options.data / "runs.txt"
    if not runs.exists():
        fail(f"{runs} is missing, so the runs did not finish")
    files = [options.data / name for name in runs.read_text().split()]
    missing = [str(f.relative_to(options.data)) for f in files if not f.exists()]
    if not files or missing:
        fail("no coverage file listed" if not files else "missing coverage files: "
             + ", ".join(missing))
    for path in files:
        read_dat(path)
    options.out.mkdir(parents=True, exist_ok=True)
    merged = options.out / "merged.dat"
    for command in (["--write", str(merged)] + [str(f) for f in files],
                    ["--annotate", str(options.out / "annotated"), str(merged)]):
        try:
            subprocess.run(["verilator_coverage"] + command, check=True, cwd=ROOT,
                           stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True)
        except (OSError, subprocess.CalledProcessError) as error:
            fail(f"verilator_coverage {command[0]} failed: "
                 f"{getattr(error, 'stderr', None) or error}")

    # points of the RTL, merged over instances and builds
    lines = defaultdict(lambda: defaultdict(int))
    arms = defaultdict(int)
    arm_lines = {}
    toggles = defaultdict(int)
    bins = defaultdict(int)
    ports = {module: gen_port_cov.ports_of(path) for module, path in PORT_MODULES.items()}
    port_covers = {f"hb_port_cov_{module}_{port}": (module, port)
                   for module in ports for port, _ in ports[module]}
    for fields, count in read_dat(merged):
        kind, file = fields.get("t"), fields.get("f", "")
        if kind == "covergroup":
            bins[(fields["page"].split("/", 1)[1], fields["h"].split(".", 1)[1])] += count
        elif kind in ("line", "branch") and file.startswith("rtl/"):
            for number in line_set(fields.get("S")):
                lines[file][number] += count
            if fields.get("o") in ARMS:
                key = (file, int(fields["l"]), fields["n"], fields["o"])
                arms[key] += count
                arm_lines[key] = line_set(fields.get("S"))
        elif kind == "user" and fields["page"].split("/", 1)[1] in port_covers:
            module, port = port_covers[fields["page"].split("/", 1)[1]]
            edge, bit = fields["o"].split("_")
            toggles[(module, port, int(bit), edge)] += count

    # An exclusion that matches no point is out of step with the RTL.
    idle = [where for (file, number, what), where in exclusion_rows.items()
            if (what == "line" and number not in lines[file]) or
            (what != "line" and not any(key[0] == file and key[1] == number and key[3] == what
                                        for key in arms))]
    if idle:
        fail(f"exclusions that match no coverage point: {', '.join(sorted(idle))}")

    # An excluded line or arm that a run reached was excluded for a wrong reason.
    reached = [f"{file}:{number}" for file in excluded for number in sorted(excluded[file])
               if lines[file].get(number)]
    reached += [f"{file}:{number}/{arm}" for (file, number, _, arm), count in arms.items()
                if count and (file, number, arm) in arms_excluded]
    reached += sorted({f"toggle {module}.{port}[{bit}]"
                       for (module, port, bit, _), count in toggles.items()
                       if count and ({(module, port, None), (module, port, bit)} & toggle_excluded)})
    if reached:
        fail("excluded but reached: " + ", ".join(reached))

    # lines and branch arms per unit
    table, uncovered, cold_arms = [], defaultdict(list), defaultdict(list)
    known = run_tests.load_known_issues()
    status = 0
    for unit, _ in UNITS:
        line_hit = line_total = arm_hit = arm_total = 0
        for file in sorted(f for f in lines if unit_of(f) == unit):
            cold = set()
            for number, count in lines[file].items():
                if number in excluded[file]:
                    continue
                line_total += 1
                line_hit += count > 0
                if not count:
                    cold.add(number)
            if cold:
                uncovered[unit].append(f"{file}:{ranges(cold)}")
        # An arm leaves the count when it is excluded itself or when every line
        # it names is. An arm that names no line (an else that is not written)
        # stays, although it starts on an excluded line.
        for (file, number, column, arm), count in sorted(arms.items()):
            names = arm_lines[(file, number, column, arm)]
            if unit_of(file) == unit and (file, number, arm) not in arms_excluded and \
                    not (names and names <= excluded[file]):
                arm_total += 1
                arm_hit += count > 0
                if not count:
                    cold_arms[unit].append(f"{file}:{number}:{column} {arm}")
        if not line_total:
            fail(f"no line of {unit} was instrumented")
        line_pct, arm_pct = percent(line_hit, line_total), percent(arm_hit, arm_total)
        table.append((unit, line_hit, line_total, line_pct, arm_hit, arm_total, arm_pct))

    out = [f"{len(files)} runs merged, {sum(map(len, excluded.values()))} lines, "
           f"{len(arms_excluded)} branch arms and {len(toggle_excluded)} port bits excluded "
           f"by {options.exclusions.name}", "",
           "Line and branch coverage after exclusions (lines: source lines of the RTL "
           "holding a statement; branches: if, else, else-if and case arms and both arms "
           "of every ?:)", "",
           f"{'unit':10} {'lines':>15} {'':>7} {'branches':>15} {'':>7}  floor {FLOOR:.0f}%, "
           f"goal {GOAL:.0f}% lines"]
    verdicts = []
    for unit, lh, lt, lp, ah, at, ap in table:
        goal = "goal met" if lp >= GOAL else "goal missed"
        out.append(f"{unit:10} {lh:>7}/{lt:<7} {lp:6.1f}% {ah:>7}/{at:<7} {ap:6.1f}%  {goal}")
        name = f"coverage_{unit}"
        passed = lp >= FLOOR and ap >= FLOOR
        detail = (f"lines {lp:.1f}% (floor {FLOOR:.0f}%, goal {GOAL:.0f}% {goal[5:]}), "
                  f"branches {ap:.1f}% (floor {FLOOR:.0f}%)")
        verdicts.append(run_tests.Result(name, passed, detail))
        if not passed and name not in known:
            status = 1

    # port toggles of hb_top and hb_eng
    out += ["", "Port toggle coverage (every bit 0->1 and 1->0, summed over instances and "
            "both testbenches)"]
    for module in PORT_MODULES:
        hit = total = 0
        cold = defaultdict(list)
        for port, width in ports[module]:
            if (module, port, None) in toggle_excluded:
                continue
            for bit in range(width):
                if (module, port, bit) in toggle_excluded:
                    continue
                for edge in ("rise", "fall"):
                    if (module, port, bit, edge) not in toggles:
                        fail(f"no toggle data for {module}.{port}[{bit}]")
                    total += 1
                    if toggles[(module, port, bit, edge)]:
                        hit += 1
                    else:
                        cold[port].append(f"[{bit}] {edge}" if width > 1 else edge)
        out.append(f"{module}: {hit}/{total} {percent(hit, total):.1f}%")
        for port, points in cold.items():
            out.append(f"  never toggled: {port} {', '.join(points)}")

    # covergroup bins, every one listed
    declared = set()
    for source in sorted((ROOT / "dv/cov").glob("*.sv")):
        declared |= set(re.findall(r"^\s*covergroup\s+(\w+)", source.read_text(), re.M))
    absent = sorted(declared - {group for group, _ in bins})
    if absent:
        fail(f"no data for covergroups {', '.join(absent)}")
    out += ["", "Covergroup bins (hits)"]
    never = []
    for (group, name), count in sorted(bins.items()):
        out.append(f"{group}.{name} {count}")
        if not count:
            never.append(f"{group}.{name}")
    out += ["", f"Bins never hit: {len(never)} of {len(bins)}"] + never

    # the cover points of the test plan
    found = set(bins)
    problems = [f"{'.'.join(b)} has no data" for b in sorted(planned - found)]
    problems += [f"{'.'.join(b)} is not in the test plan" for b in sorted(found - planned)]
    problems += [f"{'.'.join(b)} is not hit and not listed as such"
                 for b in sorted(found & planned) if not bins[b] and b not in unreached]
    problems += [f"{'.'.join(b)} is listed as not hit but has {bins[b]} hits"
                 for b in sorted(unreached) if bins.get(b)]
    problems += [f"{'.'.join(b)} is listed as not hit but is no bin of the plan"
                 for b in sorted(set(unreached) - planned)]
    hit = sum(1 for b in found & planned if bins[b])
    plan_detail = (f"{len(planned)} bins of the test plan, {hit} hit, "
                   f"{sum(1 for b in unreached if b in found and not bins[b])} listed as not hit")
    if problems:
        plan_detail += f", {len(problems)} problems (listed below)"
    verdicts_plan = run_tests.Result("coverage_cover_points", not problems, plan_detail)
    out += ["", "Cover points of the test plan"] + ([f"  {p}" for p in problems] or ["  as listed"])
    if problems:
        status = 1

    out += ["", "Uncovered lines after exclusions"]
    for unit, _ in UNITS:
        out += [f"{unit}: {entry}" for entry in uncovered[unit]]
    out += ["", "Branch arms never taken after exclusions (file:line:column arm)"]
    for unit, _ in UNITS:
        out += [f"{unit}: {entry}" for entry in cold_arms[unit]]

    report = options.out / "coverage_report.txt"
    report.write_text("\n".join(out) + "\n")
    cut = out.index("Covergroup bins (hits)")
    print("\n".join(out[:cut] + out[out.index(f"Bins never hit: {len(never)} of {len(bins)}"):
                                   out.index("Uncovered lines after exclusions")]))
    for result in verdicts:
        run_tests.print_result(result, known)
    # a bin not hit is excused by the test plan's list only, not by the known issues
    run_tests.print_result(verdicts_plan, {})
    for problem in problems:
        print(f"  cover point: {problem}")
    print(f"coverage: full report in {report}, annotated sources in {options.out / 'annotated'}")
    return status


if __name__ == "__main__":
    sys.exit(main())

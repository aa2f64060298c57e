#!/usr/bin/env python3
"""Mutant draw and run."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "occurrence", "new", "test", "ci"]

# Files that hold no unit logic
EXCLUDED = {
    "eqr_pkg.sv",
    "eqr_top.sv",
    "eqr_ram_1p.sv",
    "eqr_ram_2p.sv",
    "eqr_reset_sync.sv",
    "eqr_nco_table.sv",
}

# Unit of each file, by name prefix
UNITS = [
    ("eqr_acq", "front"),
    ("eqr_nco", "demod"),
    ("eqr_demod", "demod"),
    ("eqr_booth", "demod"),
    ("eqr_integ", "integrator"),
    ("eqr_disc", "discriminator"),
    ("eqr_seq", "sequencer"),
    ("eqr_host", "host"),
    ("eqr_stream", "stream"),
    ("eqr_link", "link"),
]

# Operators, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r"(?<![<>=])>=", ">"),
    ("gt-to-ge", r"(?<![-<>=])>(?![>=])", ">="),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~", ""),
]

# Arithmetic datapath files; every other unit file is control logic
DATAPATH_FILES = {
    "eqr_acq_front.sv",
    "eqr_nco.sv",
    "eqr_demod.sv",
    "eqr_demod_tone.sv",
    "eqr_booth_encoder.sv",
    "eqr_booth_rows.sv",
    "eqr_integ_lane.sv",
    "eqr_disc_lane.sv",
}

# Reduced build for mutant runs, to keep each rebuild short
MUTANT_BUILD = ("2", "64", "1")

# Default test of each unit's mutants
UNIT_TESTS = {
    "front": "tb:eight_tones",
    "demod": "tb:eight_tones",
    "integrator": "tb:eight_tones",
    "discriminator": "tb:eight_tones",
    "sequencer": "tb:feedback",
    "host": "tb:registers",
    "stream": "tb:backpressure",
    "link": "tb:link_exchange",
}


def unit_of(name):
    for prefix, unit in UNITS:
        if name.startswith(prefix):
            return unit
    return None


def strip_comment(text):
    return text.split("//", 1)[0]


def candidate(text):
    code = strip_comment(text).strip()
    if not code or code.startswith(("import", "module", "localparam", "parameter", "input", "output")):
        return None
    if code.startswith(("logic", "typedef", "assert", "cover", "assume", "bind", "`", "for ", "for(")):
        return None
    # Skip resets, declarations, list entries and constant part selects
    if "rst_n" in code or code.endswith(",") or re.match(r"^\w+(\s*\[[^\]]*\])*\s+\w+\s*;", code):
        return None
    if re.match(r"^\w+_t\b", code):
        return None
    code = re.sub(r"\[[^\[\]]*\]", "[]", code)
    # Skip the nonblocking assignment itself
    body = re.sub(r"^[\w\[\]\.:\s'+-]*?<=", "", code, count=1)
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, body):
            return name, pattern, replacement
    return None


def collect():
    control, data = [], []
    rtl = os.path.join(ROOT, "rtl")
    for name in sorted(os.listdir(rtl)):
        if not name.endswith(".sv") or name in EXCLUDED:
            continue
        unit = unit_of(name)
        if unit is None:
            continue
        in_reset = False
        with open(os.path.join(rtl, name)) as handle:
            for number, text in enumerate(handle, 1):
                code = strip_comment(text).strip()
                # Skip reset branches
                if re.match(r"^if \(!rst_n\)", code):
                    in_reset = True
                    continue
                if in_reset:
                    if code.startswith("end else") or code == "end":
                        in_reset = False
                    continue
                found = candidate(text)
                if found is None:
                    continue
                row = "\t".join([name, str(number), unit])
                if name in DATAPATH_FILES:
                    data.append(row)
                else:
                    control.append(row)
    return control, data


def shuf(rows, count, seed):
    source = os.path.join(ROOT, "build", "mutants", "seed")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    result = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=" + source],
        input="\n".join(rows) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def mutate(text, pattern, replacement):
    code = strip_comment(text)
    prefix = re.match(r"^[\w\[\]\.:\s'+-]*?<=", code)
    start = prefix.end() if prefix else 0
    # Leave bit and part selects alone
    masked = re.sub(r"\[[^\[\]]*\]", lambda found: " " * len(found.group(0)), code)
    match = re.compile(pattern).search(masked, start)
    if match is None:
        return None
    return text[: match.start()] + replacement + text[match.end():]


def draw(args):
    if os.path.exists(TABLE) and not args.add:
        print("mutants: table exists, rows are only added with --add")
        return 1
    control, data = collect()
    print(f"mutants: {len(control)} control and {len(data)} data candidate lines")
    picked = [(row, "control") for row in shuf(control, args.count // 2, args.seed)]
    picked += [(row, "data") for row in shuf(data, args.count - args.count // 2, args.seed + "d")]
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for row, kind in picked:
        name, number, unit = row.split("\t")
        with open(os.path.join(ROOT, "rtl", name)) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        operator, pattern, replacement = candidate(text)
        new = mutate(text, pattern, replacement)
        with open(os.path.join(ROOT, "rtl", name)) as handle:
            before = handle.read().splitlines()[: int(number)]
        occurrence = sum(1 for earlier in before if earlier.strip() == text.strip())
        rows.append(
            {
                "id": f"M{next_id:02d}",
                "unit": unit,
                "file": "rtl/" + name,
                "line": number,
                "class": kind,
                "operator": operator,
                "old": text.strip(),
                "occurrence": str(occurrence),
                "new": new.strip(),
                "test": UNIT_TESTS[unit],
                "ci": "no",
            }
        )
        next_id += 1
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"mutants: table has {len(rows)} rows")
    return 0


def read_table():
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def listed_files():
    with open(os.path.join(ROOT, "rtl", "eqr.f")) as handle:
        return [line.split("//", 1)[0].strip() for line in handle if line.split("//", 1)[0].strip()]


def copies(path, old, revision=None):
    # Line numbers of the text in a file, now or at a commit
    if revision is None:
        full = os.path.join(ROOT, path)
        if not os.path.exists(full):
            return []
        with open(full) as handle:
            lines = handle.read().split("\n")
    else:
        shown = subprocess.run(["git", "-C", ROOT, "show", f"{revision}:{path}"],
                               capture_output=True, text=True)
        if shown.returncode != 0:
            return []
        lines = shown.stdout.split("\n")
    return [number for number, text in enumerate(lines, 1) if text.strip() == old]


def table_revision():
    # The last commit of the table, against which a moved line is recognized
    found = subprocess.run(["git", "-C", ROOT, "log", "-1", "--format=%H", "--", "dv/mutants/mutants.tsv"],
                           capture_output=True, text=True)
    if found.returncode != 0 or not found.stdout.strip():
        return None
    return found.stdout.strip()


def locate(row, moved, revision):
    # Give the file, line and occurrence of the row's text, None when it is gone, or the reason
    # when more than one file may have taken it
    occurrence = int(row["occurrence"])
    found = copies(row["file"], row["old"])
    if len(found) >= occurrence:
        return row["file"], found[occurrence - 1], occurrence

    # Copies left in the file keep their order, and the row is among those that moved
    remaining = occurrence - len(found)
    if row["file"] in moved:
        targets = [name for name in moved[row["file"]] if copies(name, row["old"])]
    else:
        if revision is None:
            return "the table has no commit to compare with, pass --moved"
        # A file takes the row only if the text is new there since the table was committed
        targets = [name for name in listed_files()
                   if name != row["file"] and copies(name, row["old"])
                   and not copies(name, row["old"], revision)]
    if not targets:
        return None
    if len(targets) > 1:
        return "text moved to " + ", ".join(targets) + ", pass --moved"
    lines = copies(targets[0], row["old"])
    if len(lines) < remaining:
        return None
    return targets[0], lines[remaining - 1], remaining


def prune(args):
    # Drop rows whose line is gone, follow lines that moved unchanged to another file
    rows = read_table()
    moved = {}
    for pair in args.moved:
        old, new = pair.split("=", 1)
        moved.setdefault(old, []).append(new)
    revision = args.since or table_revision()
    kept = []
    undecided = 0
    renumbered = 0
    for row in rows:
        place = locate(row, moved, revision)
        if place is None:
            print(f"mutants: {row['id']} {row['file']}:{row['line']} line gone, row leaves the table")
            continue
        if isinstance(place, str):
            print(f"mutants: {row['id']} {row['file']}:{row['line']} undecided, {place}")
            undecided += 1
            kept.append(row)
            continue
        name, number, occurrence = place
        if name != row["file"]:
            print(f"mutants: {row['id']} {row['file']}:{row['line']} moved to {name}:{number}")
            row["unit"] = unit_of(os.path.basename(name)) or row["unit"]
        elif row["line"] != str(number):
            renumbered += 1
        row["file"], row["line"], row["occurrence"] = name, str(number), str(occurrence)
        kept.append(row)
    if undecided:
        print(f"mutants: {undecided} rows undecided, table left unchanged")
        return 1
    write_table(kept)
    print(f"mutants: {renumbered} rows took their current line number")
    print(f"mutants: table has {len(kept)} rows")
    return 0


def refill(args):
    # Add rows up to the count, half control, taking the units with the fewest rows first
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    control, data = collect()
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for kind, candidates, target in (("control", control, args.count // 2),
                                     ("data", data, args.count - args.count // 2)):
        missing = target - sum(1 for row in rows if row["class"] == kind)
        if missing <= 0:
            continue
        by_unit = {}
        for entry in candidates:
            name, number, unit = entry.split("\t")
            by_unit.setdefault(unit, []).append(entry)
        for unit in by_unit:
            by_unit[unit] = shuf(by_unit[unit], len(by_unit[unit]), args.seed + unit)
        counts = {unit: sum(1 for row in rows if row["unit"] == unit) for unit in by_unit}
        order = sorted(counts, key=lambda unit: (counts[unit], unit))
        listing = ", ".join(f"{unit} {counts[unit]}" for unit in order)
        print(f"mutants: drawing {missing} {kind} rows, units by rows held: {listing}")

        # Take the next line of the unit that holds the fewest rows, ties by name
        while missing > 0 and any(by_unit.values()):
            counts = {unit: sum(1 for row in rows if row["unit"] == unit) for unit in by_unit}
            unit = min((unit for unit in by_unit if by_unit[unit]), key=lambda unit: (counts[unit], unit))
            name, number, _ = by_unit[unit].pop(0).split("\t")
            with open(os.path.join(ROOT, "rtl", name)) as handle:
                lines = handle.read().splitlines()
            text = lines[int(number) - 1]
            if ("rtl/" + name, text.strip()) in taken:
                continue
            operator, pattern, replacement = candidate(text)
            new = mutate(text, pattern, replacement)
            if new is None:
                continue
            occurrence = sum(1 for earlier in lines[: int(number)] if earlier.strip() == text.strip())
            rows.append({
                "id": f"M{next_id:02d}",
                "unit": unit,
                "file": "rtl/" + name,
                "line": number,
                "class": kind,
                "operator": operator,
                "old": text.strip(),
                "occurrence": str(occurrence),
                "new": new.strip(),
                "test": UNIT_TESTS[unit],
                "ci": "no",
            })
            taken.add(("rtl/" + name, text.strip()))
            print(f"mutants: M{next_id:02d} {kind} {unit} rtl/{name}:{number} {operator}")
            next_id += 1
            missing -= 1
    write_table(rows)
    print(f"mutants: table has {len(rows)} rows")
    return 0


def snapshot(jobs_root):
    # Take the committed tree, so that edits in progress never reach a mutant
    base = os.path.join(jobs_root, "base")
    shutil.rmtree(base, ignore_errors=True)
    os.makedirs(base)
    archive = subprocess.run(["git", "-C", ROOT, "archive", "HEAD"], capture_output=True, check=True)
    subprocess.run(["tar", "-x", "-C", base], input=archive.stdout, check=True)
    return base


def run_mutation(path, row):
    with open(path) as handle:
        lines = handle.read().split("\n")
    # Find the drawn line by its text and its occurrence among identical lines
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    occurrence = int(row["occurrence"])
    if len(matches) < occurrence:
        return "gone"
    index = matches[occurrence - 1]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return "applied"


def run_one(row, jobs_root, limit=900):
    work = os.path.join(jobs_root, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(jobs_root, "base"), work)
    if run_mutation(os.path.join(work, row["file"]), row) != "applied":
        return "gone"
    test = row["test"]
    size = ["NUM_TONES=" + MUTANT_BUILD[0], "MAX_WINDOW=" + MUTANT_BUILD[1], "NUM_PEERS=" + MUTANT_BUILD[2]]
    # Build the testbench at -O1, which halves the build of a one-scenario run
    size.append("TB_QUICK=1")
    if test.startswith("tb:"):
        build = ["make", "-C", work, "tb-build"] + size
        command = ["make", "-C", work, "tb-test", "SCENARIO=" + test[3:]] + size
    else:
        build = ["make", "-C", work, test.replace("-test", "-build")] + size
        command = ["make", "-C", work, test] + size
    # Run a proof target, such as window-equiv, without a build step
    if not test.startswith("tb:") and not test.endswith("-test"):
        build = None
    log = open(os.path.join(work, "mutant.log"), "w")
    if build is not None:
        built = subprocess.run(build, stdout=log, stderr=subprocess.STDOUT)
        if built.returncode != 0:
            return "build-error"
    try:
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=limit)
    except subprocess.TimeoutExpired:
        return "timeout"
    log.close()

    # A test name that the testbench does not know fails the run without testing anything
    with open(os.path.join(work, "mutant.log")) as handle:
        if "no scenario named" in handle.read():
            return "unknown-test"
    return "killed" if result.returncode != 0 else "survived"


def run(args):
    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    selected = [row for row in rows if (args.all or row["ci"] == "yes")]
    if args.ids:
        selected = [row for row in rows if row["id"] in args.ids.split(",")]
    # Run the rows against another test than their own
    if args.test:
        selected = [dict(row, test=args.test) for row in selected]
    # Fail a run that selects nothing, so that a wrong table or filter never passes
    if not selected:
        print("mutants: no rows selected, pass --all or --ids for rows outside CI")
        return 1
    jobs_root = os.path.join(ROOT, "build", "mutants", "jobs")
    snapshot(jobs_root)
    print(f"mutants: running {len(selected)} mutants, {args.jobs} at a time")
    failures = 0
    passed = 0

    def timed(row):
        start = time.time()
        return row, run_one(row, jobs_root, args.timeout), time.time() - start

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, spent in pool.map(timed, selected):
            print(f"mutants: {row['id']} {row['unit']} {row['file']}:{row['line']} {row['test']} {outcome} ({spent:.0f} s)")
            if outcome == "killed":
                passed += 1
            else:
                failures += 1
    print(f"{passed} passed, {failures} failed")
    return 1 if failures else 0


EQY_TEMPLATE = """[gold]
read_slang {defines} --top {top} {gold}
prep -top {top}

[gate]
read_slang {defines} --top {top} {gate}
prep -top {top}

[strategy sby]
use sby
depth 2
engine smtbmc yices
"""


def equiv(args):
    # Prove a surviving mutant equivalent to the original unit with eqy
    with open(TABLE) as handle:
        row = next(row for row in csv.DictReader(handle, delimiter="\t") if row["id"] == args.id)
    work = os.path.join(ROOT, "build", "mutants", "eqy", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    for side in ("gold", "gate"):
        os.makedirs(os.path.join(work, side))
        for name in args.files.split(","):
            shutil.copy(os.path.join(ROOT, name), os.path.join(work, side))
    if run_mutation(os.path.join(work, "gate", os.path.basename(row["file"])), row) != "applied":
        print(f"mutants: {row['id']} line gone")
        return 1
    listed = [os.path.basename(name) for name in args.files.split(",")]
    defines = "-DEQR_NUM_TONES=2 -DEQR_MAX_WINDOW=64 -DEQR_NUM_PEERS=1"
    with open(os.path.join(work, "equiv.eqy"), "w") as handle:
        handle.write(EQY_TEMPLATE.format(
            defines=defines,
            top=args.top,
            gold=" ".join("gold/" + name for name in listed),
            gate=" ".join("gate/" + name for name in listed)))
    print(f"mutants: proving {row['id']} equivalent on {args.top}")
    result = subprocess.run(["eqy", "-j", str(args.jobs), "-f", "equiv.eqy"], cwd=work,
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    # eqy leaves an empty file named after its verdict
    status = "PASS" if os.path.exists(os.path.join(work, "equiv", "PASS")) else "FAIL"
    print(f"mutants: {row['id']} equivalence {status}")
    return 0 if result.returncode == 0 and status == "PASS" else 1


def main():
    global TABLE
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=TABLE, help="mutant table, dv/mutants/mutants.tsv unless given")
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="eqr")
    draw_parser.add_argument("--add", action="store_true")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--all", action="store_true")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--test", default="", help="test to run instead of each row's own")
    run_parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit of a test in seconds")
    prune_parser = sub.add_parser("prune")
    prune_parser.add_argument("--moved", action="append", default=[], metavar="OLD=NEW",
                              help="RTL file that took lines of another, both as listed in rtl/eqr.f")
    prune_parser.add_argument("--since", default=None,
                              help="commit to compare with, the table's last commit unless given")
    refill_parser = sub.add_parser("refill")
    refill_parser.add_argument("--count", type=int, default=30)
    refill_parser.add_argument("--seed", default="eqr")
    equiv_parser = sub.add_parser("equiv")
    equiv_parser.add_argument("--id", required=True)
    equiv_parser.add_argument("--top", required=True)
    equiv_parser.add_argument("--files", required=True)
    equiv_parser.add_argument("--jobs", type=int, default=6)
    args = parser.parse_args()
    TABLE = os.path.abspath(args.table)
    if args.command == "draw":
        return draw(args)
    if args.command == "equiv":
        return equiv(args)
    if args.command == "prune":
        return prune(args)
    if args.command == "refill":
        return refill(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())

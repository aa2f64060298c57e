#!/usr/bin/env python3
# RTL coverage report

import argparse
import collections
import pathlib
import sys

HEADER = "# SystemC::Coverage-3"


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        part = part.strip()
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def compact(lines):
    ranges = []
    for line in sorted(lines):
        if ranges and line == ranges[-1][1] + 1:
            ranges[-1][1] = line
        else:
            ranges.append([line, line])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in ranges)


def read_points(path):
    # Sum each point over its instances, because a source line counts once whichever instance ran it
    points = collections.OrderedDict()
    with open(path, encoding="utf-8", errors="replace") as data:
        header = data.readline().rstrip("\n")
        if header != HEADER:
            raise ValueError(f"{path} does not start with '{HEADER}'")
        for number, text in enumerate(data, start=2):
            if not text.startswith("C '"):
                continue
            try:
                key, count = text[3:].rstrip("\n").rsplit("' ", 1)
                fields = dict(item.split("\x02", 1) for item in key.split("\x01")[1:])
                count = int(count)
                name = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"],
                        fields.get("o", ""))
            except (KeyError, ValueError) as error:
                raise ValueError(f"{path}:{number}: cannot read point ({error})") from None
            point = points.setdefault(name, {"count": 0, "span": set(), "instances": set()})
            point["count"] += count
            point["span"] |= parse_lines(fields.get("S", "")) or {name[1]}
            point["instances"].add(fields.get("h", ""))
    return points


def read_filelist(path):
    files = []
    for text in pathlib.Path(path).read_text().splitlines():
        text = text.split("//")[0].strip()
        if text and not text.startswith("+") and not text.startswith("-"):
            files.append(text)
    return files


def read_exclusions(path, rtl_files):
    exclusions = []
    errors = []
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), start=1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        where = f"{path}:{number}"
        if len(fields) != 4 or not all(fields):
            errors.append(f"{where}: want 'file | lines [arm] | code | reason'")
            continue
        file, span, code, reason = fields
        if file not in rtl_files:
            errors.append(f"{where}: {file} is not an RTL file of the file list")
            continue
        span, _, arm = span.partition(" ")
        try:
            first, _, last = span.partition("-")
            first = int(first)
            last = int(last) if last else first
        except ValueError:
            errors.append(f"{where}: bad line range '{span}'")
            continue
        source = pathlib.Path(file).read_text().splitlines()

        # Check the code text so that an exclusion never drifts onto other lines
        if first < 1 or last < first or last > len(source) or code not in source[first - 1]:
            errors.append(f"{where}: line {first} of {file} no longer reads '{code}'")
            continue
        exclusions.append({"where": where, "file": file, "first": first, "last": last,
                           "arm": arm.strip(), "reason": reason, "points": 0, "hit": []})
    return exclusions, errors


def exclusion_of(exclusions, file, line, comment):
    for exclusion in exclusions:
        if exclusion["arm"] and exclusion["arm"] != comment:
            continue
        if exclusion["file"] == file and exclusion["first"] <= line <= exclusion["last"]:
            return exclusion
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def check_runs(runs, scenarios, known_failing):
    errors = []
    for name in scenarios + ["rest"]:
        status = pathlib.Path(runs, f"{name}.status")
        data = pathlib.Path(runs, f"{name}.dat")
        if not status.exists():
            errors.append(f"scenario {name} did not run")
        elif status.read_text().strip() != "0" and name in known_failing:
            print(f"coverage: scenario {name} failed as listed in the README's known issues")
        elif status.read_text().strip() != "0":
            errors.append(f"scenario {name} failed, see {runs}/{name}.log")
        elif name != "rest" and (not data.exists() or data.stat().st_size == 0):
            errors.append(f"scenario {name} left no coverage data")
    return errors


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover point coverage of the RTL")
    parser.add_argument("--data")
    parser.add_argument("--filelist")
    parser.add_argument("--exclusions")
    parser.add_argument("--runs")
    parser.add_argument("--scenarios", nargs="*", default=[])
    parser.add_argument("--known-failing", nargs="*", default=[])
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--detail", help="file for the uncovered lines and branches")
    parser.add_argument("--runs-only", action="store_true", help="check the scenario runs and stop")
    args = parser.parse_args()
    errors = []

    # Check only the scenario results, for the test suite
    if args.runs_only:
        if not args.runs or not args.scenarios:
            parser.error("--runs-only needs --runs and --scenarios")
        errors = check_runs(args.runs, args.scenarios, args.known_failing)
        for error in errors:
            print(f"tb-suite: {error}")
        print(f"tb-suite: {'FAIL' if errors else 'PASS'}, {len(args.scenarios)} scenarios and the rest, "
              f"{len(errors)} failed or missing")
        return 1 if errors else 0
    if not (args.data and args.filelist and args.exclusions):
        parser.error("--data, --filelist and --exclusions are needed for the coverage report")

    # Read the inputs
    if args.runs:
        errors += check_runs(args.runs, args.scenarios, args.known_failing)
    rtl_files = [file for file in read_filelist(args.filelist) if not file.startswith("rtl/sva/")]
    try:
        points = read_points(args.data)
    except (OSError, ValueError) as error:
        print(f"coverage: FAIL, cannot read the coverage data: {error}")
        return 1
    exclusions, exclusion_errors = read_exclusions(args.exclusions, rtl_files)
    errors += exclusion_errors
    print(f"coverage: {len(points)} points in {args.data}, {len(exclusions)} exclusions")

    # Sort line and branch points by RTL file
    lines = {file: collections.defaultdict(list) for file in rtl_files}
    branches = {file: [] for file in rtl_files}
    covers = []
    for (file, line, column, kind, comment), point in points.items():
        if kind == "user":
            covers.append((file, line, comment, point))
            continue
        if file not in lines or kind not in ("line", "branch"):
            continue
        exclusion = exclusion_of(exclusions, file, line, comment)
        if exclusion:
            exclusion["points"] += 1
            if point["count"]:
                exclusion["hit"].append(f"{kind} {comment} at line {line}")
            continue
        if kind == "line":
            for span_line in point["span"]:
                lines[file][span_line].append(point["count"] > 0)
        else:
            branches[file].append((line, comment, point["count"] > 0))

    # Check the exclusions against the data
    for exclusion in exclusions:
        if exclusion["points"] == 0:
            errors.append(f"{exclusion['where']}: exclusion matches no coverage point")
        for hit in exclusion["hit"]:
            errors.append(f"{exclusion['where']}: excluded {hit} was executed")

    # Report lines and branches per file
    if not any(lines[file] or branches[file] for file in rtl_files):
        errors.append("no line or branch point of an RTL file in the data")
    detail = []
    total = [0, 0, 0, 0]
    print(f"{'file':34} {'lines':>15} {'branches':>15}")
    for file in rtl_files:
        line_total = len(lines[file])
        line_hit = sum(1 for hits in lines[file].values() if all(hits))
        branch_total = len(branches[file])
        branch_hit = sum(1 for _, _, hit in branches[file] if hit)
        if line_total + branch_total == 0:
            print(f"{file:34} {'no code':>15}")
            continue
        for figure, hit, count in (("lines", line_hit, line_total),
                                   ("branches", branch_hit, branch_total)):
            # The limit applies to the total; a file below it is reported to point at the gap
            if percent(hit, count) < args.limit:
                detail.append(f"{file}: {figure} {percent(hit, count):.1f}% below {args.limit:.0f}%")
        total = [total[0] + line_hit, total[1] + line_total,
                 total[2] + branch_hit, total[3] + branch_total]
        print(f"{file:34} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
              f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
        missed_lines = [line for line, hits in lines[file].items() if not all(hits)]
        missed_branches = sorted((line, comment) for line, comment, hit in branches[file] if not hit)
        if missed_lines:
            detail.append(f"{file}: lines {compact(missed_lines)}")
        if missed_branches:
            detail.append(f"{file}: branches "
                          + ", ".join(f"{line} {comment}" for line, comment in missed_branches))
    print(f"{'total':34} {total[0]:5}/{total[1]:<5} {percent(total[0], total[1]):5.1f}%"
          f" {total[2]:5}/{total[3]:<5} {percent(total[2], total[3]):5.1f}%")
    for figure, hit, count in (("lines", total[0], total[1]), ("branches", total[2], total[3])):
        if percent(hit, count) < args.limit:
            errors.append(f"total {figure} {percent(hit, count):.1f}% below {args.limit:.0f}%")

    # Report the cover points
    if not covers:
        errors.append("no cover point in the data, so the cover properties were not built")
    hit_covers = sum(1 for *_, point in covers if point["count"])
    print(f"coverage: cover points hit {hit_covers} of {len(covers)}")
    for file, line, comment, point in covers:
        state = "hit" if point["count"] else "MISSED"
        print(f"  {state:6} {point['count']:8}  {file}:{line} {comment}")
        if not point["count"]:
            errors.append(f"cover point {file}:{line} {comment} never hit")

    # Keep the uncovered lines for whoever closes the gaps
    if args.detail:
        pathlib.Path(args.detail).write_text("\n".join(detail) + "\n")
        print(f"coverage: uncovered lines and branches written to {args.detail}")

    for error in errors:
        print(f"coverage: {error}")
    print(f"coverage: {'FAIL' if errors else 'PASS'}, limit {args.limit:.0f}% of lines and branches")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

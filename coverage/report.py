#!/usr/bin/env python3
"""Line, branch and cover point report of the merged coverage data, with exclusions."""

import argparse
import fnmatch
import os
import re
import sys


class ParseError(Exception):
    pass


def read_text(path):
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read().splitlines()


# Runs. A known issue of an attached build is listed as attached/NAME, as
# the test runner does.
def check_runs(run_dir, known):
    failures = []
    data_files = []
    jobs_path = os.path.join(run_dir, "jobs.txt")
    prefix = "attached/" if os.path.basename(os.path.normpath(run_dir)).startswith("attached-") else ""
    for number, line in enumerate(read_text(jobs_path), 1):
        fields = line.split()
        if len(fields) < 3:
            raise ParseError(f"{jobs_path}:{number}: '{line}' is not 'LABEL SEED BINARY ...'")
        label = fields[0]
        log = os.path.join(run_dir, "logs", label + ".log")
        status_file = os.path.join(run_dir, "logs", label + ".status")
        data = os.path.join(run_dir, "data", label + ".dat")
        status = read_text(status_file)[0].strip() if os.path.isfile(status_file) else "no status"
        known_failure = status != "0" and prefix + label.rsplit("-", 1)[0] in known
        if known_failure:
            print(f"coverage: {label} failed as a listed known issue, its data still counts")
        elif status != "0":
            verdict = f"exit {status}" if status.isdigit() else status
            failures.append(f"{label}: {verdict}, see {log}")
        elif any(re.search(r"(^|\] )%(Error|Fatal)", text) for text in read_text(log)):
            failures.append(f"{label}: error message in {log}")
        if os.path.isfile(data):
            data_files.append(data)
        elif known_failure:
            print(f"coverage: {label} stopped before writing {data}, so it adds no data")
        else:
            failures.append(f"{label}: data file {data} is missing")
    if not data_files and not failures:
        failures.append(f"{jobs_path} lists no run")
    return failures, data_files


# lcov data as written by verilator_coverage
def read_info(path, root):
    files = {}
    current = None
    for number, line in enumerate(read_text(path), 1):
        where = f"{path}:{number}"
        if not line or line.startswith("TN:"):
            continue
        tag, _, value = line.partition(":")
        if tag == "SF":
            name = os.path.relpath(os.path.abspath(value), root)
            current = files.setdefault(name, {})
        elif tag == "end_of_record":
            current = None
        elif current is None:
            raise ParseError(f"{where}: '{line}' outside a file record")
        elif tag == "DA":
            fields = value.split(",")
            if len(fields) < 2 or not fields[0].isdigit() or not fields[1].isdigit():
                raise ParseError(f"{where}: cannot parse '{line}'")
            row = int(fields[0])
            current[row] = current.get(row, 0) + int(fields[1])
        elif tag == "BRDA":
            # Branches come from the raw points, which keep one arm per point
            if not re.fullmatch(r"\d+,[^,]*,[^,]*,(\d+|-)", value):
                raise ParseError(f"{where}: cannot parse '{line}'")
        elif tag in ("BRF", "BRH", "LF", "LH", "FNF", "FNH"):
            if not value.isdigit():
                raise ParseError(f"{where}: cannot parse '{line}'")
        else:
            raise ParseError(f"{where}: unknown record '{line}'")
    return files


# Raw points, for the user cover points
def read_points(path):
    points = []
    lines = read_text(path)
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ParseError(f"{path}:1: not a coverage data file")
    for number, line in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ParseError(f"{path}:{number}: cannot parse '{line}'")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


# Branch arms: every line or branch point other than a plain block, summed
# over the instances and testbenches that share its place in the source
def read_branches(points, root):
    files = {}
    for fields, count in points:
        if fields.get("t") not in ("line", "branch") or fields.get("o") == "block":
            continue
        name = os.path.relpath(os.path.abspath(fields.get("f", "")), root)
        row = int(fields.get("l", "0"))
        span = set()
        for part in filter(None, fields.get("S", "").split(",")):
            first, _, last = part.partition("-")
            span.update(range(int(first), int(last or first) + 1))
        key = (row, int(fields.get("n", "0")), fields.get("o", ""))
        arm = files.setdefault(name, {}).setdefault(key, {"count": 0, "span": span or {row}})
        arm["count"] += count
    return files


# Exclusions: FILE LINES REASON, LINES one of N, N-M, /regex/ or /regex/../regex/
def read_exclusions(path):
    rules = []
    for number, line in enumerate(read_text(path), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split(None, 2)
        where = f"{path}:{number}"
        if len(fields) < 3 or not fields[2].strip():
            raise ParseError(f"{where}: '{line}' needs a file, lines and a reason")
        spec = fields[1]
        if re.fullmatch(r"\d+(-\d+)?", spec):
            first, _, last = spec.partition("-")
            kind = ("range", int(first), int(last or first))
        elif match := re.fullmatch(r"/(.+)/\.\./(.+)/", spec):
            kind = ("region", re.compile(match.group(1)), re.compile(match.group(2)))
        elif match := re.fullmatch(r"/(.+)/", spec):
            kind = ("pattern", re.compile(match.group(1)))
        else:
            raise ParseError(f"{where}: cannot parse the lines '{spec}'")
        rules.append({"where": where, "glob": fields[0], "kind": kind, "spec": spec, "reason": fields[2].strip(), "used": 0, "rows": 0})
    return rules


def excluded_rows(rule, source):
    kind = rule["kind"]
    rows = set()
    if kind[0] == "range":
        rows.update(range(kind[1], kind[2] + 1))
    elif kind[0] == "pattern":
        rows.update(row for row, text in enumerate(source, 1) if kind[1].search(text))
    else:
        start = None
        for row, text in enumerate(source, 1):
            if start is None and kind[1].search(text):
                start = row
            elif start is not None and kind[2].search(text):
                rows.update(range(start, row + 1))
                start = None
        if start is not None:
            raise ParseError(f"{rule['where']}: region opened at line {start} is never closed")
    return rows


def ranges(rows):
    groups = []
    for row in sorted(rows):
        if groups and row == groups[-1][1] + 1:
            groups[-1][1] = row
        else:
            groups.append([row, row])
    return groups


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# Cover points listed in the test plan
def plan_cover_points(path):
    lines = read_text(path)
    points = []
    inside = False
    for index, line in enumerate(lines):
        underline = index + 1 < len(lines) and re.fullmatch(r"-{3,}|={3,}", lines[index + 1])
        if underline:
            inside = line.strip() == "Cover points"
            continue
        if inside and line.startswith("* "):
            points.append(line[2:].strip())
        elif inside and points and line.startswith("  ") and line.strip():
            points[-1] += " " + line.strip()
    return points


# A cover point is its statement and generate scope, summed over the
# instances and testbenches that count it. Per-instance data spells a scope
# as g_name__BRA__k__KET__.
def cover_label(fields):
    hier = fields.get("h", "")
    for old, new in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
        hier = hier.replace(old, new)
    parts = hier.split(".")
    label = [parts[-1]] if parts[-1] else []
    for part in reversed(parts[:-1]):
        if not part.startswith("g_"):
            break
        label.insert(0, part)
    return ".".join(label) or fields.get("o", "cover")


def natural(text):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", text)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--info", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--runs", required=True, action="append", help="folder of runs with its jobs.txt, logs and data")
    parser.add_argument("--exclusions", required=True, action="append")
    parser.add_argument("--plan", required=True)
    parser.add_argument("--sources", required=True, help="file list of the build's RTL")
    parser.add_argument("--unused", action="append", default=[], help="RTL file of the list that the build does not instantiate")
    parser.add_argument("--known", help="known issues, one NAME REASON a line")
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    root = os.getcwd()
    problems = []
    notes = []

    try:
        known = set()
        if args.known and os.path.isfile(args.known):
            known = {line.split()[0] for line in read_text(args.known) if line.strip() and not line.startswith("#")}
        for run_dir in args.runs:
            failures, _ = check_runs(run_dir, known)
            problems += failures
        info = read_info(args.info, root)
        points = read_points(args.data)
        arms = read_branches(points, root)
        rules = [rule for path in args.exclusions for rule in read_exclusions(path)]
        sources = sorted(
            line.strip() for line in read_text(args.sources)
            if line.strip().startswith("rtl/") and line.strip().endswith(".sv") and line.strip() not in args.unused
        )
    except (OSError, ParseError) as error:
        print(f"coverage: {error}")
        print("coverage: FAILED")
        return 1

    rows = []
    missed = []
    totals = [0, 0, 0, 0]
    for name in sources:
        source = read_text(name)
        record = info.get(name, {})
        record_arms = arms.get(name, {})
        skip = set()
        for rule in rules:
            if fnmatch.fnmatch(name, rule["glob"]):
                try:
                    found = excluded_rows(rule, source)
                except ParseError as error:
                    problems.append(str(error))
                    continue
                rule["used"] += sum(1 for row in found if row in record)
                rule["used"] += sum(1 for arm in record_arms.values() if arm["span"] & found)
                if not record and not record_arms:
                    rule["rows"] += len(found)
                skip.update(found)
        lines = {row: count for row, count in record.items() if row not in skip}
        branches = {key: arm["count"] for key, arm in record_arms.items() if not arm["span"] & skip}
        if not lines and not branches:
            kept = [text for row, text in enumerate(source, 1) if row not in skip]
            if any(re.match(r"\s*(always\w*|initial|final|function|task)\b", text) for text in kept):
                problems.append(f"{name}: procedural code but no coverage points outside the exclusions")
            else:
                notes.append(f"{name}: no procedural code, so no lines or branches to measure")
            continue
        line_hit = sum(1 for count in lines.values() if count)
        branch_hit = sum(1 for count in branches.values() if count)
        excluded = (len(record) - len(lines), len(record_arms) - len(branches))
        rows.append((name, line_hit, len(lines), branch_hit, len(branches), excluded))
        totals = [a + b for a, b in zip(totals, (line_hit, len(lines), branch_hit, len(branches)))]
        missed_lines = [row for row, count in lines.items() if not count]
        missed_branches = sorted(key for key, count in branches.items() if not count)
        if missed_lines or missed_branches:
            missed.append((name, source, missed_lines, missed_branches, record_arms))

    # A rule on a file without coverage points counts the source lines it takes
    for rule in rules:
        if not rule["used"] and not rule["rows"]:
            problems.append(f"{rule['where']}: exclusion matches no line or branch")

    print(f"{'RTL file':26} {'lines':>18} {'branches':>18}   excluded")
    for name, line_hit, line_all, branch_hit, branch_all, excluded in rows:
        print(
            f"{name:26} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f}%"
            f" {branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}%"
            f"   {excluded[0]} lines, {excluded[1]} branches"
        )
        for label, hit, count in (("lines", line_hit, line_all), ("branches", branch_hit, branch_all)):
            if percent(hit, count) < args.target:
                problems.append(f"{name}: {label} {percent(hit, count):.1f}% below {args.target:g}%")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(
        f"{'total':26} {totals[0]:5}/{totals[1]:<5} {line_total:5.1f}%"
        f" {totals[2]:5}/{totals[3]:<5} {branch_total:5.1f}%"
    )
    for note in notes:
        print(note)
    if line_total < args.target:
        problems.append(f"total lines {line_total:.1f}% below {args.target:g}%")
    if branch_total < args.target:
        problems.append(f"total branches {branch_total:.1f}% below {args.target:g}%")

    print("\nExclusions")
    for rule in rules:
        used = f"{rule['used']} lines and branches" if rule["used"] else f"{rule['rows']} source lines without points"
        print(f"  {rule['glob']} {rule['spec']} ({used}): {rule['reason']}")

    # Missed lines and branches, grouped
    if missed:
        print("\nMissed lines and branches")
    for name, source, missed_lines, missed_branches, record_arms in missed:
        print(f"  {name}")
        for first, last in ranges(missed_lines):
            span = f"{first}" if first == last else f"{first}-{last}"
            print(f"    lines  {span:9} {source[first - 1].strip()[:66]}")
        for key in missed_branches:
            row, _, kind = key
            body = min(record_arms[key]["span"])
            print(f"    branch {row:<9} {kind} arm at {body}: {source[body - 1].strip()[:50]}")

    # Cover points of the test plan
    plan = plan_cover_points(args.plan)
    user = {}
    for fields, count in points:
        if fields.get("t") == "user":
            key = (fields.get("f", ""), int(fields.get("l", 0)), cover_label(fields))
            user[key] = user.get(key, 0) + count
    print("\nCover points")
    if not plan:
        problems.append(f"{args.plan}: no cover points found in its 'Cover points' section")
    if user:
        for (name, row, label), count in sorted(user.items(), key=lambda item: (item[0][0], item[0][1], natural(item[0][2]))):
            print(f"  {count:8}  {name}:{row} {label}")
            if not count:
                problems.append(f"cover point {name}:{row} {label} never hit")
    else:
        print(f"  The testbench counts none of the {len(plan)} cover points of the test plan:")
        for text in plan:
            print(f"    not counted: {text}")
        problems.append("the test plan's cover points are not counted, so they cannot be checked")

    print()
    for problem in problems:
        print(f"coverage: {problem}")
    if problems:
        print("coverage: FAILED")
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import collections
import json
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TARGET = 90.0
COVER_SECTION = "Cover points"


# DATA FILES
def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, _, value = item.partition("\x02")
            fields[name] = value
    return fields


def read_data(path):
    points = []
    with open(path, errors="replace") as handle:
        for raw in handle:
            match = re.match(r"C '(.*)' (\d+)\s*$", raw)
            if match:
                points.append((parse_point(match.group(1)), int(match.group(2))))
    return points


def span_lines(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# RTL FILES
def rtl_files(file_list):
    folder = os.path.dirname(os.path.abspath(file_list))
    files = []
    with open(file_list) as handle:
        for raw in handle:
            word = raw.split("//", 1)[0].strip()
            if word and not word.startswith(("+", "-")):
                files.append(os.path.normpath(os.path.join(folder, word)))
    return files


def source_lines(path):
    with open(path, errors="replace") as handle:
        return handle.read().split("\n")


# EXCLUSIONS
# Each entry is "file | kind | text | reason". It excludes the coverage points
# of that kind (line, branch or all) on every line of the file that contains
# the text, so that entries follow the code when lines move. A text "A .. B"
# takes every line from one that contains A to the next that contains B. The
# kind "file" declares a file without coverage points, and its text is unused.
class Exclusion:
    def __init__(self, where, path, kind, text, reason):
        self.where = where
        self.path = path
        self.kind = kind
        self.text = text
        self.reason = reason
        self.lines = set()
        self.points = 0


def matching_lines(text, pattern):
    first, _, last = pattern.partition(" .. ")
    lines = set()
    inside = False
    for number, line in enumerate(text, 1):
        if not inside and first in line:
            inside = bool(last)
            lines.add(number)
            if inside and last in line[line.index(first) + len(first):]:
                inside = False
        elif inside:
            lines.add(number)
            inside = last not in line
    return lines


def read_exclusions(path, errors):
    exclusions = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            where = f"{os.path.relpath(path, ROOT)}:{number}"
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != 4 or parts[1] not in ("line", "branch", "all", "file") or not all(parts):
                errors.append(f"{where}: expected 'file | line, branch, all or file | text | reason'")
                continue
            full = os.path.normpath(os.path.join(ROOT, parts[0]))
            if not os.path.exists(full):
                errors.append(f"{where}: no file {parts[0]}")
                continue
            exclusion = Exclusion(where, full, parts[1], parts[2], parts[3])
            exclusion.lines = matching_lines(source_lines(full), parts[2])
            exclusions.append(exclusion)
    return exclusions


def excluded_by(exclusions, path, kind, lines):
    for exclusion in exclusions:
        if exclusion.path == path and exclusion.kind in (kind, "all") and lines & exclusion.lines:
            return exclusion
    return None


# COVER POINTS OF THE TEST PLAN
def plan_cover_points(plan, errors):
    """Reads the names in the first column of the tables under the cover-point heading."""
    lines = source_lines(plan)
    try:
        start = lines.index(COVER_SECTION)
    except ValueError:
        errors.append(f"{os.path.relpath(plan, ROOT)} has no section '{COVER_SECTION}'")
        return []
    names = []
    for index in range(start + 2, len(lines)):
        if index + 1 < len(lines) and re.fullmatch(r"([-=~^])\1{2,}", lines[index + 1]):
            break
        match = re.match(r"\s*\* - ``(\w+)``\s*$", lines[index])
        if match:
            names.append(match.group(1))
    if not names:
        errors.append(f"the section '{COVER_SECTION}' of {os.path.relpath(plan, ROOT)} "
                      "names no cover point")
    return names


# FIGURES
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(
        description="Merges the data of a coverage run and checks lines, branches and cover points.")
    parser.add_argument("--results", default=os.path.join(ROOT, "build", "coverage", "results.json"))
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl", "shk.f"))
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
    parser.add_argument("--plan", default=os.path.join(ROOT, "doc", "test_plan.rst"))
    parser.add_argument("--target", type=float, default=TARGET, help="percent of lines and branches")
    parser.add_argument("--since", help="a file touched before the run; RTL edited later fails")
    args = parser.parse_args()

    errors = []

    # Data of every passing test
    data_files = []
    if not os.path.exists(args.results):
        errors.append(f"no test results in {args.results}")
        results = []
    else:
        with open(args.results) as handle:
            results = [entry for entry in json.load(handle) if "name" in entry]
    skipped = [entry for entry in results if entry["result"] != "PASS"]
    for entry in results:
        if entry["result"] != "PASS":
            continue
        path = os.path.join(entry["folder"], "coverage.dat")
        if os.path.exists(path):
            data_files.append(path)
        else:
            errors.append(f"{entry['name']} seed {entry['seed']} passed but left no coverage data")
    if not data_files:
        errors.append("no coverage data")

    merged = os.path.join(args.out, "merged.dat")
    points = []
    if data_files:
        subprocess.run(["verilator_coverage", "--write", merged] + data_files, check=True)
        annotated = os.path.join(args.out, "annotated")
        subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1",
                        merged], check=True, stdout=subprocess.DEVNULL)
        points = read_data(merged)

    files = rtl_files(args.rtl)
    exclusions = read_exclusions(args.exclusions, errors)

    # Builds of a run must all see the same RTL, and the report reads it again.
    if args.since:
        if not os.path.exists(args.since):
            errors.append(f"no start stamp {args.since}")
        else:
            start = os.path.getmtime(args.since)
            for path in files:
                if os.path.getmtime(path) > start:
                    errors.append(f"{os.path.relpath(path, ROOT)} changed during the run")

    # Counts summed over instances, for each point of each RTL file
    by_point = collections.defaultdict(int)
    spans = {}
    user = collections.defaultdict(int)
    for fields, count in points:
        kind = fields.get("t")
        if kind == "user":
            user[fields.get("o", "")] += count
            continue
        if kind not in ("line", "branch"):
            continue
        path = os.path.normpath(os.path.join(ROOT, fields.get("f", "")))
        if path not in files:
            continue
        key = (path, kind, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        by_point[key] += count
        if kind == "line" or key not in spans:
            spans[key] = span_lines(fields.get("S"), int(fields["l"]))

    # Lines and branches per file
    line_state = collections.defaultdict(dict)
    branch_state = collections.defaultdict(dict)
    for key, count in by_point.items():
        path, kind, line, _, comment = key
        lines = spans[key] if kind == "line" else {line}
        exclusion = excluded_by(exclusions, path, kind, lines)
        if exclusion:
            exclusion.points += 1
            continue
        if kind == "line":
            for number in lines:
                line_state[path][number] = line_state[path].get(number, True) and count > 0
        else:
            branch_state[path][key] = count > 0

    rows = []
    total = [0, 0, 0, 0]
    for path in files:
        lines = line_state.get(path, {})
        branches = branch_state.get(path, {})
        figures = [sum(lines.values()), len(lines), sum(branches.values()), len(branches)]
        declared = [item for item in exclusions if item.path == path and item.kind == "file"]
        if any(key[0] == path for key in by_point):
            for item in declared:
                errors.append(f"{item.where}: {os.path.relpath(path, ROOT)} has coverage points")
        elif declared:
            for item in declared:
                item.points = 1
        else:
            errors.append(f"{os.path.relpath(path, ROOT)}: no coverage data")
        rows.append((os.path.relpath(path, ROOT), figures))
        total = [a + b for a, b in zip(total, figures)]

    # REPORT
    out = []
    out.append(f"{'file':<28} {'lines':>15} {'%':>6}   {'branches':>15} {'%':>6}")
    for name, (line_hit, line_total, branch_hit, branch_total) in rows + [("total", total)]:
        out.append(f"{name:<28} {line_hit:>7}/{line_total:<7} {percent(line_hit, line_total):6.1f}"
                   f"   {branch_hit:>7}/{branch_total:<7} {percent(branch_hit, branch_total):6.1f}")
    out.append("")
    out.append(f"{len(data_files)} data files, from the passing tests of {args.results}")
    for entry in skipped:
        out.append(f"not counted: {entry['name']} seed {entry['seed']} ({entry['result']})")
    out.append("")

    out.append("Uncovered lines and branches:")
    for path in files:
        text = source_lines(path)
        missed = sorted({number for number, hit in line_state.get(path, {}).items() if not hit}
                        | {key[2] for key, hit in branch_state.get(path, {}).items() if not hit})
        for number in missed:
            kinds = []
            if line_state.get(path, {}).get(number) is False:
                kinds.append("line")
            kinds += sorted(key[4] for key, hit in branch_state.get(path, {}).items()
                            if key[2] == number and not hit)
            source = text[number - 1].strip() if number <= len(text) else ""
            out.append(f"  {os.path.relpath(path, ROOT)}:{number} [{','.join(kinds)}] {source}")
    out.append("")

    out.append("Exclusions:")
    for exclusion in exclusions:
        counted = "no points" if exclusion.kind == "file" else f"{exclusion.points} points"
        out.append(f"  {exclusion.where}: {counted}, {exclusion.reason}")
        if not exclusion.points:
            errors.append(f"{exclusion.where}: the exclusion matches no coverage point")
    out.append("")

    out.append("Cover points:")
    for name in plan_cover_points(args.plan, errors):
        count = user.get(name)
        out.append(f"  {name:<36} {'not built' if count is None else count}")
        if not count:
            errors.append(f"cover point {name} " + ("is not in the data" if count is None
                                                    else "was never hit"))
    out.append("")

    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    if line_percent < args.target:
        errors.append(f"line coverage {line_percent:.1f} % is below {args.target:g} %")
    if branch_percent < args.target:
        errors.append(f"branch coverage {branch_percent:.1f} % is below {args.target:g} %")
    for error in errors:
        out.append(f"ERROR {error}")
    out.append(f"coverage: lines {line_percent:.1f} %, branches {branch_percent:.1f} %: "
               + ("FAILED" if errors else "passed"))

    report = "\n".join(out) + "\n"
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write(report)
    print(report, end="")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

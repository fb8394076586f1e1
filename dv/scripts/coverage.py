#!/usr/bin/env python3
"""Line, branch and cover point figures of the RTL from the coverage.dat files of make test."""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0
ARM_NAMES = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--cover-points", default="dv/coverage/cover_points.txt")
    parser.add_argument("--plan", default="doc/verification.rst")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--files", action="store_true", help="print the figures of every file")
    parser.add_argument("--misses", action="store_true", help="print every branch never taken")
    return parser.parse_args()


def read_dat(path):
    points = {}
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            points[match.group(1)] = (fields, int(match.group(2)))
    return points


def statement_lines(fields):
    lines = set()
    for part in fields.get("S", fields.get("l", "")).split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


# Exclusions: "file-glob[:line[-line]] reason", the reason being mandatory
def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 1)
            if len(parts) < 2 or len(parts[1].split()) < 3:
                sys.exit(f"{path}:{number}: an exclusion needs a reason")
            where, reason = parts
            match = re.match(r"([^:]+)(?::(\d+)(?:-(\d+))?)?$", where)
            if not match:
                sys.exit(f"{path}:{number}: cannot read {where!r}")
            first = int(match.group(2)) if match.group(2) else None
            last = int(match.group(3)) if match.group(3) else first
            rules.append({"glob": match.group(1), "first": first, "last": last, "reason": reason,
                          "where": where, "points": 0})
    return rules


def excluded(rules, filename, lines):
    for rule in rules:
        if not fnmatch.fnmatch(filename, rule["glob"]):
            continue
        if rule["first"] is None or all(rule["first"] <= line <= rule["last"] for line in lines):
            rule["points"] += 1
            return True
    return False


# Cover points: the rows of the plan's table, each with an id and its sources
def read_plan(path):
    with open(path) as handle:
        text = handle.read().split("\n")
    start = text.index("Cover points")
    rows, rules = [], 0
    for line in text[start:]:
        if line.startswith("====="):
            rules += 1
            if rules == 3:
                break
        elif rules == 2 and line.strip():
            cells = re.split(r"\s{2,}", line.strip())
            rows.append(cells[0])
    return rows


def read_cover_map(path):
    sources = defaultdict(list)
    names = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            if raw.startswith("#") or not raw.strip():
                continue
            cells = raw.rstrip("\n").split("\t")
            if len(cells) != 3:
                sys.exit(f"{path}:{number}: expected id, cover point and source separated by tabs")
            ident, text, source = cells
            names[text] = ident
            sources[ident].append(source)
    return names, sources


def log_path(build, test):
    kind, name = test.split("-", 1)
    return os.path.join(build, "unit" if kind == "unit" else "top", name, "run.log")


def count_source(source, user_points, build):
    kind, rest = source.split(None, 1)
    if kind == "property":
        total, seen = 0, False
        for fields, count in user_points:
            if fields.get("o") == rest or fields.get("h", "").endswith("." + rest):
                total += count
                seen = True
        return total, seen
    if kind == "log":
        test, pattern = rest.split(None, 1)
        path = log_path(build, test)
        if not os.path.exists(path):
            return 0, False
        with open(path, errors="replace") as handle:
            return sum(1 for line in handle if re.search(pattern, line)), True
    sys.exit(f"unknown cover point source {source!r}")


def known_issue(path, name):
    return known_row(path, name) is not None


def known_row(path, name):
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields[:1] == [name] and not line.startswith("#"):
                return fields[1:]
    return None


# The coverage-files row names its files before the reason, comma separated and without .v
def known_files(path):
    row = known_row(path, "coverage-files")
    if not row:
        return set()
    return set(row[0].split(","))


def main():
    args = parse_args()
    out = os.path.join(args.build, "coverage")
    os.makedirs(out, exist_ok=True)

    # Merge
    runs = sorted(glob.glob(os.path.join(args.build, "unit", "*", "coverage.dat")) +
                  glob.glob(os.path.join(args.build, "top", "*", "coverage.dat")))
    # A run that stopped early leaves the coverage.dat of an earlier run behind it. A good run
    # writes its run.log's last lines just after the coverage data.
    def stale_run(run):
        log = os.path.join(os.path.dirname(run), "run.log")
        return os.path.exists(log) and os.path.getmtime(run) < os.path.getmtime(log) - 10

    stale = [run for run in runs if stale_run(run)]
    runs = [run for run in runs if run not in stale]
    for run in stale:
        print(f"skipped {run}, older than its run.log")
    if not runs:
        sys.exit("no coverage.dat under " + args.build + ", run make test first")
    merged = os.path.join(out, "merged.dat")
    subprocess.run([args.verilator_coverage, "--write", merged] + runs, check=True)
    subprocess.run([args.verilator_coverage, "--write-info", os.path.join(out, "coverage.info"),
                    merged], check=True)
    names = [os.path.basename(os.path.dirname(run)) for run in runs]
    units = [n for r, n in zip(runs, names) if os.sep + "unit" + os.sep in r]
    tops = [n for r, n in zip(runs, names) if os.sep + "top" + os.sep in r]
    print(f"runs merged: {len(units)} unit ({' '.join(units)})")
    print(f"             {len(tops)} top-level ({' '.join(tops) or 'none'})")

    # Points of the RTL, summed over instances
    rules = read_exclusions(args.exclusions)
    lines = defaultdict(int)
    arms = defaultdict(int)
    user_points = []
    skipped = 0
    for fields, count in read_dat(merged).values():
        filename = fields.get("f", "")
        if fields.get("t") == "user" or fields.get("page", "").startswith("v_user"):
            user_points.append((fields, count))
            continue
        if not filename.startswith("rtl/"):
            continue
        covered = statement_lines(fields)
        if excluded(rules, filename, covered or {int(fields["l"])}):
            skipped += 1
            continue
        for line in covered:
            lines[(filename, line)] = max(lines[(filename, line)], count)
        if fields.get("o") in ARM_NAMES:
            arms[(filename, fields["l"], fields.get("n"), fields["o"])] += count

    def figure(table):
        hit = sum(1 for count in table.values() if count > 0)
        return hit, len(table), 100.0 * hit / max(len(table), 1)

    # RTL files that no run instrumented are not in the figures, so they are listed
    measured = {filename for filename, _ in lines} | {filename for filename, *_ in arms}
    unmeasured = [path for path in sorted(glob.glob("rtl/**/*.v", recursive=True))
                  if path not in measured and not any(fnmatch.fnmatch(path, rule["glob"])
                                                      and rule["first"] is None for rule in rules)]

    line_hit, line_total, line_pct = figure(lines)
    arm_hit, arm_total, arm_pct = figure(arms)
    print(f"line coverage    {line_pct:5.1f} %  ({line_hit} of {line_total} lines)")
    print(f"branch coverage  {arm_pct:5.1f} %  ({arm_hit} of {arm_total} branches)")
    print(f"excluded points  {skipped}")
    print(f"RTL files without line coverage data ({len(unmeasured)}): {' '.join(unmeasured) or 'none'}")
    for rule in rules:
        if rule["points"] == 0:
            print(f"  exclusion {rule['where']} matches no point")

    if args.files:
        per_file = defaultdict(lambda: [0, 0, 0, 0])
        for (filename, _), count in lines.items():
            per_file[filename][0] += count > 0
            per_file[filename][1] += 1
        for (filename, *_), count in arms.items():
            per_file[filename][2] += count > 0
            per_file[filename][3] += 1
        for filename, (lh, lt, ah, at) in sorted(per_file.items()):
            print(f"  {filename:44s} lines {lh:5d}/{lt:<5d} branches {ah:5d}/{at:<5d}")

    if args.misses:
        for (filename, line, _, name), count in sorted(arms.items(), key=lambda item: (item[0][0], int(item[0][1]))):
            if count == 0:
                print(f"  never taken  {filename}:{line} {name}")

    # Misses not listed as known issues fail the target
    failures = []
    for name, pct in (("coverage-lines", line_pct), ("coverage-branches", arm_pct)):
        if pct < TARGET and not known_issue(args.known, name):
            failures.append(f"{name} {pct:.1f} % is below {TARGET:.0f} %")

    listed = known_files(args.known)
    unlisted = [path for path in unmeasured if os.path.basename(path)[:-2] not in listed]
    if unlisted:
        failures.append(f"coverage-files {len(unlisted)} RTL files have no line coverage data and "
                        f"are not named in the known issue: {' '.join(unlisted)}")
    for name in sorted(listed - {os.path.basename(path)[:-2] for path in unmeasured}):
        print(f"  known issue coverage-files names {name}, which has data or no file")
    line_tops = [run for run in runs if os.sep + "top" + os.sep in run and
                 any(fields.get("t") != "user" and not fields.get("page", "").startswith("v_user")
                     for fields, _ in read_dat(run).values())]
    if not line_tops and not known_issue(args.known, "coverage-top"):
        failures.append("coverage-top no top-level run carries line coverage")

    plan = read_plan(args.plan)
    ids, sources = read_cover_map(args.cover_points)
    print(f"cover points of the test plan ({len(plan)})")
    for text in plan:
        ident = ids.get(text)
        if ident is None:
            hits, status = 0, "no cover property"
        elif sources[ident] == ["-"]:
            hits, status = 0, "no cover property"
        else:
            # every row of the id must be hit, by any of its alternatives
            counts, built = [], False
            for source in sources[ident]:
                total = 0
                for alternative in source.split(" || "):
                    count, seen = count_source(alternative.strip(), user_points, args.build)
                    total += count
                    built = built or seen
                counts.append(total)
            hits = min(counts)
            status = "hit" if hits else ("not hit" if built else "not run")
        name = f"cover-{ident}" if ident else "cover-?"
        if not hits and known_issue(args.known, name):
            status += ", listed known issue"
        elif not hits:
            failures.append(f"{name} {text}: {status}")
        print(f"  {hits:9d}  {status:28s} {ident or '-':28s} {text}")

    if failures:
        print("COVERAGE FAILED")
        for failure in failures:
            print("  " + failure)
        return 1
    print("COVERAGE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())

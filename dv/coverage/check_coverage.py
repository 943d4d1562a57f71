#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# check_coverage.py
# Sum coverage data and check the limits and cover points
# -----------------------------------------------------------------------------

import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

POINT_PATTERN = re.compile(r"^C '(.*)' (\d+)$")
ROW_PATTERN = re.compile(r"^(known-)?([A-Z-]+)\s+(\S+)\s+(\S+)\s+(.*)$")
COVER_PATTERN = re.compile(r"\bcover\s+property\b")


class CheckError(Exception):
    pass


def read_points(paths):
    """Sums the counts of every point over the data files, by point and instance."""
    points = defaultdict(int)
    for path in paths:
        with open(path, encoding="utf-8", errors="replace") as data:
            for number, text in enumerate(data, 1):
                text = text.rstrip("\n")
                if not text or text.startswith("#"):
                    continue
                match = POINT_PATTERN.match(text)
                if not match:
                    raise CheckError(f"{path}:{number}: unparsed line")
                fields = {}
                for item in match.group(1).split("\x01"):
                    if item:
                        key, _, value = item.partition("\x02")
                        fields[key] = value
                for key in ("t", "f", "l"):
                    if key not in fields:
                        raise CheckError(f"{path}:{number}: point without field {key}")
                point = (fields["t"], os.path.normpath(fields["f"]), int(fields["l"]),
                         fields.get("n", ""), fields.get("o", ""), fields.get("h", ""))
                points[point] += int(match.group(2))
    return points


def merge(paths, folder):
    """Merges the data files and writes the line and branch data as lcov files."""
    merged = os.path.join(folder, "merged.dat")
    commands = [["verilator_coverage", "--write", merged] + paths]
    for kind in ("line", "branch"):
        commands.append(["verilator_coverage", "--filter-type", kind, "--write-info",
                         os.path.join(folder, kind + ".info"), merged])
    for command in commands:
        result = subprocess.run(command, capture_output=True, text=True, check=False)
        if result.returncode != 0:
            raise CheckError(f"{command[0]} failed: {result.stdout}{result.stderr}")
    return merged


def read_info(path, record):
    """Reads an lcov file, keeping the highest count of a line or branch over instances."""
    counts = defaultdict(int)
    source = None
    with open(path, encoding="utf-8", errors="replace") as info:
        for number, text in enumerate(info, 1):
            text = text.strip()
            if text.startswith("SF:"):
                source = os.path.normpath(text[3:])
            elif text.startswith(record + ":"):
                if source is None:
                    raise CheckError(f"{path}:{number}: record outside a source file")
                fields = text[len(record) + 1:].split(",")
                count = fields[-1]
                key = (source, int(fields[0])) + tuple(fields[1:-1])
                counts[key] = max(counts[key], 0 if count == "-" else int(count))
    return counts


def read_test_logs(paths):
    """Returns the data of the passing Verilator runs, the failures and the runs left out.

    A run's data lies beside the log that its row names. A test found in several
    logs counts by its row in the last of them."""
    rows = {}
    failed = 0
    for path in paths:
        with open(path, encoding="utf-8", errors="replace") as log:
            lines = [line.rstrip("\n") for line in log]
        summary = [line for line in lines if re.match(r"^\d+ passed, \d+ failed$", line)]
        if not summary:
            raise CheckError(f"{path}: no test count line, so the test run did not finish")
        for line in lines:
            match = ROW_PATTERN.match(line)
            if match and match.group(4) == "verilator":
                rows[match.group(3)] = (match.group(1), match.group(2), (match.group(5).split() or [""])[-1])
            elif match:
                failed += not match.group(1) and match.group(2) != "PASS"
    files = []
    missing = []
    skipped = []
    for name, (known, verdict, log) in sorted(rows.items()):
        data = log + ".dat"
        if verdict != "PASS":
            # Only passing runs count, and a failure outside the known issues fails the check
            skipped.append(f"{name} ({known or ''}{verdict})")
            failed += not known
        elif os.path.isfile(data):
            files.append(data)
        else:
            missing.append(name)
    return files, failed, missing, skipped


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------

class Exclusion:
    def __init__(self, source, number, path, where, kind, reason):
        self.source = f"{source}:{number}"
        self.path = os.path.normpath(path)
        self.reason = reason
        self.first = self.last = None
        self.pattern = None
        # Lines, a pattern, or lines whose text must also match the pattern
        match = re.match(r"^(\d+)(?:-(\d+))?(?:/(.+)/)?$|^/(.+)/$", where)
        if where == "*":
            pass
        elif match and match.group(1):
            self.first = int(match.group(1))
            self.last = int(match.group(2) or match.group(1))
            if match.group(3):
                self.pattern = re.compile(match.group(3))
        elif match:
            self.pattern = re.compile(match.group(4))
        else:
            raise CheckError(f"{self.source}: lines must be *, N, N-M, /pattern/ or N-M/pattern/")
        # A branch entry may name one arm, as branch:cond_then
        self.kind, _, self.arm = kind.partition(":")
        if self.kind not in ("line", "branch", "all", "cover", "known") or (self.arm and self.kind != "branch"):
            raise CheckError(f"{self.source}: type must be line, branch, branch:ARM, all, cover or known")
        if not reason:
            raise CheckError(f"{self.source}: an exclusion needs a reason")
        self.removed = 0
        self.whole_file_used = False

    def matches(self, kind, path, line, text, arm=""):
        if path != self.path or (self.arm and self.arm != arm):
            return False
        if self.kind != kind and not (self.kind == "all" and kind in ("line", "branch")):
            return False
        if self.first is not None and not self.first <= line <= self.last:
            return False
        return self.pattern is None or bool(self.pattern.search(text))


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 3)
            if len(fields) < 4:
                raise CheckError(f"{path}:{number}: needs file, lines, type and reason")
            exclusions.append(Exclusion(path, number, *fields))
    return exclusions


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------

def source_line(cache, path, line):
    if path not in cache:
        try:
            with open(path, encoding="utf-8", errors="replace") as source:
                cache[path] = source.read().split("\n")
        except OSError:
            cache[path] = []
    lines = cache[path]
    return lines[line - 1] if 0 < line <= len(lines) else ""


def declared_covers(patterns):
    """Lines that hold a cover property, in the files that declare them."""
    covers = set()
    for pattern in patterns:
        for path in glob.glob(pattern, recursive=True):
            with open(path, encoding="utf-8") as source:
                for number, text in enumerate(source, 1):
                    code = text.split("//")[0]
                    if COVER_PATTERN.search(code):
                        covers.add((os.path.normpath(path), number))
    return covers


def main():
    parser = argparse.ArgumentParser(description="Sum coverage data and check it")
    parser.add_argument("--data", nargs="*", default=[], help="coverage data files")
    parser.add_argument("--test-log", nargs="*", default=[], help="output of the test runs that wrote the data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--limit", type=float, required=True)
    parser.add_argument("--keep", default=r"^rtl/")
    parser.add_argument("--skip", default=r"_chk\.sv$|^rtl/common/models/")
    parser.add_argument("--covers", nargs="*", default=[], help="files that declare cover points")
    parser.add_argument("--sources", nargs="*", default=[], help="design files that must carry points")
    parser.add_argument("--report", required=True)
    args = parser.parse_args()

    status = 0
    data = list(args.data)
    if args.test_log:
        files, failed, missing, skipped = read_test_logs(args.test_log)
        data += files
        print(f"coverage: data of {len(files)} passing Verilator runs of {' '.join(args.test_log)}")
        for name in skipped:
            print(f"coverage: not counted, the run did not pass: {name}")
        if failed:
            print(f"coverage: {failed} tests outside the known issues failed")
            status = 1
        if missing:
            print(f"coverage: no data from the passing runs {' '.join(missing)}")
            status = 1
    if not data:
        raise CheckError("no coverage data")

    folder = os.path.dirname(os.path.abspath(args.report))
    merged_path = merge(data, folder)
    points = read_points([merged_path])
    exclusions = read_exclusions(args.exclusions)
    keep = re.compile(args.keep)
    skip = re.compile(args.skip)
    cache = {}

    # A line or branch counts once over the instances of its module, and is hit
    # when any instance hits it
    totals = {"line": [0, 0], "branch": [0, 0]}
    per_file = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    holes = []
    excluded = []
    for kind, record in (("line", "DA"), ("branch", "BRDA")):
        counts = read_info(os.path.join(folder, kind + ".info"), record)
        for key, count in sorted(counts.items()):
            path, line = key[0], key[1]
            label = " ".join(key[2:])
            if not keep.search(path) or skip.search(path):
                continue
            text = source_line(cache, path, line)
            arm = key[-1] if kind == "branch" else ""
            rule = next((rule for rule in exclusions if rule.matches(kind, path, line, text, arm)), None)
            if rule is not None:
                rule.removed += 1
                excluded.append(f"{path}:{line} {kind} {label} ({rule.source})")
                continue
            totals[kind][1] += 1
            per_file[path][kind][1] += 1
            if count > 0:
                totals[kind][0] += 1
                per_file[path][kind][0] += 1
            else:
                holes.append(f"{path}:{line} {kind} {label}: {text.strip()}")

    merged = defaultdict(int)
    for (kind, path, line, column, comment, _), count in points.items():
        merged[(kind, path, line, column, comment)] += count

    # User cover points, hit in any instance
    covers = defaultdict(int)
    for (kind, path, line, column, comment), count in merged.items():
        if kind == "user":
            covers[(path, line, comment)] += count
    declared = declared_covers(args.covers)
    seen_lines = {(path, line) for path, line, _ in covers}
    not_built = sorted(declared - seen_lines)
    unhit = []
    waived = []
    known = []
    for (path, line, comment), count in sorted(covers.items()):
        text = source_line(cache, path, line)
        rule = next((rule for rule in exclusions if rule.matches("cover", path, line, text)), None)
        known_rule = next((rule for rule in exclusions if rule.matches("known", path, line, text)), None)
        if rule is not None:
            rule.removed += 1
            waived.append((path, line, comment, count, rule))
        elif known_rule is not None:
            known_rule.removed += 1
            known.append((path, line, comment, count, known_rule))
        elif count == 0:
            unhit.append((path, line, comment))

    # Report
    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    with open(args.report, "w", encoding="utf-8") as report:
        report.write(f"{'File':<44} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}\n")
        for path in sorted(per_file, key=lambda name: (percent(per_file[name]['line']), name)):
            line_pair = per_file[path]["line"]
            branch_pair = per_file[path]["branch"]
            report.write(f"{path:<44} {line_pair[0]:>6}/{line_pair[1]:<6} {percent(line_pair):>5.1f}"
                         f" {branch_pair[0]:>6}/{branch_pair[1]:<6} {percent(branch_pair):>5.1f}\n")
        report.write("\nUncovered points\n")
        report.writelines(f"{hole}\n" for hole in holes)
        report.write("\nExcluded points\n")
        report.writelines(f"{item}\n" for item in excluded)
        report.write("\nCover points\n")
        for (path, line, comment), count in sorted(covers.items()):
            report.write(f"{count:>10} {path}:{line} {comment}\n")

    for kind in ("line", "branch"):
        hit, total = totals[kind]
        if total == 0:
            print(f"coverage: no {kind} points in the kept files")
            status = 1
            continue
        verdict = "met" if 100 * hit >= args.limit * total else "below the limit"
        print(f"{kind} coverage of rtl/: {hit} of {total} points, {percent(totals[kind]):.1f}%, {verdict}")
        if verdict != "met":
            status = 1

    # A design file without any point was built into no testbench, or holds no statement
    with_points = set(per_file)
    with_points.update(item.split(":")[0] for item in excluded)
    for pattern in args.sources:
        for path in sorted(glob.glob(pattern, recursive=True)):
            path = os.path.normpath(path)
            if not keep.search(path) or skip.search(path) or path in with_points:
                continue
            rule = next((rule for rule in exclusions if rule.path == path and rule.kind == "all"
                         and rule.first is None and rule.pattern is None), None)
            if rule is None:
                print(f"coverage: {path} carries no point and has no exclusion")
                status = 1
            else:
                rule.whole_file_used = True
                print(f"excluded, no points: {path} ({rule.source})")

    for rule in exclusions:
        if rule.whole_file_used:
            continue
        print(f"excluded {rule.removed:>4} points: {rule.path} ({rule.source})")
        if rule.removed == 0:
            print(f"coverage: the exclusion {rule.source} matches no point")
            status = 1

    known_unhit = sum(1 for item in known if item[3] == 0)
    print(f"cover points: {len(covers) - len(unhit) - len(waived) - known_unhit} of {len(covers) - len(waived)} hit,"
          f" {known_unhit} known not yet reached, {len(waived)} excluded")
    # A known point that no test reaches yet is reported but does not fail the check
    for path, line, comment, count, rule in known:
        if count == 0:
            print(f"coverage: known issue, cover point not yet reached: {path}:{line} {comment} ({rule.source})")
        else:
            print(f"coverage: known cover point now hit {count} times, its entry can go: {path}:{line} {comment}"
                  f" ({rule.source})")
    for path, line, comment, count, rule in waived:
        print(f"coverage: cover point excluded, hit {count} times: {path}:{line} {comment} ({rule.source})")
    if not covers:
        print("coverage: no cover points in the data")
        status = 1
    for path, line, comment in unhit:
        print(f"coverage: cover point never hit: {path}:{line} {comment}")
        status = 1
    for path, line in not_built:
        print(f"coverage: cover point not in the data: {path}:{line}")
        status = 1
    print(f"coverage: per-file figures and holes in {args.report}")
    return status


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CheckError, OSError) as error:
        print(f"coverage: {error}")
        sys.exit(2)

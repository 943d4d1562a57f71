#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# pnr_table.py
# Layout figures of each unit as a table
# -----------------------------------------------------------------------------

"""Reads the layout reports of the given units under build/pnr and prints
their figures as an RST table, or writes their rows into the table of
syn/README.rst with --update, where the rows of other units stay. Exits with
1 when a report, a section or a value is missing, or when a unit fails its
targets."""

import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
README = ROOT / "syn" / "README.rst"
TABLE_START = ".. layout table start"
TABLE_END = ".. layout table end"
CORNERS = ("WC", "BC")
KINDS = ("setup_wns", "setup_tns", "hold_wns", "hold_tns")

# Columns: heading, width
COLUMNS = (
    ("Unit", 18),
    ("Cells", 9),
    ("WC setup", 16),
    ("WC hold", 14),
    ("BC setup", 14),
    ("BC hold", 14),
    ("DRC", 6),
    ("Unrouted", 8),
    ("Equivalence", 14),
    ("RTL", 7),
)


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"missing report {path.relative_to(ROOT)}")
    return path.read_text(errors="replace")


def one(pattern, text, what, last=True):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        raise Missing(f"no {what}")
    return found[-1] if last else found[0]


# -----------------------------------------------------------------------------
# One unit
# -----------------------------------------------------------------------------


def unit_figures(unit):
    work = ROOT / "build" / "pnr" / unit
    logs = work / "logs" / "asap7" / unit / "base"
    figures = {"unit": unit}

    route = read(logs / "5_2_route.log")
    figures["drc"] = int(one(r"Number of violations = (\d+)", route, "router violation count"))

    timing = read(logs / "signoff_timing.log")
    for corner in CORNERS:
        for kind in KINDS:
            value = one(rf"^signoff {corner} {kind} (\S+)$", timing, f"{corner} {kind}")
            figures[f"{corner}_{kind}"] = float(value)
    figures["unrouted"] = int(one(r"^signoff unrouted (\d+)$", timing, "unrouted count"))
    figures["cells"] = int(one(r"^signoff cells (\d+)$", timing, "cell count"))

    figures["commit"] = read(work / "rtl_commit.txt").strip()
    if not figures["commit"]:
        raise Missing("empty RTL commit")

    equivalence = read(ROOT / "build" / "eq" / unit / "summary.txt")
    figures["equivalence"] = one(r"^equivalence\s+(.+)$", equivalence, "equivalence verdict")
    return figures


def passes(figures):
    timing_met = all(figures[f"{corner}_{kind}"] >= 0.0 for corner in CORNERS
                     for kind in ("setup_wns", "hold_wns"))
    return (timing_met and figures["drc"] == 0 and figures["unrouted"] == 0
            and figures["equivalence"].startswith("equivalent"))


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------


def slack_pair(figures, corner, kind):
    return f"{figures[f'{corner}_{kind}_wns']:.1f} / {figures[f'{corner}_{kind}_tns']:.1f}"


def row_cells(figures):
    if "error" in figures:
        return [figures["unit"], "missing"] + [""] * (len(COLUMNS) - 2)
    return [
        figures["unit"],
        f"{figures['cells']:,}",
        slack_pair(figures, "WC", "setup"),
        slack_pair(figures, "WC", "hold"),
        slack_pair(figures, "BC", "setup"),
        slack_pair(figures, "BC", "hold"),
        f"{figures['drc']:,}",
        str(figures["unrouted"]),
        figures["equivalence"],
        figures["commit"],
    ]


def table(rows):
    widths = [max(width, *(len(row[index]) for row in rows)) for index, (_, width) in
              enumerate(COLUMNS)]
    rule = "  ".join("=" * width for width in widths)

    def line(cells):
        return "  ".join(cell.ljust(width) for cell, width in zip(cells, widths)).rstrip()

    lines = [rule, line([heading for heading, _ in COLUMNS]), rule]
    lines += [line(row) for row in rows]
    lines.append(rule)
    return "\n".join(lines)


def readme_rows(table_text):
    """Rows of the table in the README, as lists of cells, split at the rule's columns."""
    lines = [line for line in table_text.splitlines() if line.strip()]
    rules = [index for index, line in enumerate(lines) if re.fullmatch(r"[= ]+", line)]
    if len(rules) < 3:
        return []
    spans = [match.span() for match in re.finditer(r"=+", lines[rules[0]])]
    rows = []
    for line in lines[rules[1] + 1:rules[2]]:
        cells = [line[start:end if index < len(spans) - 1 else None].strip()
                 for index, (start, end) in enumerate(spans)]
        rows.append(cells)
    return rows


def update_readme(rows):
    """Replaces the rows of the units run and keeps the rows of every other unit."""
    readme = README.read_text()
    pattern = re.compile(rf"({re.escape(TABLE_START)}\n)(.*?)(\n{re.escape(TABLE_END)})", re.DOTALL)
    match = pattern.search(readme)
    if not match:
        raise Missing(f"no table markers in {README.relative_to(ROOT)}")
    merged = {row[0]: row for row in readme_rows(match.group(2))}
    merged.update({row[0]: row for row in rows})
    text = table(list(merged.values()))
    README.write_text(readme[:match.start()] + match.group(1) + "\n" + text + "\n" + match.group(3)
                      + readme[match.end():])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+")
    parser.add_argument("--update", action="store_true", help="write the table into syn/README.rst")
    args = parser.parse_args()

    status = 0
    rows = []
    for unit in args.units:
        try:
            figures = unit_figures(unit)
        except (Missing, ValueError) as error:
            print(f"{unit}: FAILED, {error}", file=sys.stderr)
            rows.append(row_cells({"unit": unit, "error": True}))
            status = 1
            continue
        rows.append(row_cells(figures))
        if not passes(figures):
            print(f"{unit}: misses a target", file=sys.stderr)
            status = 1

    text = table(rows)
    print(text)
    if args.update:
        try:
            update_readme(rows)
        except Missing as error:
            print(f"FAILED, {error}", file=sys.stderr)
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())

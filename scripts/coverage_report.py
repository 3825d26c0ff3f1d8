#!/usr/bin/env python3
import argparse
import fnmatch
import re
import sys
from collections import defaultdict

BLOCK_COMMENTS = {"block"}


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            if not text.startswith("C '"):
                continue
            match = re.match(r"C '(.*)' (\d+)\s*$", text)
            if not match:
                raise SystemExit(f"coverage: {path}:{number}: cannot read the point")
            fields = {}
            for pair in match.group(1).split("\x01"):
                if not pair:
                    continue
                key, _, value = pair.partition("\x02")
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def span_lines(span, line):
    lines = set()
    for part in (span or str(line)).split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def ifndef_regions(path, macro):
    """Line ranges between `ifndef MACRO and its `else or `endif."""
    regions = []
    depth = 0
    start = None
    with open(path, encoding="utf-8", errors="replace") as source:
        for number, text in enumerate(source, 1):
            word = text.strip().split()
            if not word:
                continue
            if word[0] in ("`ifdef", "`ifndef"):
                if start is None and word[0] == "`ifndef" and len(word) > 1 and word[1] == macro:
                    start = number
                    depth = 0
                elif start is not None:
                    depth += 1
            elif word[0] in ("`else", "`elsif") and start is not None and depth == 0:
                regions.append((start, number))
                start = None
            elif word[0] == "`endif" and start is not None:
                if depth == 0:
                    regions.append((start, number))
                    start = None
                else:
                    depth -= 1
    if start is not None:
        raise SystemExit(f"coverage: {path}: `ifndef {macro} at line {start} is not closed")
    return regions


def read_exclusions(path):
    """Each entry is 'glob kind [argument] reason', kind being file, ifndef MACRO or lines FIRST-LAST."""
    entries = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split()
            if len(words) < 3:
                raise SystemExit(f"coverage: {path}:{number}: expected 'glob kind [argument] reason'")
            glob, kind = words[0], words[1]
            if kind == "file":
                argument, reason = None, " ".join(words[2:])
            elif kind in ("ifndef", "lines") and len(words) >= 4:
                argument, reason = words[2], " ".join(words[3:])
            else:
                raise SystemExit(f"coverage: {path}:{number}: unknown kind '{kind}' or no reason")
            if kind == "lines" and not re.fullmatch(r"\d+-\d+", argument):
                raise SystemExit(f"coverage: {path}:{number}: lines take FIRST-LAST")
            entries.append({"glob": glob, "kind": kind, "argument": argument, "reason": reason,
                            "where": f"{path}:{number}", "used": 0})
    return entries


class Exclusions:
    def __init__(self, entries):
        self.entries = entries
        self.regions = {}

    def file_excluded(self, name):
        for entry in self.entries:
            if entry["kind"] == "file" and fnmatch.fnmatch(name, entry["glob"]):
                return entry
        return None

    def line_excluded(self, name, line):
        if name not in self.regions:
            ranges = []
            for entry in self.entries:
                if not fnmatch.fnmatch(name, entry["glob"]):
                    continue
                if entry["kind"] == "ifndef":
                    ranges += [(first, last, entry) for first, last in ifndef_regions(name, entry["argument"])]
                elif entry["kind"] == "lines":
                    first, last = entry["argument"].split("-")
                    ranges.append((int(first), int(last), entry))
            self.regions[name] = ranges
        for first, last, entry in self.regions[name]:
            if first <= line <= last:
                return entry
        return None


def summarize(points, exclusions, rtl_files):
    """Per file: line counts and branch counts, over every instance of a module."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    excluded = defaultdict(lambda: [0, 0])
    for point in points:
        name = point.get("f", "")
        if point.get("t") not in ("line", "branch") or name not in rtl_files:
            continue
        entry = exclusions.file_excluded(name)
        line = int(point.get("l", 0))
        if entry is None:
            entry = exclusions.line_excluded(name, line)
        if entry is not None:
            entry["used"] += 1
            excluded[name][0 if point.get("o") in BLOCK_COMMENTS else 1] += 1
            continue
        count = point["count"]
        for covered_line in span_lines(point.get("S"), line):
            lines[name][covered_line] = max(lines[name].get(covered_line, 0), count)
        if point.get("o") not in BLOCK_COMMENTS:
            key = (line, point.get("n"), point.get("o"))
            branches[name][key] = max(branches[name].get(key, 0), count)
    table = {}
    for name in set(lines) | set(branches):
        table[name] = (sum(1 for count in lines[name].values() if count), len(lines[name]),
                       sum(1 for count in branches[name].values() if count), len(branches[name]))
    return table, excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_file_list(path):
    files = []
    with open(path, encoding="utf-8") as listing:
        for text in listing:
            text = text.split("//", 1)[0].strip()
            if text.startswith("-f ") or text.startswith("-F "):
                files += read_file_list(text[3:].strip())
            elif text and not text.startswith("+") and not text.startswith("-"):
                files.append(text)
    return files


def cover_points(points):
    covers = {}
    for point in points:
        if point.get("t") != "user" and not point.get("page", "").startswith("v_user"):
            continue
        key = (point.get("f", ""), int(point.get("l", 0)), point.get("o", ""))
        covers[key] = covers.get(key, 0) + point["count"]
    return covers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan-covers", required=True, help="folder whose cover properties are the plan's")
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--unit", action="append", default=[], help="NAME:FILELIST=DATA of one bench's runs")
    parser.add_argument("merged")
    parser.add_argument("report")
    arguments = parser.parse_args()

    rtl_files = set(read_file_list(arguments.rtl_list))
    exclusions = Exclusions(read_exclusions(arguments.exclusions))
    points = read_points(arguments.merged)
    compiled = set()
    for unit in arguments.unit:
        compiled.update(read_file_list(unit.partition("=")[0].partition(":")[2]))
    table, excluded = summarize(points, exclusions, rtl_files)
    errors = []
    misses = []
    out = []

    # PER FILE
    out.append("Line and branch coverage of the RTL, merged over every passing run")
    out.append(f"{'file':34} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excluded':>9}")
    totals = [0, 0, 0, 0]
    for name in sorted(rtl_files):
        if exclusions.file_excluded(name):
            out.append(f"{name:34} {'excluded: ' + exclusions.file_excluded(name)['reason'][:60]}")
            continue
        if name not in table:
            # Verilator counts no line or branch in a declaration or a continuous assignment.
            if name in compiled:
                out.append(f"{name:34} no line or branch points (declarations and continuous assignments only)")
            else:
                out.append(f"{name:34} NOT MEASURED (in no bench that ran)")
                errors.append(f"{name} is in no bench that ran")
            continue
        line_hit, line_all, branch_hit, branch_all = table[name]
        totals = [a + b for a, b in zip(totals, table[name])]
        out.append(f"{name:34} {line_hit:6}/{line_all:<6} {percent(line_hit, line_all):6.1f} "
                   f"{branch_hit:6}/{branch_all:<6} {percent(branch_hit, branch_all):6.1f} "
                   f"{sum(excluded[name]):9}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    out.append(f"{'total':34} {totals[0]:6}/{totals[1]:<6} {line_total:6.1f} "
               f"{totals[2]:6}/{totals[3]:<6} {branch_total:6.1f}")
    if totals[1] == 0 or totals[3] == 0:
        errors.append("no line or branch point of the RTL was found")
    if line_total < arguments.target:
        misses.append(f"line coverage {line_total:.1f}% is below {arguments.target:g}%")
    if branch_total < arguments.target:
        misses.append(f"branch coverage {branch_total:.1f}% is below {arguments.target:g}%")

    # PER BENCH
    if arguments.unit:
        out.append("")
        out.append("Per bench, over the RTL files that each bench holds")
        for unit in sorted(arguments.unit):
            name, _, path = unit.partition("=")
            unit_table, _ = summarize(read_points(path), exclusions, rtl_files)
            sums = [sum(row[i] for row in unit_table.values()) for i in range(4)]
            out.append(f"{name:46} lines {sums[0]:6}/{sums[1]:<6} {percent(sums[0], sums[1]):6.1f}  "
                       f"branches {sums[2]:6}/{sums[3]:<6} {percent(sums[2], sums[3]):6.1f}")
            for file_name in sorted(unit_table):
                row = unit_table[file_name]
                out.append(f"    {file_name:42} lines {percent(row[0], row[1]):6.1f}  "
                           f"branches {percent(row[2], row[3]):6.1f}")

    # EXCLUSIONS
    out.append("")
    out.append("Exclusions")
    for entry in exclusions.entries:
        argument = f" {entry['argument']}" if entry["argument"] else ""
        out.append(f"  {entry['glob']} {entry['kind']}{argument}: {entry['used']} points ({entry['reason']})")

    # COVER POINTS
    covers = cover_points(points)
    plan = {key: count for key, count in covers.items() if key[0].startswith(arguments.plan_covers.rstrip("/") + "/")}
    design = {key: count for key, count in covers.items() if key[0] in rtl_files}
    out.append("")
    plan_missed = sorted(key for key, count in plan.items() if count == 0)
    design_missed = sorted(key for key, count in design.items() if count == 0)
    out.append(f"Test plan cover points ({arguments.plan_covers}): {len(plan) - len(plan_missed)} of {len(plan)} hit")
    for file_name, line, comment in plan_missed:
        out.append(f"  never hit: {file_name}:{line} {comment}")
    out.append(f"Design cover points (RTL): {len(design) - len(design_missed)} of {len(design)} hit")
    for file_name, line, comment in design_missed:
        out.append(f"  never hit: {file_name}:{line} {comment}")
    if not plan:
        errors.append("no test plan cover point was found in the data")
    if plan_missed:
        misses.append(f"{len(plan_missed)} test plan cover points were never hit")

    out.append("")
    for failure in errors + misses:
        out.append(f"FAIL: {failure}")
    out.append(f"coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, "
               f"test plan cover points {len(plan) - len(plan_missed)} of {len(plan)}, "
               + ("FAIL" if errors or misses else "PASS"))
    with open(arguments.report, "w", encoding="utf-8") as report:
        report.write("\n".join(out) + "\n")
    if errors:
        return 2
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())

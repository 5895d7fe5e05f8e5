#!/usr/bin/env python3
"""Merge the coverage counts of the test runs and check the RTL against a target."""

import argparse
import collections
import fnmatch
import functools
import math
import os
import re
import subprocess
import sys

RECORD = re.compile(r"^C '(.*)' (\d+)$")
RTL_FILE = re.compile(r"^rtl/[^/]+\.v$")
TYPES = ("line", "branch")
WEAKEST = 8


@functools.lru_cache(maxsize=None)
def source_lines(path):
    try:
        return open(path, errors="replace").read().split("\n")
    except OSError:
        return []


def source_path(name):
    return os.path.normpath(os.path.relpath(name) if os.path.isabs(name) else name)


def read_known(path):
    """Test names of the known failures file, first word of each line."""
    names = set()
    for text in open(path) if path and os.path.exists(path) else []:
        text = text.strip()
        if text and not text.startswith("#"):
            names.add(text.split()[0])
    return names


def check_runs(results, out, known=frozenset()):
    """Return the count files of the runs and a list of failures. A listed
    known failure is reported but does not fail the check; its counts are
    still required and merged."""
    counts, failures = [], []
    for result in results:
        stem = result[: -len(".result")]
        name = stem if os.path.relpath(stem, out).startswith("..") else os.path.relpath(stem, out)
        if not os.path.exists(result):
            build = os.path.join(stem, "build.log")
            if not os.path.exists(build):
                build = os.path.join(os.path.dirname(result), "build.log")
            failures.append(f"{name}: not run, its build failed (log: {build})")
            continue
        log = stem + ".log"
        if open(result).read().strip() != "PASS":
            lines = open(log, errors="replace") if os.path.exists(log) else []
            reason = next((": " + line.strip() for line in lines if line.startswith("FAIL")), "")
            if os.path.basename(stem) in known:
                print(f"KNOWN {name}: failed as listed in the known failures (log: {log}){reason}")
            else:
                failures.append(f"{name}: failed (log: {log}){reason}")
        if os.path.exists(stem + ".dat"):
            counts.append(stem + ".dat")
        else:
            failures.append(f"{name}: wrote no coverage counts")
    return counts, failures


def read_waivers(path):
    """FILE:LINE[-LINE] [line|branch] REASON waives the points on those lines,
    and FILE function NAME REASON every point of a function, wherever it moves."""
    waivers, errors = [], []
    lines_form = re.compile(r"^(\S+):(\d+)(?:-(\d+))?\s+(?:(line|branch)\s+)?(.*)$")
    function_form = re.compile(r"^(\S+)\s+function\s+(\w+)\s+(.*)$")
    for number, text in enumerate(open(path) if path and os.path.exists(path) else [], 1):
        text = text.strip()
        where = f"{path}:{number}"
        if not text or text.startswith("#"):
            continue
        match = lines_form.match(text)
        if match:
            file, first, last, kind, reason = match.groups()
            first, last = int(first), int(last or first)
            waivers.append(dict(where=where, file=file, first=first, last=last, type=kind, reason=reason))
        elif function_form.match(text):
            file, name, reason = function_form.match(text).groups()
            lines = source_lines(file)
            start = re.compile(r"^\s*function\b.*\b" + re.escape(name) + r"\s*[;(]")
            first = next((i for i, line in enumerate(lines) if start.search(line)), None)
            ends = [i for i in range(first or 0, len(lines)) if re.match(r"^\s*endfunction\b", lines[i])]
            last = ends[0] if ends and first is not None else None
            if last is None:
                errors.append(f"{where}: no function {name} in {file}")
                continue
            waivers.append(dict(where=where, file=file, first=first + 1, last=last + 1, type=None, reason=reason))
        else:
            errors.append(f"{where}: expected FILE:LINE[-LINE] [line|branch] REASON or FILE function NAME REASON")
            continue
        waivers[-1].update(reason=waivers[-1]["reason"].strip(), used=0)
        if not waivers[-1]["reason"]:
            errors.append(f"{where}: the waiver gives no reason")
            waivers.pop()
    return waivers, errors


def read_records(path):
    records = []
    for text in open(path, encoding="utf-8", errors="replace"):
        match = RECORD.match(text.rstrip("\n"))
        if match:
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            records.append((match.group(1), fields, int(match.group(2))))
    return records


def collect_points(records):
    """One point per source construct, hit when any instance or build hit it.

    A construct is named by its line, kind and line span, so the points of
    every parameter set and instance of a module fall together. Constructs
    alike on one line, such as nested conditional operators, are told apart
    by their order within each module variant.
    """
    per_key = collections.defaultdict(lambda: collections.defaultdict(list))
    for _, fields, count in records:
        path = source_path(fields.get("f", ""))
        if RTL_FILE.match(path) and fields.get("t") in TYPES:
            key = (path, int(fields["l"]), fields["t"], fields.get("o", ""), fields.get("S", ""))
            per_key[key][(fields.get("page", ""), fields.get("h", ""))].append((int(fields.get("n", 0)), count))
    points = []
    for (path, line, kind, what, span), variants in per_key.items():
        ranks = collections.defaultdict(int)
        for entries in variants.values():
            for rank, (_, count) in enumerate(sorted(entries)):
                ranks[rank] += count
        for rank in sorted(ranks):
            points.append(dict(file=path, line=line, type=kind, what=what, span=span, rank=rank, count=ranks[rank]))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def shown(value):
    """A percentage rounded down, so a figure below the target never shows as on it."""
    return f"{math.floor(value * 10) / 10:.1f}%"


def figure(hit, total):
    return f"{hit:>5}/{total:<5} {shown(percent(hit, total)):>6}" if total else f"{'-':>17}"


def row(name, scope, waived, note=""):
    lines, branches = figure(scope["line_hit"], scope["line"]), figure(scope["branch_hit"], scope["branch"])
    return f"{name:<28} {lines}   {branches}   {waived or '':>6}{note}".rstrip()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("results", nargs="*", help="result files of the runs, NAME.result beside NAME.dat")
    parser.add_argument("--target", type=float, default=90.0, help="percent of line and of branch points")
    parser.add_argument("--waivers", help="file of waived points, one with its reason per line")
    parser.add_argument("--merge-tool", default="verilator_coverage")
    parser.add_argument("--out", required=True, help="folder for the merged counts and reports")
    parser.add_argument("--known", help="known failures file: test name, then the reason, one per line")
    parser.add_argument("--missing", action="append", default=[], help="a part that could not run")
    parser.add_argument("--files", action="append", default=[],
                        help="check only the RTL files that match this pattern, for the runs of one block")
    args = parser.parse_args()

    # Runs, waivers and the merged counts
    os.makedirs(args.out, exist_ok=True)
    counts, failures = check_runs(args.results, args.out, read_known(args.known))
    failures[:0] = [f"{part}: none could run" for part in args.missing]
    waivers, waiver_errors = read_waivers(args.waivers)
    failures += waiver_errors
    merged = os.path.join(args.out, "merged.dat")
    if counts:
        status = subprocess.run([args.merge_tool, "--write", merged] + counts).returncode
        if status != 0:
            failures.append(f"merge of the counts failed with status {status}")
            counts = []
    if not counts:
        for failure in failures + ["no coverage counts to report"]:
            print(f"FAIL coverage: {failure}")
        return 1
    records = read_records(merged)
    rtl_counts = os.path.join(args.out, "rtl.dat")
    with open(rtl_counts, "w") as stream:
        stream.write("# SystemC::Coverage-3\n")
        for key, fields, count in records:
            if RTL_FILE.match(source_path(fields.get("f", ""))):
                stream.write(f"C '{key}' {count}\n")
    annotate = os.path.join(args.out, "annotate")
    command = [args.merge_tool, "--annotate", annotate, "--annotate-all", "--annotate-min", "1", rtl_counts]
    if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
        print("note: the annotated sources could not be written")

    # Tally by file
    totals = collections.Counter()
    per_file = collections.defaultdict(collections.Counter)
    missed = collections.defaultdict(list)
    waived = []

    def checked(path):
        return not args.files or any(fnmatch.fnmatch(path, pattern) for pattern in args.files)

    for point in collect_points(records):
        if not checked(point["file"]):
            continue
        waiver = next((w for w in waivers if fnmatch.fnmatch(point["file"], w["file"])
                       and w["first"] <= point["line"] <= w["last"] and w["type"] in (None, point["type"])), None)
        if waiver:
            waiver["used"] += 1
            waived.append((point, waiver))
            per_file[point["file"]]["waived"] += 1
            continue
        for scope in (totals, per_file[point["file"]]):
            scope[point["type"]] += 1
            scope[point["type"] + "_hit"] += point["count"] > 0
        if not point["count"]:
            missed[point["file"]].append(point)
    for name in os.listdir("rtl"):
        if name.endswith(".v") and checked(os.path.join("rtl", name)):
            per_file.setdefault(os.path.join("rtl", name), collections.Counter())

    def score(path):
        scope = per_file[path]
        return percent(scope["line_hit"] + scope["branch_hit"], scope["line"] + scope["branch"])

    print(f"{'file':<28} {'line points':>17}   {'branch points':>17}   waived")
    for path in sorted(per_file, key=lambda p: (score(p), p)):
        scope = per_file[path]
        if scope["line"] + scope["branch"] + scope["waived"] == 0:
            print(f"{path:<28} {'no points':>17}")
            continue
        low = min(percent(scope["line_hit"], scope["line"]), percent(scope["branch_hit"], scope["branch"]))
        print(row(path, scope, scope["waived"], "   below target" if low < args.target else ""))
    print(row("total of " + " ".join(args.files) if args.files else "RTL total", totals, len(waived)))

    # Missed points with their source line
    report = os.path.join(args.out, "missed.txt")
    weakest = sorted(missed, key=lambda p: (score(p), p))
    with open(report, "w") as stream:
        for path in weakest:
            stream.write(f"{path}\n")
            lines = source_lines(path)
            for point in sorted(missed[path], key=lambda p: (p["line"], p["type"], p["what"])):
                text = lines[point["line"] - 1].strip() if point["line"] <= len(lines) else ""
                stream.write(f"  {point['line']:>5} {point['type']:<6} {point['what']:<9} {text}\n")
        for point, waiver in waived:
            where = f"{point['file']}:{point['line']} {point['type']}"
            stream.write(f"waived {where} ({waiver['where']}: {waiver['reason']})\n")
    if weakest:
        print(f"\nMissed points of the {len(weakest[:WEAKEST])} least covered files by kind (all in {report}):")
        for path in weakest[:WEAKEST]:
            kinds = collections.Counter(f"{p['type']} {p['what']}" for p in missed[path])
            print(f"  {path}: {', '.join(f'{count} {kind}' for kind, count in kinds.most_common())}")
    print(f"Annotated sources in {annotate}")
    for waiver in waivers:
        if not waiver["used"] and checked(waiver["file"]):
            print(f"note: waiver {waiver['where']} matches no point")

    # Verdict
    if totals["line"] + totals["branch"] == 0:
        failures.append("the counts hold no point of the RTL")
    line_percent = percent(totals["line_hit"], totals["line"])
    branch_percent = percent(totals["branch_hit"], totals["branch"])
    measured = (("line", line_percent), ("branch", branch_percent))
    below = [f"{kind} coverage {shown(value)}" for kind, value in measured if value < args.target]
    for failure in failures:
        print(f"FAIL coverage: {failure}")
    if below:
        print(f"FAIL coverage: {' and '.join(below)} below the target of {args.target:g}%")
        return 1
    if failures:
        return 1
    print(f"PASS coverage: line {shown(line_percent)}, branch {shown(branch_percent)}, target {args.target:g}%")
    return 0


if __name__ == "__main__":
    sys.exit(main())

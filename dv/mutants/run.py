#!/usr/bin/env python3
"""Apply every row of the mutation table to a copy of the RTL and run its test.

Run from the repository root. The simulator and lint commands come from the
Makefile as templates: {list} is a file list and {tb} the testbench in the
simulator command, {list} and {top} in the lint command, which serves as the
build check, and {sby} the job file in the formal command. Each copy lives in
BUILD/<id>, and BUILD/results.tsv holds the table with its results filled in.

A survivor with a job file EQUIV/<id>.sby is checked against the design it
came from. The job gets the files of EQUIV, the original RTL file, the
mutated one with its module renamed to <module>_mutant, the includes and
any sources listed in EQUIV/<id>.f, and the row counts as equivalent if the
job passes. It runs in BUILD/<id>/equiv, so the other sources of the test
are also found in the folder above.
"""

import argparse
import concurrent.futures
import os
import re
import select
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

COLUMNS = ["id", "draw", "file", "line", "class", "operator", "test", "old", "new", "result", "waiver"]
MAX_WAIVERS = 2
TEST_DIR = "dv/tests/unit"
EQUIV_DIR = "dv/mutants/equiv"
INCLUDE_DIR = "rtl/include"

print_lock = threading.Lock()


class Slots:
    """Job slots of a calling make -j: the one this run was started in, and
    tokens from make's jobserver for every further command. Without a
    jobserver each worker thread runs its commands freely."""

    def __init__(self):
        self.lock = threading.Lock()
        self.own_free = True
        self.read_fd = self.write_fd = None
        for flag in shlex.split(os.environ.get("MAKEFLAGS", "")):
            if flag.startswith("--jobserver-auth=fifo:"):
                try:
                    self.read_fd = self.write_fd = os.open(flag.split(":", 1)[1], os.O_RDWR | os.O_NONBLOCK)
                except OSError:
                    pass
            elif flag.startswith("--jobserver-auth="):
                try:
                    fds = [int(fd) for fd in flag.split("=", 1)[1].split(",")]
                    for fd in fds:
                        os.fstat(fd)
                    self.read_fd, self.write_fd = fds
                except (ValueError, OSError):
                    pass

    def take(self):
        """Wait for a slot and return its token, None for this run's own."""
        if self.read_fd is None:
            return None
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return None
            # Poll, so that the own slot is taken as soon as it frees
            if select.select([self.read_fd], [], [], 0.2)[0]:
                try:
                    token = os.read(self.read_fd, 1)
                except BlockingIOError:
                    continue
                if token:
                    return token

    def give(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.write_fd, token)


slots = Slots()


def say(text):
    with print_lock:
        print(text, flush=True)


def read_table(path):
    header, rows = [], []
    for line in open(path):
        fields = line.rstrip("\n").split("\t")
        # Comments and the removed rows are kept as they are
        if line.startswith("#") or not line.strip():
            header.append(line)
        elif fields[0] == "id" and fields != COLUMNS:
            sys.exit("{}: unexpected columns {}".format(path, fields))
        elif fields[0] != "id":
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return header, rows


def write_table(path, header, rows):
    with open(path, "w") as handle:
        handle.writelines(header + ["\t".join(COLUMNS) + "\n"])
        handle.writelines("\t".join(row[c] for c in COLUMNS) + "\n" for row in rows)


def code_of(text):
    at = text.find("//")
    return (text if at < 0 else text[:at]).strip()


def judge(test, status, log):
    """Mirror the unit test judgement of the Makefile."""
    lines = open(log, errors="replace").read().split("\n")
    passed = status == 0 and "PASS " + test in lines and not any(l.startswith("FAIL " + test) for l in lines)
    reason = next((l for l in lines if l.startswith("FAIL " + test)), "")
    reason = reason or next((l.strip() for l in lines if re.search(r"error|assert|fatal", l, re.I)), "")
    return passed, reason or "exit status {}".format(status)


def run(command, cwd, log, timeout):
    """Exit status and seconds of a command, status None after a time-out."""
    token = slots.take()
    try:
        start = time.monotonic()
        with open(log, "w") as handle:
            process = subprocess.Popen(command, shell=True, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                       start_new_session=True)
            try:
                status = process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                status = None
        return status, time.monotonic() - start
    finally:
        slots.give(token)


def fill(template, **values):
    for key, value in values.items():
        template = template.replace("{" + key + "}", value)
    return template


def simulate(test, args, folder, log, timeout):
    command = fill(args.sim, list=os.path.join(TEST_DIR, test + ".f"), tb=os.path.join(TEST_DIR, test + ".sv"))
    return run(command, folder, log, timeout)


def prepare(row, folder):
    """Copy the test's sources into folder and apply the fault; return the outcome or None."""
    shutil.rmtree(folder, ignore_errors=True)
    def read(path):
        with open(path) as handle:
            return [s for s in (line.split("//")[0].strip() for line in handle) if s]

    entries = read(os.path.join(TEST_DIR, row["test"] + ".f"))
    # A list named with -f is copied and read in place
    lists = [e[3:].strip() for e in entries if e.startswith("-f ")]
    every = entries + [e for name in lists for e in read(name)]
    sources = [e for e in every if not e.startswith(("+", "-"))]
    for path in sources + lists + [os.path.join(TEST_DIR, row["test"] + ext) for ext in (".f", ".sv")]:
        os.makedirs(os.path.join(folder, os.path.dirname(path)), exist_ok=True)
        shutil.copy2(path, os.path.join(folder, path))
    # C++ sources of a testbench need the headers beside them
    for source in (s for s in sources if s.endswith((".c", ".cc", ".cpp"))):
        home = os.path.dirname(source)
        for name in os.listdir(home or "."):
            if name.endswith((".h", ".hpp")):
                shutil.copy2(os.path.join(home, name), os.path.join(folder, home, name))
    for entry in (e for e in every if e.startswith("+incdir+")):
        for include in entry[len("+incdir+"):].split("+"):
            if include and not os.path.exists(os.path.join(folder, include)):
                shutil.copytree(include, os.path.join(folder, include))
    if row["file"] not in sources:
        return "line gone"

    # The line is found by its text, nearest to where it was drawn
    target = os.path.join(folder, row["file"])
    lines = open(target).read().split("\n")
    matches = [n for n, text in enumerate(lines, 1) if code_of(text) == row["old"]]
    if not matches:
        return "line gone"
    number = min(matches, key=lambda n: (abs(n - int(row["line"])), n))
    text = lines[number - 1]
    lines[number - 1] = text[: len(text) - len(text.lstrip())] + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    with open(os.path.join(folder, "rtl.f"), "w") as handle:
        handle.write("\n".join(e for e in entries if not e.startswith("dv/")) + "\n")
    return None


def mutant(row, args, timeout):
    folder = os.path.join(args.build, row["id"])
    outcome = prepare(row, folder)
    if outcome:
        return outcome, ""
    top = os.path.splitext(os.path.basename(row["file"]))[0]
    if run(fill(args.lint, list="rtl.f", top=top), folder, os.path.join(folder, "build.log"), timeout)[0] != 0:
        return "no build", "see {}/build.log".format(folder)
    log = os.path.join(folder, "test.log")
    status, seconds = simulate(row["test"], args, folder, log, timeout)
    if status is None:
        return "time-out", "after {:.0f} s".format(seconds)
    passed, reason = judge(row["test"], status, log)
    if not passed:
        return "killed", reason
    job = os.path.join(EQUIV_DIR, row["id"] + ".sby")
    return prove(row, folder, job, args) if os.path.exists(job) else ("survived", "")


def prove(row, folder, job, args):
    """Run the equivalence job of a survivor."""
    work = os.path.join(folder, "equiv")
    os.makedirs(work)
    for source in (EQUIV_DIR, INCLUDE_DIR):
        for name in os.listdir(source):
            shutil.copy2(os.path.join(source, name), work)
    shutil.copy2(row["file"], work)
    extra = os.path.join(EQUIV_DIR, row["id"] + ".f")
    if os.path.exists(extra):
        for path in (line.split("//")[0].strip() for line in open(extra)):
            if path:
                shutil.copy2(path, work)
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    text = open(os.path.join(folder, row["file"])).read()
    text = re.sub(r"^module\s+{}\b".format(module), "module {}_mutant".format(module), text, count=1, flags=re.M)
    with open(os.path.join(work, module + "_mutant.v"), "w") as handle:
        handle.write(text)
    if run(fill(args.prove, sby=os.path.basename(job)), work, os.path.join(work, "prove.log"), None)[0] == 0:
        return "equivalent", "proved by {}".format(job)
    return "survived", "equivalence check failed, see {}/prove.log".format(work)


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--sim", required=True, help="simulator command template")
    parser.add_argument("--lint", required=True, help="build check command template")
    parser.add_argument("--prove", required=True, help="formal command template")
    parser.add_argument("--test-timeout", type=float, default=300, help="seconds for an unmutated test")
    parser.add_argument("--min-timeout", type=float, default=60, help="least seconds for a mutant")
    parser.add_argument("--timeout-factor", type=float, default=10, help="mutant limit over the unmutated time")
    parser.add_argument("--only", nargs="*", help="run only these ids")
    parser.add_argument("--record", action="store_true", help="write the results into the table")
    args = parser.parse_args()

    started = time.monotonic()
    header, rows = read_table(args.table)
    waived = [r["id"] for r in rows if r["waiver"].strip()]
    if len(waived) > MAX_WAIVERS:
        sys.exit("FAIL mutants: {} waivers, at most {} are allowed".format(len(waived), MAX_WAIVERS))
    selected = [r for r in rows if not args.only or r["id"] in args.only]
    os.makedirs(os.path.join(args.build, "base"), exist_ok=True)

    # Unit tests on the unmutated design
    def baseline(test):
        log = os.path.join(args.build, "base", test + ".log")
        status, seconds = simulate(test, args, ".", log, args.test_timeout)
        return status is not None and judge(test, status, log)[0], seconds

    tests = sorted({r["test"] for r in selected})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base = dict(zip(tests, pool.map(baseline, tests)))
    for test in tests:
        if not base[test][0]:
            say("skip {}: fails on the unmutated design".format(test))

    # Mutants, longest tests first
    runnable = sorted((r for r in selected if base[r["test"]][0]), key=lambda r: -base[r["test"]][1])
    results = {}

    def one(row):
        timeout = max(args.min_timeout, args.timeout_factor * base[row["test"]][1])
        outcome, reason = mutant(row, args, timeout)
        results[row["id"]] = outcome
        label = "survived (waived)" if outcome == "survived" and row["waiver"].strip() else outcome
        say("{:<4} {:<17} {}:{} {} ({}){}".format(row["id"], label, row["file"], row["line"], row["operator"],
                                                  row["test"], ": " + reason if reason else ""))

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(one, runnable))
    for row in selected:
        row["result"] = results.get(row["id"], row["result"])
    write_table(os.path.join(args.build, "results.tsv"), header, rows)
    if args.record:
        write_table(args.table, header, rows)

    # Summary
    count = lambda outcome: sum(1 for r in results.values() if r == outcome)
    open_survivors = [r["id"] for r in runnable if results[r["id"]] == "survived" and not r["waiver"].strip()]
    broken = [r["id"] for r in runnable if results[r["id"]] not in ("killed", "survived", "equivalent")]
    skipped = [r["id"] for r in selected if not base[r["test"]][0]]
    notes = ["{} {}".format(count(k), k) for k in ("no build", "line gone", "time-out") if count(k)]
    notes += ["{} skipped".format(len(skipped))] if skipped else []
    if notes:
        say(", ".join(notes))
    survived = count("survived") + count("equivalent")
    if survived:
        say("survivors: {} proved equivalent, {} waived, {} open".format(
            count("equivalent"), survived - count("equivalent") - len(open_survivors), len(open_survivors)))
    say("run time {:.0f} s".format(time.monotonic() - started))
    if open_survivors:
        say("FAIL mutants: survivors without a waiver: {}".format(" ".join(open_survivors)))
    if broken:
        say("FAIL mutants: rows to replace or rerun: {}".format(" ".join(broken)))
    # A row whose test fails unmutated cannot be judged, so it fails the run
    if skipped:
        say("FAIL mutants: rows not run, as their test fails unmutated: {}".format(" ".join(skipped)))
    say("{} killed, {} survived".format(count("killed"), survived))
    return 1 if open_survivors or broken or skipped else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Plants each mutant of the table in its own copy of the tree and runs its named test."""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COPY = ["rtl", "dv", "sw", "syn", "Makefile"]
MAX_WAIVED = 2


def read_table():
    with open(TABLE) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip() and not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:]]


def plant(row, work):
    """Copies the tree to work and applies the row's fault, if any; returns False when its line is gone."""
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    for name in COPY:
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(work, name), ignore=shutil.ignore_patterns("build", "__pycache__"))
        else:
            shutil.copy(source, work)
    if not row.get("file"):
        return True
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    # Edits elsewhere in the file move a line, so the nearest line with the
    # old text is taken
    recorded = int(row["line"]) - 1
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda i: abs(i - recorded))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run(command, cwd, log, timeout):
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        try:
            return subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return None


# A kill needs the testbench's own failure report: a FAIL verdict (the cycle
# watchdog reports one too) or a failed assertion. A crash, a build error or
# a wall-clock time-out is no kill.
ASSERTION = r".*%(?:Error|Fatal): .*Assertion failed.*"
UNIT_FAILURE = re.compile(rf"^(FAIL\b.*|{ASSERTION})$", re.M)
TOP_FAILURE = re.compile(rf"^(FAIL \S+ seed \d+|pcap check: frame \d+: .*|{ASSERTION})$", re.M)


def failure_line(path, pattern):
    try:
        with open(path, errors="replace") as handle:
            text = handle.read()
    except OSError:
        return None
    if "wall-clock timeout" in text:
        return None
    match = pattern.search(text)
    return match.group(0).strip()[:120] if match else None


def judge(row, build, timeout, jobs):
    """Runs one mutant: killed, survived, no-build, timeout, no-verdict or gone, with a detail."""
    work = os.path.join(build, row["id"])
    if not plant(row, work):
        return "gone", "the line no longer holds the old text"
    log = os.path.join(work, "mutant.log")
    test = row["test"]
    if test.startswith("unit:"):
        name = test.split(":", 1)[1]
        unit_build = os.path.join(work, "build")
        binary = os.path.join(unit_build, "unit", name, "tb")
        status = run(["make", "--no-print-directory", f"unit-{name}", f"BUILD={unit_build}", f"JOBS={jobs}"],
                     work, log, timeout)
        if status is None:
            return "timeout", f"no result in {timeout} s"
        if not os.path.exists(binary):
            return "no-build", "the testbench did not build"
        if status == 0:
            return "survived", "unit test passed"
        line = failure_line(os.path.join(unit_build, "unit", name, "run.log"), UNIT_FAILURE)
        if line is None:
            return "no-verdict", "stopped without a failure report"
        return "killed", line
    tb_build = os.path.join(work, "build", "verif")
    status = run(["make", "--no-print-directory", "-C", "dv/tb", "tb", f"BUILD={tb_build}", f"JOBS={jobs}"],
                 work, log, timeout)
    if status is None:
        return "timeout", f"no build in {timeout} s"
    if status != 0:
        return "no-build", "the harness did not build"
    seed = row.get("seed", "1") or "1"
    status = run([sys.executable, "dv/scripts/run_tests.py", "--tb", os.path.join(tb_build, "mtoe_tb"),
                  "--out", os.path.join(tb_build, "run"), "--only", test, "--seed", seed], work, log, timeout)
    if status is None:
        return "timeout", f"no result in {timeout} s"
    if status == 0:
        return "survived", "top-level test passed"
    line = failure_line(os.path.join(tb_build, "run", f"{test}_{seed}.log"), TOP_FAILURE)
    if line is None:
        return "no-verdict", "stopped without a failure report"
    return "killed", line


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--only", help="run these mutant ids, comma separated")
    parser.add_argument("--parallel", type=int, default=4)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--test", help="run the mutants against this test instead of their own")
    args = parser.parse_args()
    # Each mutant's make runs inside its copy, so a relative path would point elsewhere
    args.build = os.path.abspath(args.build)

    rows = [r for r in read_table() if not args.only or r["id"] in args.only.split(",")]
    if args.test:
        rows = [dict(r, test=args.test) for r in rows]
    if not rows:
        print("no mutants to run")
        return 1
    os.makedirs(args.build, exist_ok=True)

    # Every named test must first pass on the unchanged tree, so that a kill is the fault's
    controls = [{"id": "control-" + test.replace(":", "-"), "test": test, "seed": seed}
                for test, seed in sorted({(r["test"], r.get("seed", "1") or "1") for r in rows})]
    with concurrent.futures.ThreadPoolExecutor(args.parallel) as pool:
        results = list(pool.map(lambda r: judge(r, args.build, args.timeout, args.jobs), controls + rows))
    control_results, results = results[:len(controls)], results[len(controls):]

    killed = waived = failed = 0
    for control, (verdict, detail) in zip(controls, control_results):
        if verdict != "survived":
            failed += 1
            print(f"{'CONTROL':9} {control['test']}: {verdict}, {detail} on the unchanged tree")
    for row, (verdict, detail) in zip(rows, results):
        waiver = row.get("waiver", "")
        if verdict == "killed":
            killed += 1
            mark = "KILLED"
        elif verdict == "survived" and waiver:
            waived += 1
            mark = "WAIVED"
            detail += f" (waived: {waiver})"
        else:
            failed += 1
            mark = verdict.upper()
        print(f"{mark:9} {row['id']} {row['unit']:10} {row['file']}:{row['line']} {row['test']}: {detail}")
    if waived > MAX_WAIVED:
        print(f"FAIL: {waived} mutants waived, at most {MAX_WAIVED} may be")
        failed += 1
    print(f"{killed} killed, {waived} waived, {failed} not killed of {len(rows)} mutants")
    print(f"mutants: {killed + waived} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Builds and runs the unit and top-level tests of a list in parallel."""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.abspath(os.path.join(HERE, "..", ".."))
FUZZ = os.path.join(HERE, "fuzz_frames.py")
PCAP_CHECK = os.path.join(HERE, "pcap_check.py")
COVER_SV = os.path.join(REPO, "dv", "checkers", "cover", "mtoe_cover.sv")
COVER_FLAGS = "--coverage-line --coverage-user"
# gcc takes many minutes over the one function that registers every
# coverage point at -O2, so the cold code of a coverage build is compiled
# without optimisation.
COVER_OPT = "-MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_SLOW=-O0"
UNIT_PREFIX = "unit:"
FAIL_ERROR_LIMIT = 1000


class Row:
    def __init__(self, name, seed, expect, extra, where, messages=()):
        self.name, self.seed, self.expect, self.extra, self.where = name, seed, expect, extra, where
        self.messages = list(messages)

    @property
    def unit(self):
        return self.name.startswith(UNIT_PREFIX)

    @property
    def label(self):
        return f"{self.name} seed {self.seed}"


def read_list(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            where = f"{path}:{number}"
            tokens = []
            for quoted, bare in re.findall(r'"([^"]*)"|(\S+)', line):
                if bare.startswith("#"):
                    break
                tokens.append((quoted, bare))
            if not tokens:
                continue

            # An indented line of quoted texts carries on the messages of the row above
            if line[0].isspace() and not tokens[0][1]:
                if not rows or rows[-1].expect != "fail" or rows[-1].extra or any(bare for quoted, bare in tokens):
                    raise SystemExit(f"{where}: a continued line holds only the quoted messages of a fail row "
                                     "without arguments")
                rows[-1].messages += [quoted for quoted, bare in tokens]
                continue
            fields = [bare for quoted, bare in tokens[:3]]
            if len(tokens) < 3 or not all(fields) or not fields[1].isdigit() or fields[2] not in ("pass", "fail"):
                raise SystemExit(f"{where}: expected NAME SEED pass|fail [\"MESSAGE\" ...] [ARGS], got '{line.strip()}'")

            # Quoted messages follow the status of a fail row, then the arguments
            rest = tokens[3:]
            messages = []
            while rest and not rest[0][1]:
                messages.append(rest.pop(0)[0])
            if any(not bare for quoted, bare in rest) or any(not m.strip() for m in messages):
                raise SystemExit(f"{where}: a message must be quoted, non-empty and come before the arguments")
            if fields[2] == "fail" and not messages:
                raise SystemExit(f"{where}: a fail row names the error it is expected to report, in double quotes")
            if fields[2] == "pass" and messages:
                raise SystemExit(f"{where}: only a fail row takes messages")
            rows.append(Row(fields[0], int(fields[1]), fields[2], [bare for quoted, bare in rest], where, messages))
    return rows


def scapy_python():
    """An interpreter that can import scapy: this one, or the system one from the Debian package."""
    for candidate in (sys.executable, "/usr/bin/python3"):
        if os.path.exists(candidate) and subprocess.run(
                [candidate, "-c", "import scapy.all"], capture_output=True).returncode == 0:
            return candidate
    return "python3"


def run_command(command, log_path, timeout, env=None, cwd=None):
    """Runs a command with its output in a log; returns (exit code, output)."""
    try:
        run = subprocess.run(command, capture_output=True, text=True, env=env, cwd=cwd,
                             timeout=timeout or None)
        output, code = run.stdout + run.stderr, run.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        output += f"\nwall-clock timeout after {timeout} s\n"
        code = -1
    with open(log_path, "w") as handle:
        handle.write(" ".join(command) + "\n" + output)
    return code, output


ERROR_PREFIXES = ("ERROR", "%Error", "pcap check: frame", "aborted", "wall-clock", "pcap check: tshark",
                  "pcap check: no", "FAIL", "coverage:")
# Checker messages carry the simulation time in front
TIME_TAG = re.compile(r"^\[\d+\] ")
VERDICT = re.compile(r"^FAIL \S+ seed \d+$")


def error_lines(output):
    lines = [TIME_TAG.sub("", line) for line in output.splitlines()]
    return [line for line in lines if line.startswith(ERROR_PREFIXES) and not VERDICT.match(line)]


def first_error(output, code):
    errors = error_lines(output)
    return errors[0] if errors else f"exit code {code}"


def judge_failure(row, errors):
    """A failed run of a fail row: every listed message seen and nothing else. Returns the reason
    it is not an expected failure, or an empty string."""
    if not errors:
        return "failed with no error message"
    missing = [m for m in row.messages if not any(m in line for line in errors)]
    if missing:
        return f"expected error not seen: {missing[0]}"
    for line in errors:
        if not any(m in line for m in row.messages):
            return f"error besides the listed ones: {line}"
    return ""


def build_top(args):
    """Builds mtoe_tb once; returns (path or None, reason)."""
    if args.tb:
        return (args.tb, "") if os.path.exists(args.tb) else (None, f"testbench {args.tb} not built")
    verif = os.path.join(args.build, "verif")
    os.makedirs(verif, exist_ok=True)
    command = ["make", "--no-print-directory", "-C", os.path.join(REPO, "dv", "tb"), "tb",
               f"BUILD={verif}", f"JOBS={args.jobs}"]
    if args.coverage:
        command += [f"EXTRA_VFLAGS={COVER_FLAGS} {COVER_OPT}", f"EXTRA_SV={COVER_SV}", "COPT="]
    start = time.time()
    code, output = run_command(command, os.path.join(args.build, "tb_build.log"), 0)
    if code != 0:
        return None, "testbench build failed, see " + os.path.join(args.build, "tb_build.log")
    print(f"BUILT  mtoe_tb in {time.time() - start:.0f} s", flush=True)
    return os.path.join(verif, "mtoe_tb"), ""


def coverage_file(args, row):
    name = row.name.replace(UNIT_PREFIX, "unit_")
    return os.path.join(args.build, "data", f"{name}_{row.seed}.dat")


def collect_coverage(args, row, source, output):
    """Moves the run's coverage data into the data folder; a run without it fails."""
    if not args.coverage:
        return True, output
    if row.expect != "pass":
        return True, output
    if not os.path.exists(source):
        return False, output + f"\ncoverage: no data written at {source}\n"
    shutil.move(source, coverage_file(args, row))
    return True, output


def run_unit(args, row):
    name = row.name[len(UNIT_PREFIX):]
    if not os.path.isdir(os.path.join(REPO, "dv", "unit", name)):
        return None, f"no testbench dv/unit/{name}", []

    # The build has no time limit, only the simulation
    command = ["make", "--no-print-directory", "-C", REPO, f"unit-build-{name}", f"BUILD={args.build}",
               f"JOBS={args.jobs}"]
    if args.coverage:
        command.append("COVERAGE=1")
    log_path = os.path.join(args.build, f"unit-{name}_{row.seed}.out")
    code, output = run_command(command, log_path, 0)
    if code != 0:
        return None, f"build failed, see {log_path}", []

    folder = os.path.join(args.build, "unit", name)
    source = os.path.join(folder, "coverage.dat")
    if os.path.exists(source):
        os.remove(source)
    code, output = run_command([os.path.join(folder, "tb"), f"+verilator+seed+{row.seed}"],
                               os.path.join(folder, f"run_{row.seed}.log"), args.timeout, cwd=folder)
    passed = code == 0 and re.search(r"^PASS", output, re.M) is not None
    if passed:
        passed, output = collect_coverage(args, row, source, output)
    return passed, "" if passed else first_error(output, code), error_lines(output)


def run_top(args, row, tb):
    out = args.out
    os.makedirs(out, exist_ok=True)
    command = [tb, "--test", row.name, "--seed", str(row.seed), "--out", out] + row.extra
    # A listed failure runs on past checker failures, so that every other error is still reported
    if row.expect == "fail":
        command.append(f"+verilator+error+limit+{FAIL_ERROR_LIMIT}")
    if args.frames:
        command += ["--frames", str(args.frames)]
    env = dict(os.environ, MTOE_FUZZ_SCRIPT=FUZZ, MTOE_PYTHON=args.python)
    log_path = os.path.join(out, f"{row.name}_{row.seed}.log")
    code, output = run_command(command, log_path, args.timeout, env=env)
    if output.startswith("usage: mtoe_tb"):
        return None, f"mtoe_tb has no test {row.name}", [], []
    passed = code == 0 and re.search(rf"^PASS {re.escape(row.name)} ", output, re.M) is not None

    # Capture check, with the warnings the test itself declared
    pcap = os.path.join(out, f"{row.name}_{row.seed}.pcap")
    expects = re.findall(r"^EXPECT_WARNING (.*)$", output, re.M)
    check_command = [sys.executable, PCAP_CHECK, pcap] + [x for e in expects for x in ("--expect", e)]
    if os.path.exists(pcap):
        check = subprocess.run(check_command, capture_output=True, text=True)
        tail = check.stdout + check.stderr
        if check.returncode != 0:
            passed = False
            if not error_lines(tail):
                tail += f"pcap check: no verdict, exit code {check.returncode}\n"
    else:
        tail = "pcap check: no capture written\n"
        passed = False
    if passed:
        passed, tail = collect_coverage(args, row, os.path.join(out, f"{row.name}_{row.seed}.dat"), tail)
    with open(log_path, "a") as handle:
        handle.write(tail)
    output += tail
    measures = re.findall(r"^MEASURE .*$", output, re.M)
    errors = error_lines(output)
    if not passed and not errors:
        errors = [f"exit code {code}"]
    return passed, "" if passed else first_error(output, code), measures, errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=os.path.join(REPO, "dv", "tests", "tests.txt"))
    parser.add_argument("--only", help="run this test alone (unit:NAME for a unit testbench)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=0)
    parser.add_argument("--build", default=os.path.join(REPO, "build"))
    parser.add_argument("--tb", help="a built mtoe_tb to use instead of building one")
    parser.add_argument("--out", help="run folder of the top-level tests")
    parser.add_argument("--par", type=int, default=int(os.environ.get("PAR", "2")))
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--coverage", action="store_true",
                        help="build with coverage and the cover points, and keep each run's data")
    args = parser.parse_args()

    args.build = os.path.abspath(args.build)
    args.out = os.path.abspath(args.out or os.path.join(args.build, "verif", "run"))
    if args.tb:
        args.tb = os.path.abspath(args.tb)
    if args.only:
        rows = [Row(args.only, args.seed, "pass", [], "--only")]
    else:
        rows = read_list(args.list)
    os.makedirs(args.build, exist_ok=True)
    if args.coverage:
        data = os.path.join(args.build, "data")
        shutil.rmtree(data, ignore_errors=True)
        os.makedirs(data)
        with open(os.path.join(args.build, "runs.txt"), "w") as handle:
            # Only a passing run is counted, so a known failure adds no data
            for row in rows:
                if row.expect == "pass":
                    handle.write(coverage_file(args, row) + "\n")
    args.python = scapy_python()

    # The testbench is built once, alongside the unit testbenches
    top_build = {}
    builder = None
    if any(not row.unit for row in rows):
        builder = threading.Thread(target=lambda: top_build.update(tb=build_top(args)))
        builder.start()

    def top_tb():
        builder.join()
        return top_build["tb"]

    def job(row):
        start = time.time()
        if row.unit:
            passed, reason, errors = run_unit(args, row)
            measures = []
        else:
            tb, reason = top_tb()
            if tb is None:
                passed, measures, errors = None, [], []
            else:
                passed, reason, measures, errors = run_top(args, row, tb)
        return passed, reason, measures, errors, time.time() - start

    # Units first, because each builds its own testbench
    order = sorted(range(len(rows)), key=lambda i: not rows[i].unit)
    counts = {"PASS": 0, "FAIL": 0, "XFAIL": 0, "XPASS": 0, "ERROR": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.par)) as pool:
        futures = {pool.submit(job, rows[i]): rows[i] for i in order}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            passed, reason, measures, errors, elapsed = future.result()
            note = reason
            # A test that cannot run is an error whatever the list expects
            if passed is None:
                status = "ERROR"
            elif row.expect == "pass":
                status = "PASS" if passed else "FAIL"
            elif passed:
                status = "XPASS"
            else:
                unexpected_error = judge_failure(row, errors)
                status = "FAIL" if unexpected_error else "XFAIL"
                note = f"listed as fail at {row.where}, {unexpected_error}" if unexpected_error else reason
            counts[status] += 1
            if status == "XPASS":
                note = f"listed as fail at {row.where} but passed"
            print(f"{status:6} {row.name:24} seed {row.seed:<6} {elapsed:7.1f} s  {note}", flush=True)
            for line in measures:
                print(f"       {line}", flush=True)

    unexpected = counts["FAIL"] + counts["XPASS"] + counts["ERROR"]
    print(f"{counts['XFAIL']} expected failures, {counts['XPASS']} unexpected passes, "
          f"{counts['FAIL']} unexpected failures, {counts['ERROR']} not run")
    print(f"{counts['PASS'] + counts['XPASS']} passed, "
          f"{counts['FAIL'] + counts['XFAIL'] + counts['ERROR']} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())

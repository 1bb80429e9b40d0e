#!/usr/bin/env python3
# ============================================================================
# run_tests.py : parallel regression runner for every tests.list
# ============================================================================
"""Run the simulation tests registered in dv/**/tests.list.

A tests.list line holds, separated by blanks: test name, file list (relative
to the repository root), top module, seed, then any number of plusargs
(+NAME or +NAME=VALUE) and an optional wall-clock limit in seconds written as
timeout=N.  Lines starting with # are comments.

A test passes when the simulator exits 0, its log holds the line TEST PASSED
and no line matches the failure pattern. A test listed in dv/known_issues.txt
for this run (--run) is reported as KNOWN when its log ends in the bench's
TEST FAILED verdict and every failing line matches the failure that its line
names; any other failure, a run cut short or a crash fails the run.  The
simulator command comes from the environment (see tools/tools.mk), so this
script names no tool.

With --build-command the tests are grouped by file list and top, each group
is built once, and its tests start as soon as its own build ends.
"""

import argparse
import concurrent.futures
import contextlib
import fcntl
import fnmatch
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

PASS_LINE = "TEST PASSED"
FAIL_VERDICT = "TEST FAILED"
RUNS = ("test", "coverage")
DEFAULT_TIMEOUT = 300
BUILD_TIMEOUT = 3600

# Any line naming an error fails the test, whatever printed it. The
# simulator's own report forms come from SIM_FAIL_PATTERN.
GENERIC_FAIL = r"TEST FAILED|\bError\b|\bFATAL\b"


class Test:
    def __init__(self, name, file_list, top, seed, plusargs, timeout, origin):
        self.name = name
        self.file_list = file_list
        self.top = top
        self.seed = seed
        self.plusargs = plusargs
        self.timeout = timeout
        self.origin = origin
        self.build_list = file_list


def parse_lists(root, lists=None):
    tests = {}
    errors = []
    paths = [root / name for name in lists] if lists else sorted((root / "dv").rglob("tests.list"))
    for path in paths:
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            where = f"{path.relative_to(root)}:{number}"
            words = line.split()
            if len(words) < 4 or not words[3].isdigit():
                errors.append(f"{where}: expected name, file list, top, seed")
                continue
            plusargs = []
            timeout = DEFAULT_TIMEOUT
            for word in words[4:]:
                if word.startswith("+"):
                    plusargs.append(word)
                elif re.fullmatch(r"timeout=\d+", word):
                    timeout = int(word.split("=")[1])
                else:
                    errors.append(f"{where}: unexpected word '{word}'")
            name = words[0]
            if name in tests:
                errors.append(f"{where}: test {name} also in {tests[name].origin}")
                continue
            tests[name] = Test(name, words[1], words[2], int(words[3]),
                               plusargs, timeout, where)
    return tests, errors


class Known:
    """One line of the known-issue list.

    runs names the runner runs that the line concerns (all, or a comma
    separated list such as test or coverage), and failure is a regular
    expression that every failing line of the test's log must match.
    """

    def __init__(self, runs, failure, reason):
        self.runs = runs
        self.failure = re.compile(failure)
        self.reason = reason

    def concerns(self, run):
        return self.runs == "all" or run in self.runs.split(",")

    def excuses(self, status, failures):
        return (status == "fail" and bool(failures) and FAIL_VERDICT in failures[-1]
                and all(self.failure.search(f) for f in failures))


def parse_known_issues(root):
    """Return the known issues by test name, missed targets, errors."""
    known, targets, errors = {}, {}, []
    path = root / "dv" / "known_issues.txt"
    if not path.exists():
        return known, targets, errors
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in raw.split("\t")]
        if fields[0].startswith("make ") and len(fields) == 2:
            targets[fields[0]] = fields[1]
            continue
        if len(fields) != 4 or not all(fields):
            errors.append(f"dv/known_issues.txt:{number}: expected name, runs, failure, reason")
            continue
        if fields[1] != "all" and not set(fields[1].split(",")) <= set(RUNS):
            errors.append(f"dv/known_issues.txt:{number}: runs must be all or of {', '.join(RUNS)}")
            continue
        if fields[0] in known:
            errors.append(f"dv/known_issues.txt:{number}: {fields[0]} is listed twice")
            continue
        try:
            entry = Known(*fields[1:])
        except re.error as error:
            errors.append(f"dv/known_issues.txt:{number}: failure pattern: {error}")
            continue
        known[fields[0]] = entry
    return known, targets, errors


def expand(template, test):
    return template.format(list=test.file_list, top=test.top, build=test.build_list,
                           seed=test.seed, plusargs=" ".join(test.plusargs))


def build_name(test):
    return f"{Path(test.build_list).stem}-{test.top}"


def longest_first(tests):
    """Tests with the longest time limit start first, in list order otherwise."""
    return sorted(tests, key=lambda test: -test.timeout)


def order_builds(groups, first):
    """Named builds first in the order given, then the largest groups."""
    def rank(name):
        for index, pattern in enumerate(first):
            if fnmatch.fnmatchcase(name, pattern):
                return (index, 0)
        return (len(first), -len(groups[name]))
    return sorted(groups, key=rank)


def prepare_workdir(root, workdir):
    # Links to the tree let file lists relative to the root work from here
    if workdir.exists():
        shutil.rmtree(workdir)
    workdir.mkdir(parents=True)
    for entry in root.iterdir():
        if entry.name not in ("build", ".git") and not workdir.is_relative_to(entry.resolve()):
            (workdir / entry.name).symlink_to(entry.resolve())


class Slots:
    """Slots of the machine shared by every runner of one CI run.

    Each slot is a lock file in the folder named by CI_SLOT_DIR, and CI_SLOT_COUNT
    gives their number. Without CI_SLOT_DIR every command starts at once.
    """

    def __init__(self):
        folder = os.environ.get("CI_SLOT_DIR")
        count = int(os.environ.get("CI_SLOT_COUNT", "0") or 0)
        self.paths = [Path(folder) / f"slot{n}" for n in range(count)] if folder else []

    @contextlib.contextmanager
    def held(self, eager=False):
        if not self.paths:
            yield
            return
        while True:
            for path in random.sample(self.paths, len(self.paths)):
                handle = os.open(path, os.O_CREAT | os.O_RDWR)
                try:
                    fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                except BlockingIOError:
                    os.close(handle)
                    continue
                try:
                    yield
                finally:
                    os.close(handle)
                return
            # An eager command asks more often, so it takes the next free slot
            time.sleep(0.05 if eager else 0.2 + random.random())


SLOTS = Slots()


def run_command(command, workdir, log, timeout, eager=False):
    with SLOTS.held(eager):
        return run_held(command, workdir, log, timeout)


def keep_priority():
    """Give the new session's scheduling group the nice value of this process.

    Linux schedules each session as a group of its own where autogroups are
    on, and the nice value of a process then only counts inside its group.
    """
    try:
        Path("/proc/self/autogroup").write_text(f"{os.nice(0)}\n")
    except OSError:
        pass


def run_held(command, workdir, log, timeout):
    started = time.monotonic()
    with open(log, "w") as out:
        process = subprocess.Popen(command, shell=True, cwd=workdir,
                                   stdout=out, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL,
                                   start_new_session=True, preexec_fn=keep_priority)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - started


def judge_log(log, fail_pattern):
    """Return (passed, detail, every failing line)."""
    passed_line = False
    failures = []
    for line in Path(log).read_text(errors="replace").splitlines():
        if fail_pattern.search(line):
            failures.append(line.strip())
        elif line.strip() == PASS_LINE:
            passed_line = True
    if failures:
        return False, failures[0][:160], failures
    if not passed_line:
        return False, f"no '{PASS_LINE}' line", failures
    return True, "", failures


def run_test(test, root, build, settings, build_check=False):
    """Return (status, detail, seconds, failing lines); status is pass, fail,
    timeout or build."""
    workdir = build / "test" / test.name
    prepare_workdir(root, workdir)
    seconds = 0.0
    if build_check:
        code, seconds = run_command(expand(settings["build"], test), workdir,
                                    workdir / "build.log", test.timeout)
        if code != 0:
            return "build", "does not build (build.log)", seconds, []
    code, elapsed = run_command(expand(settings["run"], test), workdir,
                                workdir / "sim.log", test.timeout)
    seconds += elapsed
    if code is None:
        return "timeout", f"over {test.timeout} s", seconds, []
    ok, detail, failures = judge_log(workdir / "sim.log", settings["fail"])
    if code < 0 or code >= 128:
        failures.append(f"simulator ended by signal (exit code {code})")
    if code != 0:
        return "fail", f"exit code {code}" + (f": {detail}" if detail else ""), seconds, failures
    if not ok:
        return "fail", detail, seconds, failures
    return "pass", "", seconds, failures


def run_groups(args, selected, root, build, pool, run_one, report, lock):
    """Build each group of tests once and queue its tests when the build ends."""
    aliases = dict(text.split("=", 1) for text in args.build_alias)
    groups = {}
    for test in selected:
        test.build_list = aliases.get(test.file_list, test.file_list)
        groups.setdefault(build_name(test), []).append(test)
    logs = build / "builds"
    logs.mkdir(parents=True, exist_ok=True)
    runs = []

    def build_group(name):
        tests = groups[name]
        code, seconds = run_command(expand(args.build_command, tests[0]), root,
                                    logs / f"{name}.log", BUILD_TIMEOUT, eager=True)
        with lock:
            word = "BUILT" if code == 0 else "NOBUILD"
            print(f"{word:8} {name:32} {seconds:7.1f} s", flush=True)
        for test in longest_first(tests):
            if code == 0:
                runs.append(pool.submit(run_one, test))
            else:
                report(test, "build", f"no build ({logs / (name + '.log')})", 0.0, [])

    first = [p for p in args.build_first.split(",") if p]
    with concurrent.futures.ThreadPoolExecutor(max(1, args.build_jobs)) as builder:
        for future in [builder.submit(build_group, n) for n in order_builds(groups, first)]:
            future.result()
    for future in runs:
        future.result()


def simulator_settings():
    missing = [name for name in ("SIM_RUN", "SIM_BUILD", "SIM_FAIL_PATTERN")
               if not os.environ.get(name)]
    if missing:
        sys.exit(f"run_tests: {', '.join(missing)} not set; run through make")
    pattern = f"{GENERIC_FAIL}|{os.environ['SIM_FAIL_PATTERN']}"
    return {"run": os.environ["SIM_RUN"], "build": os.environ["SIM_BUILD"],
            "fail": re.compile(pattern)}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", default=Path(__file__).resolve().parent.parent,
                        type=Path, help="repository root")
    parser.add_argument("--build", type=Path, help="build folder, build under the root by default")
    parser.add_argument("--filter", help="glob on test names, comma separated")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--list", action="store_true", help="list tests only")
    parser.add_argument("--tests", action="append",
                        help="test list to run instead of every dv/**/tests.list")
    parser.add_argument("--build-command",
                        help="command that builds the group of {build} and {top}")
    parser.add_argument("--build-jobs", type=int, default=2, help="builds at once")
    parser.add_argument("--build-first", default="",
                        help="build names (list-top globs, comma separated) to start first")
    parser.add_argument("--build-alias", action="append", default=[],
                        help="LIST=OTHER runs the tests of LIST on the build of OTHER")
    parser.add_argument("--run", default="test",
                        help="name of this run, which selects its known issues")
    args = parser.parse_args()

    root = args.root.resolve()
    build = (args.build or root / "build").resolve()
    tests, errors = parse_lists(root, args.tests)
    for error in errors:
        print(f"ERROR {error}")
    selected = list(tests.values())
    if args.filter:
        patterns = args.filter.split(",")
        selected = [t for t in selected
                    if any(fnmatch.fnmatchcase(t.name, p) for p in patterns)]
        if not selected:
            print(f"no test matches '{args.filter}'")
            print("0 passed, 1 failed")
            return 1
    if args.list:
        for test in selected:
            print(f"{test.name:32} {test.origin}")
        return 0
    if not selected:
        print("no tests registered")

    settings = simulator_settings()
    listed, targets, known_errors = parse_known_issues(root)
    known = {name: entry for name, entry in listed.items() if entry.concerns(args.run)}
    errors += known_errors
    for error in known_errors:
        print(f"ERROR {error}")
    for name, reason in targets.items():
        print(f"known issue, missed target: {name} ({reason})")
    if not args.tests:
        for name in sorted(set(listed) - set(tests)):
            print(f"ERROR known issue names no test: {name}")
            errors.append(name)
    results = {}
    lock = threading.Lock()

    # A listed test's failure is known only if every failing line is the one
    # its line names. Any other failure, a time-out or a build error fails.
    def report(test, status, detail, seconds, failures):
        with lock:
            if status != "pass" and test.name in known and known[test.name].excuses(status, failures):
                status = "known"
            results[test.name] = status
            note = f"  {detail}" if detail else ""
            print(f"{status.upper():8} {test.name:32} {seconds:7.1f} s{note}", flush=True)

    def run_one(test):
        report(test, *run_test(test, root, build, settings))

    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        if args.build_command:
            run_groups(args, selected, root, build, pool, run_one, report, lock)
        else:
            for future in [pool.submit(run_one, t) for t in longest_first(selected)]:
                future.result()

    passed = [n for n, s in results.items() if s == "pass"]
    known_failed = [n for n, s in results.items() if s == "known"]
    known_passed = [n for n in passed if n in known]
    failed = [n for n, s in results.items() if s not in ("pass", "known")]
    print()
    for name in known_failed:
        print(f"known issue, still failing: {name} ({known[name].reason})")
    for name in known_passed:
        print(f"known issue, now passing: {name}")
    for name in sorted(failed):
        print(f"failed: {name} ({build / 'test' / name / 'sim.log'})")
    print(f"known issues: {len(known_failed)} failed, {len(known_passed)} passed")
    failed_count = len(failed) + len(errors)
    summary = f"{len(passed)} passed, {failed_count} failed"
    print(summary)
    summary_file = build / "test" / "summary.txt"
    summary_file.parent.mkdir(parents=True, exist_ok=True)
    summary_file.write_text(summary + "\n")
    return 1 if failed_count else 0


if __name__ == "__main__":
    sys.exit(main())

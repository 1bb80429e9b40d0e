#!/usr/bin/env python3
# ============================================================================
# run.py : run every formal proof and report one line each
# ============================================================================
"""Run each dv/formal/*/*.sby into build/formal/<name>/.

A proof passes only when SymbiYosys writes PASS into its status file. FAIL,
UNKNOWN, ERROR, a time-out or a missing status file fail the run. A proof
listed in dv/known_issues.txt as "make formal <name>" may end in FAIL (a
counterexample) without failing the run; any other result still fails.
"""

import argparse
import concurrent.futures
import configparser
import fnmatch
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
KNOWN = ROOT / "dv" / "known_issues.txt"
KNOWN_PREFIX = "make formal "
DEFAULT_TIMEOUT = 600


def read_known():
    known = {}
    if KNOWN.exists():
        for raw in KNOWN.read_text().splitlines():
            name, _, reason = raw.partition("\t")
            if name.startswith(KNOWN_PREFIX) and reason.strip():
                known[name[len(KNOWN_PREFIX):].strip()] = reason.strip()
    return known


def describe(path):
    """Engine, mode and depth as the .sby file states them."""
    sections = {}
    current = None
    for raw in path.read_text().splitlines():
        line = raw.strip()
        heading = re.fullmatch(r"\[(\w+)\]", line)
        if heading:
            current = heading.group(1)
            sections[current] = []
        elif current and line and not line.startswith("#"):
            sections[current].append(line)
    options = dict(line.split(None, 1) for line in sections.get("options", []) if " " in line)
    engines = sections.get("engines", [])
    mode = options.get("mode", "")
    engine = engines[0] if engines else ""
    if not mode or not engine:
        return None
    if mode == "prove":
        depth = "unbounded"
    else:
        depth = options.get("depth", "20")
    return engine, mode, depth


def end_session(session):
    """Kill every process of a session. sby puts each engine in a process
    group of its own, so a group kill would leave the solvers running."""
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[3]) == session:
            try:
                os.kill(int(entry.name), signal.SIGKILL)
            except ProcessLookupError:
                pass


def run_proof(path, build, timeout):
    name = path.stem
    work = build / name
    if work.exists():
        shutil.rmtree(work)
    log = build / f"{name}.log"
    start = time.monotonic()
    # Each proof is a session of its own, so that it is scheduled as a group
    # of its own beside the simulations rather than sharing one with them
    with open(log, "w") as output:
        process = subprocess.Popen(["sby", "-f", "-d", str(work), str(path.relative_to(ROOT))],
                                   cwd=ROOT, stdout=output, stderr=subprocess.STDOUT,
                                   env=dict(os.environ, TMPDIR="/tmp"), start_new_session=True)
        try:
            process.wait(timeout=timeout)
            status_file = work / "status"
            if status_file.exists() and status_file.read_text().split():
                result = status_file.read_text().split()[0]
            else:
                result = "NO_STATUS"
        except subprocess.TimeoutExpired:
            end_session(process.pid)
            process.wait()
            result = "TIMEOUT"
    return name, result, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=DEFAULT_TIMEOUT)
    parser.add_argument("--filter", default="*", help="globs separated by commas")
    parser.add_argument("--first", default="", help="proofs to start first, globs separated by commas")
    args = parser.parse_args()

    build = (ROOT / args.build / "formal").resolve()
    build.mkdir(parents=True, exist_ok=True)
    patterns = args.filter.split(",")
    proofs = [p for p in sorted((ROOT / "dv" / "formal").glob("*/*.sby"))
              if any(fnmatch.fnmatch(p.stem, pattern) for pattern in patterns)]
    if not proofs:
        print("no proofs found")
        return 1
    if shutil.which("sby") is None:
        print("sby is not on PATH")
        return 1

    known = read_known()
    details = {}
    failed = []
    for path in proofs:
        details[path.stem] = describe(path)
        if details[path.stem] is None:
            print(f"{path.relative_to(ROOT)}: no mode or engine")
            failed.append(path.stem)

    # Named proofs start first, in the order given, so the longest end first
    first = [pattern for pattern in args.first.split(",") if pattern]
    rank = {p.stem: next((i for i, pattern in enumerate(first) if fnmatch.fnmatch(p.stem, pattern)),
                         len(first)) for p in proofs}
    runnable = sorted((p for p in proofs if details[p.stem] is not None), key=lambda p: rank[p.stem])
    print(f"{'proof':24} {'engine':16} {'mode':6} {'depth':10} {'result':8} {'seconds':>8}")
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        futures = [pool.submit(run_proof, p, build, args.timeout) for p in runnable]
        for future in concurrent.futures.as_completed(futures):
            name, result, seconds = future.result()
            engine, mode, depth = details[name]
            word = result
            if result != "PASS":
                if result == "FAIL" and name in known:
                    word = "FAIL (known issue)"
                else:
                    failed.append(name)
            print(f"{name:24} {engine:16} {mode:6} {depth:10} {word:8} {seconds:8.0f}", flush=True)

    for name in sorted(failed):
        print(f"failed: {name} ({build / (name + '.log')})")
    summary = f"{len(proofs) - len(failed)} of {len(proofs)} proofs without an unexpected result"
    print(summary)
    (build / "summary.txt").write_text(summary + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

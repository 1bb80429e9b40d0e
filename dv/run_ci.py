#!/usr/bin/env python3
# ============================================================================
# run_ci.py : run the CI steps side by side and time each one
# ============================================================================
"""Run the make targets of continuous integration and report each one.

The first step runs alone, then the others run at once, each with its own
log in build/ci/. A step is given as name, name:jobs or name:jobs:nice.
With --slots the runners of all steps share that many places for their
simulations and builds.
"""

import argparse
import os
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


class Step:
    def __init__(self, text):
        fields = text.split(":")
        self.name = fields[0]
        self.jobs = int(fields[1]) if len(fields) > 1 and fields[1] else None
        self.nice = int(fields[2]) if len(fields) > 2 and fields[2] else 0
        self.code = None
        self.wall = 0.0
        self.cpu = 0.0


def lower_priority(nice):
    """Lower the priority of the step and of its session's scheduling group.

    Where Linux runs autogroups, every session is a group of its own and a
    nice value counts only inside its group, so the group takes it too.
    """
    os.nice(nice)
    try:
        Path("/proc/self/autogroup").write_text(f"{nice}\n")
    except OSError:
        pass


def start(step, make, log_dir):
    command = [make, "--no-print-directory", "-k", step.name]
    if step.jobs:
        command.append(f"JOBS={step.jobs}")
    log = open(log_dir / f"{step.name}.log", "w")
    process = subprocess.Popen(
        command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
        stdin=subprocess.DEVNULL, start_new_session=True,
        preexec_fn=lambda: lower_priority(step.nice))
    log.close()
    step.started = time.monotonic()
    return process


def finish(step, status, usage, log_dir):
    step.wall = time.monotonic() - step.started
    step.cpu = usage.ru_utime + usage.ru_stime
    step.code = os.waitstatus_to_exitcode(status)
    word = "passed" if step.code == 0 else "failed"
    print(f"=== make {step.name}", flush=True)
    sys.stdout.write((log_dir / f"{step.name}.log").read_text(errors="replace"))
    print(f"=== make {step.name} {word} ({step.wall:.0f} s wall, {step.cpu:.0f} s CPU)",
          flush=True)


def run(steps, make, log_dir):
    """Start every step, reap them as they end; return when all have."""
    running = {}
    for step in steps:
        process = start(step, make, log_dir)
        running[process.pid] = (step, process)
    try:
        while running:
            pid, status, usage = os.wait4(-1, 0)
            if pid in running:
                step, process = running.pop(pid)
                process.returncode = os.waitstatus_to_exitcode(status)
                finish(step, status, usage, log_dir)
    except KeyboardInterrupt:
        # The steps are sessions of their own and miss the terminal's signal
        for pid in running:
            os.killpg(pid, signal.SIGTERM)
        raise


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default="build")
    parser.add_argument("--make", default=os.environ.get("MAKE", "make"))
    parser.add_argument("--slots", type=int, default=0,
                        help="simulations and builds at once over all steps, 0 for no limit")
    parser.add_argument("steps", nargs="+", help="first step, then the steps run together")
    args = parser.parse_args()

    build = (ROOT / args.build).resolve()
    log_dir = build / "ci"
    log_dir.mkdir(parents=True, exist_ok=True)
    if args.slots:
        slots = log_dir / "slots"
        slots.mkdir(exist_ok=True)
        os.environ["CI_SLOT_DIR"] = str(slots)
        os.environ["CI_SLOT_COUNT"] = str(args.slots)
    summary = build / "test" / "summary.txt"
    summary.unlink(missing_ok=True)
    steps = [Step(text) for text in args.steps]
    began = time.monotonic()

    run(steps[:1], args.make, log_dir)
    run(steps[1:], args.make, log_dir)
    total = time.monotonic() - began

    # Step times
    lines = [f"{'step':12} {'result':8} {'wall s':>8} {'CPU s':>8}"]
    for step in steps:
        word = "passed" if step.code == 0 else "failed"
        lines.append(f"{step.name:12} {word:8} {step.wall:8.0f} {step.cpu:8.0f}")
    lines.append(f"{'ci':12} {'':8} {total:8.0f} {sum(s.cpu for s in steps):8.0f}")
    (log_dir / "times.txt").write_text("\n".join(lines) + "\n")
    print("=== step times")
    print("\n".join(lines))

    passed = sum(1 for step in steps if step.code == 0)
    failed = len(steps) - passed
    print("=== test summary")
    if summary.exists():
        print(summary.read_text().strip())
    else:
        print(f"no test summary ({summary.relative_to(ROOT)})")
        failed += 1
    print(f"ci: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

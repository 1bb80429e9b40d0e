#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy of the tree and run its test
# ============================================================================
"""Run every row of mutants.tsv against the test that must catch it.

Each mutant is applied to a copy of rtl/ and dv/ in build/mutants/<id>/.
A mutant is killed when its test fails by its own check or watchdog. A
build error, a wall-clock time-out or a line that is gone is no kill and
fails the run, as does a survivor that waived.txt does not list. A survivor
listed in equivalent.txt passes only if the equivalence checker proves its
module equal to the clean one again in this run.
"""

import argparse
import concurrent.futures
import fnmatch
import os
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402
from draw import read_table  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent.parent
WAIVED = ROOT / "dv" / "mutants" / "waived.txt"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.txt"
MAX_WAIVED = 2
PROOF_SECONDS = 1200
COPIED = ("rtl", "dv")

VERDICT = {"fail": "killed", "pass": "survived", "build": "not built",
           "timeout": "timeout"}


def read_reasons(path):
    reasons = {}
    if path.exists():
        for raw in path.read_text().splitlines():
            if raw.strip() and not raw.lstrip().startswith("#"):
                mutant, _, reason = raw.partition("\t")
                if not reason.strip():
                    sys.exit(f"{path}: {mutant} has no reason")
                reasons[mutant.strip()] = reason.strip()
    return reasons


def design_files(root, listing):
    """Files of a .f list and the lists it includes, in order."""
    files = []
    for raw in (root / listing).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if line.startswith("-f "):
            files += design_files(root, line[3:].strip())
        elif line:
            files.append(str(root / line))
    return files


def prove_equivalent(row, copy, jobs):
    """Prove the mutated module equal to the clean one; return (ok, detail)."""
    module = Path(row["file"]).stem
    work = copy / "equivalence"
    work.mkdir(exist_ok=True)
    sides = []
    for name, root in (("gold", ROOT), ("gate", copy)):
        files = design_files(root, "rtl/hsm_macros.f") + design_files(root, "rtl/hsm.f")
        sides.append(f"[{name}]\nread_slang --ignore-initial {' '.join(files)} --top {module}\n"
                     f"prep -top {module}\n")
    # One partition a module keeps the proof to one solver call per module
    config = "\n".join(sides) + "\n[collect *]\ngroup *\n\n[strategy sat]\nuse sat\ndepth 3\n"
    (work / "equiv.eqy").write_text(config)
    try:
        result = subprocess.run(["eqy", "-f", "equiv.eqy", "-j", str(jobs), "-d", "proof"],
                                cwd=work, capture_output=True, text=True, timeout=PROOF_SECONDS,
                                start_new_session=True, preexec_fn=run_tests.keep_priority)
    except subprocess.TimeoutExpired:
        return False, "equivalence proof timed out"
    except FileNotFoundError:
        return False, "equivalence checker not found"
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return True, "proved equivalent"
    return False, f"equivalence not proved (build/mutants/{row['id']}/equivalence/eqy.log)"


def read_waivers():
    waivers = {}
    if WAIVED.exists():
        for raw in WAIVED.read_text().splitlines():
            if raw.strip() and not raw.lstrip().startswith("#"):
                mutant, _, reason = raw.partition("\t")
                if not reason.strip():
                    sys.exit(f"{WAIVED}: {mutant} has no reason")
                waivers[mutant.strip()] = reason.strip()
    if len(waivers) > MAX_WAIVED:
        sys.exit(f"{WAIVED}: {len(waivers)} waivers, at most {MAX_WAIVED} allowed")
    return waivers


def make_copy(row):
    copy = ROOT / "build" / "mutants" / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for entry in ROOT.iterdir():
        if entry.name in COPIED:
            shutil.copytree(entry, copy / entry.name, symlinks=True)
        elif entry.name not in ("build", ".git"):
            (copy / entry.name).symlink_to(entry.resolve())
    return copy


def apply(row, copy):
    """Apply the fault; return a note, or None if its line is gone."""
    path = copy / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().split("\n")
    index = row["line"] - 1
    note = ""
    if index >= len(lines) or lines[index] != row["old"]:
        matches = [i for i, text in enumerate(lines) if text == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
        note = f"line moved to {index + 1}"
    lines[index] = row["new"]
    path.write_text("\n".join(lines))
    return note


def run_mutant(row, tests, settings):
    test = tests.get(row["test"])
    if test is None:
        return "no test", f"test {row['test']} is not registered"
    copy = make_copy(row)
    note = apply(row, copy)
    if note is None:
        return "line gone", f"{row['file']}:{row['line']}"
    status, detail, _seconds, _failures = run_tests.run_test(test, copy, copy / "build", settings, build_check=True)
    if status == "pass" and row["id"] in read_reasons(EQUIVALENT):
        proved, detail = prove_equivalent(row, copy, 4)
        if proved:
            return "equivalent", " ".join(x for x in (note, detail) if x)
    return VERDICT[status], " ".join(x for x in (note, detail) if x)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--filter", help="globs on mutant ids or units, separated by commas")
    args = parser.parse_args()

    rows = read_table()
    if args.filter:
        globs = [g for g in args.filter.split(",") if g]
        rows = [r for r in rows if any(fnmatch.fnmatchcase(r["id"], g)
                                       or fnmatch.fnmatchcase(r["unit"], g) for g in globs)]
    if not rows:
        print("mutants: no rows to run")
        return 1
    waivers = read_waivers()
    settings = run_tests.simulator_settings()
    tests, errors = run_tests.parse_lists(ROOT)
    for error in errors:
        print(f"ERROR {error}")

    # A mutant only counts as killed if its test passes on the clean tree.
    # The clean runs have a folder of their own, because make test may run
    # the same tests at the same time.
    baseline = {}
    seconds = {}
    names = sorted({r["test"] for r in rows if r["test"] in tests})
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        for name, result in zip(names, pool.map(
                lambda n: run_tests.run_test(tests[n], ROOT, ROOT / "build" / "mutants" / "clean",
                                             settings), names)):
            baseline[name] = result[0]
            seconds[name] = result[2]
            if result[0] != "pass":
                print(f"baseline {name}: {result[0]} {result[1]}")

    # Mutants that need an equivalence proof start first, because the proof
    # takes longer than any test, then those of the slowest tests
    results = {}
    proofs = read_reasons(EQUIVALENT)
    runnable = sorted((r for r in rows if baseline.get(r["test"]) == "pass"),
                      key=lambda r: (r["id"] not in proofs, -seconds[r["test"]]))
    for row in rows:
        if row["test"] in baseline and row not in runnable:
            results[row["id"]] = ("untested", f"{row['test']} fails unmutated")
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        futures = {pool.submit(run_mutant, r, tests, settings): r for r in runnable}
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]["id"]] = future.result()
    for row in rows:
        results.setdefault(row["id"], ("no test", f"test {row['test']} is not registered"))

    counts = {}
    bad = 0
    for row in rows:
        verdict, detail = results[row["id"]]
        if verdict == "survived" and row["id"] in waivers:
            verdict, detail = "waived", waivers[row["id"]]
        counts[verdict] = counts.get(verdict, 0) + 1
        if verdict not in ("killed", "waived", "equivalent"):
            bad += 1
        where = f"{row['file']}:{row['line']}"
        print(f"{row['id']:6} {verdict:10} {row['unit']:10} {where:40} {detail}")
        if verdict in ("survived", "waived", "equivalent"):
            print(f"       - {row['old'].strip()}\n       + {row['new'].strip()}")
    order = ["killed", "equivalent", "waived", "survived", "not built", "timeout",
             "line gone", "untested", "no test"]
    summary = ", ".join(f"{counts.get(k, 0)} {k}" for k in order if counts.get(k) or k == "killed")
    print(f"mutants: {len(rows)} run, {summary}")
    if bad:
        print("A row that does not build or whose line is gone leaves the table; "
              "a survivor needs a new test, a proof of equivalence or a waiver.")
    return 1 if bad or errors else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import fnmatch
import os
import shutil
import sys
import threading
import time
from collections import defaultdict
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

# Coverage is counted by Verilator only, whatever simulator runs make test.
os.environ["SIM"] = "verilator"
import run_tests as rt  # noqa: E402

TARGET = 90.0
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
COVER_MODULE = "dv/tb/dvr_cov.sv"
ROOT = rt.BUILD.resolve() / "coverage"
rt.BUILD = ROOT
TREE = ROOT.resolve() / "tree"

# A top-level build spends most of its time compiling one C++ file, the main
# initial block of the testbench, so more than four C++ jobs gain nothing.
# One compiler of a build took up to 3.2 GB and a run under 100 MB.
BUILD_JOBS = 4
BUILDS_AT_ONCE = 2
RUNS_AT_ONCE = 4

# The time limit of make test stops a random_spec run that a loaded machine slows three-fold.
RUN_TIMEOUT = int(os.environ.get("RUN_TIMEOUT", "1800"))


# SNAPSHOT
# Every build and run works in one copy of rtl/ and dv/ taken at the start, because a full
# run outlasts commits to the shared tree, and a checker or a testbench can change with the
# RTL it probes.

def take_snapshot():
    shutil.rmtree(TREE, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(folder, TREE / folder, ignore=shutil.ignore_patterns("__pycache__"))


# RUN LIST AND EXCLUSIONS

def read_run_list(path):
    """Returns the patterns taken, those left out with their reasons, and a list of errors."""
    taken, left_out, errors = [], {}, []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#")[0].split(None, 1)
        if not words:
            continue
        if words[0].startswith("!"):
            if len(words) < 2:
                errors.append(f"{path}:{number}: a run left out needs a reason")
                continue
            left_out[words[0][1:]] = words[1].strip()
        elif len(words) > 1:
            errors.append(f"{path}:{number}: one run id pattern per line")
        else:
            taken.append(words[0])
    if not taken:
        errors.append(f"{path}: no run listed")
    return taken, left_out, errors


def matches(run_id, patterns):
    return any(fnmatch.fnmatchcase(run_id, p) for p in patterns)


def read_exclusions(path):
    """Returns [(file, first, last, reason)], {bin: reason} and a list of errors."""
    exclusions, bins, errors = [], {}, []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        words = line.split(None, 2)
        if len(words) < 3:
            errors.append(f"{path}:{number}: a range or bin and a reason are required")
            continue
        if words[0] == "bin":
            bins[words[1]] = words[2].strip()
            continue
        name, span, reason = words
        first, _, last = span.partition("-")
        if not first.isdigit() or not (last or first).isdigit():
            errors.append(f"{path}:{number}: bad line range {span}")
            continue
        first, last = int(first), int(last or first)
        if not Path(name).is_file():
            errors.append(f"{path}:{number}: no file {name}")
            continue
        if first < 1 or last < first or last > len(Path(name).read_text().splitlines()):
            errors.append(f"{path}:{number}: line range {span} is outside {name}")
            continue
        exclusions.append((name, first, last, reason.strip()))
    return exclusions, bins, errors


def excluded(exclusions, name, line):
    return any(name == e[0] and e[1] <= line <= e[2] for e in exclusions)


# COVERAGE DATA

def read_points(path):
    """Yields (keys, count) for every point of a coverage data file."""
    with open(path, errors="replace") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            body, _, count = line.rstrip("\n").rpartition("' ")
            keys = {}
            for field in body[3:].split("\x01"):
                key, _, value = field.partition("\x02")
                if key:
                    keys[key] = value
            yield keys, int(count)


def kind_of(keys):
    page = keys.get("page", "")
    if page.startswith("v_user"):
        return "cover"
    if page.startswith("v_covergroup"):
        return "bin"
    kind = keys.get("t", "")
    return kind if kind in ("line", "branch") else None


def summarize(merged, exclusions):
    """Folds instances and builds into one point per source position and kind."""
    points = defaultdict(int)
    covers = defaultdict(int)
    bins = defaultdict(int)
    for keys, count in read_points(merged):
        kind = kind_of(keys)
        name = os.path.normpath(keys.get("f", ""))
        line = int(keys.get("l", "0") or 0)
        if kind == "cover":
            if name.startswith("dv/checkers/"):
                label = keys.get("o", "") or f"line {line}"
                covers[(name, line, label)] += count
            continue
        if kind == "bin":
            if name == COVER_MODULE:
                bins[keys.get("h", f"line {line}")] += count
            continue
        if kind is None or not name.startswith("rtl/") or excluded(exclusions, name, line):
            continue
        points[(kind, name, line, keys.get("n", ""), keys.get("o", ""))] += count
    files = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for (kind, name, *_), count in points.items():
        files[name][kind][1] += 1
        files[name][kind][0] += count > 0
    return files, covers, bins


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(files, covers, bins, exclusions, waived, out):
    lines = []
    lines.append(f"{'file':<24} {'lines':>15} {'branches':>15}")
    totals = {"line": [0, 0], "branch": [0, 0]}
    # Files of instances and continuous assignments only hold no point.
    for name in sorted(set(files) | {str(p) for p in Path("rtl").glob("*.v")}):
        cells = []
        for kind in ("line", "branch"):
            hit, total = files[name][kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{hit:>4}/{total:<4} {percent(hit, total):5.1f}%" if total else "-")
        lines.append(f"{name:<24} {cells[0]:>15} {cells[1]:>15}")
    cells = [f"{h:>4}/{t:<4} {percent(h, t):5.1f}%" for h, t in totals.values()]
    lines.append(f"{'total':<24} {cells[0]:>15} {cells[1]:>15}")
    lines.append(f"target {TARGET:.0f}% of the lines and of the branches")

    lines.append("")
    lines.append("least covered (lines and branches together)")

    def combined(name):
        hit = files[name]["line"][0] + files[name]["branch"][0]
        total = files[name]["line"][1] + files[name]["branch"][1]
        return percent(hit, total)
    counted = [name for name in files if files[name]["line"][1] + files[name]["branch"][1]]
    for name in sorted(counted, key=combined)[:10]:
        lines.append(f"  {name:<24} {combined(name):5.1f}%")

    lines.append("")
    lines.append("cover points")
    for (name, line, label), count in sorted(covers.items()):
        lines.append(f"  {'HIT ' if count else 'MISS'} {label} ({name}:{line}) {count}")

    lines.append("")
    hit = sum(1 for count in bins.values() if count)
    lines.append(f"bins of {COVER_MODULE}: {hit} of {len(bins)} hit")
    for label, count in sorted(bins.items()):
        state = "HIT " if count else ("WAIVED" if label in waived else "MISS")
        lines.append(f"  {state} {label} {count}")

    lines.append("")
    lines.append(f"exclusions: {len(exclusions) + len(waived)}")
    for name, first, last, reason in exclusions:
        lines.append(f"  {name} {first}-{last} {reason}")
    for label, reason in sorted(waived.items()):
        lines.append(f"  bin {label} {reason}")
    text = "\n".join(lines) + "\n"
    out.write_text(text)
    print(text, end="")
    return totals


# BUILD AND RUN

def data_file(run_id):
    return ROOT / "data" / (run_id.replace("/", "_") + ".dat")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("patterns", nargs="*", help="run ids to take, the run list by default")
    parser.add_argument("--builds", type=int, default=BUILDS_AT_ONCE, help="builds at once")
    parser.add_argument("--runs", type=int, default=RUNS_AT_ONCE, help="runs at once")
    parser.add_argument("--report-only", action="store_true",
                        help="merge the data files of an earlier run without building")
    parser.add_argument("--keep", action="store_true", help="keep the builds")
    args = parser.parse_args()
    start = time.time()
    failures = []
    if not args.report_only:
        take_snapshot()
    elif not TREE.is_dir():
        print(f"FAIL coverage (no snapshot {TREE} of an earlier run)")
        return 1
    os.chdir(TREE)

    # The lists of the working tree are taken, so that a new exclusion can be judged on the
    # data of an earlier run. Line ranges are checked against the snapshot.
    exclusions, waived, errors = read_exclusions(HERE / "exclusions.txt")
    failures += errors
    taken, left_out, errors = read_run_list(HERE / "runs.txt")
    failures += errors
    known = rt.read_known_issues()
    jobs, compiles = rt.collect()
    failures += [f"run list entry {p} names no run of the test lists"
                 for p in taken + list(left_out) if not any(matches(j.run_id, [p]) for j in jobs)]
    jobs = [j for j in jobs if matches(j.run_id, taken) and not matches(j.run_id, left_out)]
    if args.patterns:
        jobs = [j for j in jobs if matches(j.run_id, args.patterns)]
    compiles = {k: v for k, v in compiles.items() if k in {j.compile_key for j in jobs}}
    if not jobs:
        failures.append("no run selected")

    # BUILDS
    # The slowest builds go first, then those with the longest runs.
    weight = {"wide": 0, "large": 1, "small": 2, "narrow": 3}

    def order(key):
        slow = key.startswith("tb/") or key.startswith("unit/chain/")
        return (not slow, weight.get(key.split("/")[-1], 4), key)

    left = defaultdict(int)
    for job in jobs:
        left[job.compile_key] += 1
    lock = threading.Lock()
    retried = set()

    def build(key):
        file_lists, extra, mdir, log = compiles[key]
        if mdir.exists():
            shutil.rmtree(mdir)
        mdir.mkdir(parents=True)
        if log.exists():
            log.unlink()
        began = time.time()
        command = rt.verilator_command(file_lists, extra + COVERAGE_FLAGS, mdir, BUILD_JOBS)
        code, _ = rt.execute(command, log, rt.COMPILE_TIMEOUT)
        return "build", key, code, log, time.time() - began

    def run(job):
        data = data_file(job.run_id)
        data.parent.mkdir(parents=True, exist_ok=True)
        if data.exists():
            data.unlink()
        if job.log.exists():
            job.log.unlink()
        began = time.time()
        code, output = rt.execute(job.command + [f"+verilator+coverage+file+{data}"],
                                  job.log, RUN_TIMEOUT)
        job.passed, job.detail = rt.judge(code, output)
        with lock:
            left[job.compile_key] -= 1
            last = left[job.compile_key] == 0
        if last and not args.keep:
            shutil.rmtree(compiles[job.compile_key][2], ignore_errors=True)
        return "run", job, time.time() - began

    # Every listed run is needed: one that fails or writes no data fails the target, a
    # known issue included.
    def record(job, seconds):
        reason = next((r for p, r in known.items() if fnmatch.fnmatchcase(job.run_id, p)), None)
        have_data = data_file(job.run_id).is_file()
        if job.passed and have_data:
            print(f"{'UNEXPECTED-PASS' if reason else 'PASS'} {job.run_id} ({seconds:.0f} s)",
                  flush=True)
        elif job.passed:
            failures.append(f"{job.run_id} wrote no coverage data")
            print(f"FAIL {job.run_id} (no coverage data, log {job.log})", flush=True)
        elif reason and have_data:
            print(f"KNOWN-FAIL {job.run_id} (with coverage data)", flush=True)
        else:
            failures.append(f"{job.run_id} {job.detail or 'failed'}"
                            f"{', a known issue that writes no data' if reason else ''}")
            print(f"FAIL {job.run_id} ({job.detail}, log {job.log})", flush=True)

    if args.report_only:
        for job in jobs:
            if not data_file(job.run_id).is_file():
                failures.append(f"{job.run_id} has no coverage data")
    else:
        for job in jobs:
            if job.error:
                failures.append(f"{job.run_id} {job.error}")
                print(f"FAIL {job.run_id} ({job.error})", flush=True)

        # Builds are held to a few at once for memory, and runs take the other cores.
        builds = sorted(compiles, key=order)
        runs = []
        building = set()
        running = set()
        with ThreadPoolExecutor(max(1, args.builds) + max(1, args.runs)) as pool:
            while True:
                while len(running) < max(1, args.runs) and runs:
                    running.add(pool.submit(run, runs.pop(0)))
                while len(building) < max(1, args.builds) and builds:
                    building.add(pool.submit(build, builds.pop(0)))
                if not running and not building:
                    break
                done, _ = wait(running | building, return_when=FIRST_COMPLETED)
                for future in done:
                    running.discard(future)
                    building.discard(future)
                    result = future.result()
                    if result[0] == "run":
                        record(result[1], result[2])
                        continue
                    _, key, code, log, seconds = result
                    if code == 0:
                        print(f"BUILT {key} ({seconds:.0f} s, at {time.time() - start:.0f} s)",
                              flush=True)
                        runs.extend(j for j in jobs if j.compile_key == key and not j.error)
                        continue

                    # A compiler killed for memory says nothing about the design, so such a
                    # build is tried once more after the others.
                    killed = "Killed signal" in log.read_text(errors="replace")
                    if killed and key not in retried:
                        retried.add(key)
                        print(f"RETRY {key} (compiler killed, log {log})", flush=True)
                        builds.append(key)
                        continue
                    failures.append(f"{key} did not build")
                    print(f"FAIL {key} (build {'time-out' if code in (124, 137) else 'error'}, "
                          f"log {log})", flush=True)

    # MERGE AND REPORT
    inputs = sorted(str(data_file(j.run_id)) for j in jobs if data_file(j.run_id).is_file())
    merged = ROOT / "merged.dat"
    if merged.exists():
        merged.unlink()
    if inputs:
        log = ROOT / "logs" / "merge.log"
        if log.exists():
            log.unlink()
        code, _ = rt.execute(["verilator_coverage", "--write", str(merged)] + inputs, log, 1800)
        if code == 0:
            rt.execute(["verilator_coverage", "--annotate", str(ROOT / "annotated"),
                        "--annotate-min", "1", str(merged)], log, 1800)
        if code != 0 or not merged.is_file():
            failures.append(f"verilator_coverage failed, log {log}")
        else:
            files, covers, bins = summarize(merged, exclusions)
            totals = report(files, covers, bins, exclusions, waived, ROOT / "report.txt")
            for kind, (hit, total) in totals.items():
                if total == 0:
                    failures.append(f"no {kind} points in the RTL")
                elif percent(hit, total) < TARGET:
                    failures.append(f"{kind} coverage {percent(hit, total):.1f}% is under {TARGET:.0f}%")
            if not covers:
                failures.append("no cover points in the checkers")
            failures += [f"cover point {label} never hit" for (_, _, label), c in covers.items() if not c]
            if not bins:
                failures.append(f"no bins of {COVER_MODULE} in the data")
            failures += [f"bin {label} never hit" for label, c in sorted(bins.items())
                         if not c and label not in waived]
            failures += [f"waived bin {label} is not in the data" for label in sorted(waived)
                         if label not in bins]
    else:
        failures.append("no coverage data")

    print(f"{len(jobs)} runs, {len(inputs)} coverage files, {(time.time() - start) / 60:.1f} min")
    if args.patterns:
        print("only the runs named were taken, so the figures are partial")
    for failure in failures:
        print(f"  {failure}")
    print(("FAIL" if failures else "PASS") + " coverage")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

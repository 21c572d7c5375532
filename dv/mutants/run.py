#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

import run_tests as rt  # noqa: E402
from draw import read_table  # noqa: E402

RTL_PATH = re.compile(r"(?:(?<=-I)|(?<![\w./-]))rtl(?=[/+\s]|$)")
MAX_WAIVED = 2
PROOF_TIMEOUT = int(os.environ.get("PROOF_TIMEOUT", "1800"))


def normal(text):
    return " ".join(text.split())


def rewrite_list(source, target, rtl):
    """Copies a file list with every rtl path pointed at the mutant's copy."""
    target.write_text(RTL_PATH.sub(str(rtl), Path(source).read_text()))


def test_setup(test, root, rtl):
    """Returns the file lists, -G arguments and run arguments of a test run id against rtl."""
    configs = rt.read_configs()
    words = test.split("/")
    if words[0] == "unit" and len(words) == 3:
        unit, config = words[1:]
        files = root / "files.f"
        rewrite_list(Path("dv/unit") / unit / "files.f", files, rtl)
        return [files], configs[config], rt.UNIT_PLUSARGS
    if words[0] == "tb" and len(words) == 4:
        test_name, config, seed = words[1:]
        files = root / "tb_files.f"
        rewrite_list("dv/tb/files.f", files, rtl)
        build_list = rtl / Path(rt.build_list(config)).relative_to("rtl")
        return [build_list, files], [], rt.tb_plusargs(test_name, seed)
    raise ValueError(f"unknown test run id {test}")


def locate(lines, number, old):
    """Index of the line holding old: the recorded one, else the only identical line in the file."""
    if 0 < number <= len(lines) and normal(lines[number - 1]) == normal(old):
        return number - 1
    hits = [i for i, text in enumerate(lines) if normal(text) == normal(old)]
    # With two copies of the text the runner cannot tell which one was drawn.
    return hits[0] if len(hits) == 1 else None


def build_and_run(root, rtl_source, test, build_jobs, mutate=None):
    """Copies rtl, applies mutate to the copy, compiles the test and runs it; returns (state, detail)."""
    if root.exists():
        shutil.rmtree(root)
    rtl = root / "rtl"
    shutil.copytree(rtl_source, rtl)
    log = root / "run.log"
    if mutate:
        state = mutate(rtl)
        if state:
            return state
    for file_list in rtl.glob("*.f"):
        rewrite_list(file_list, file_list, rtl)
    try:
        file_lists, extra, plusargs = test_setup(test, root, rtl)
    except (OSError, KeyError, ValueError) as error:
        return "NOT-BUILT", f"test setup: {error}"
    if rt.SIM_SCRIPT:
        # One call compiles and runs, so a build error shows as a failed run
        words = test.split("/")
        dut = "dvr_top" if words[0] == "tb" else f"dvr_{words[1]}"
        seed = words[3] if words[0] == "tb" else 1
        own = [arg for arg in plusargs if not arg.startswith("+verilator+")]
        code, output = rt.execute(rt.sim_command(file_lists, extra, dut, seed, own), log,
                                  rt.COMPILE_TIMEOUT + rt.RUN_TIMEOUT)
        if code == 2 or "error:" in output and "PASS" not in output:
            return "NOT-BUILT", f"build error, log {log}"
    else:
        code, _ = rt.execute(rt.verilator_command(file_lists, extra, root / "obj", build_jobs),
                             log, rt.COMPILE_TIMEOUT)
        if code != 0:
            return "NOT-BUILT", f"compile {'time-out' if code in (124, 137) else 'error'}, log {log}"
        code, output = rt.execute([str(root / "obj" / "Vtb")] + plusargs, log, rt.RUN_TIMEOUT)
    passed, detail = rt.judge(code, output)
    # Each build takes about 150 MB, so only the mutated copy and the log are kept.
    shutil.rmtree(root / "obj", ignore_errors=True)
    # A wall-clock time-out is no kill; only the testbench's own cycle watchdog is.
    if code in (124, 137):
        return "TIME-OUT", f"wall-clock time-out, log {log}"
    return ("PASS", "") if passed else ("FAIL", f"{detail}, log {log}")


def prove(row, root, proofs):
    """Proves the mutated copy in root equivalent to rtl with eqy; returns (state, detail).

    The proof of a row is the eqy config <id>.eqy in proofs (dv/mutants/proofs). Its first
    line names the builds of dv/configs.txt to prove at, "# builds: small large", and eqy
    runs once per build in root/eqy/<build>. These placeholders are replaced before each run:
      {gold}       absolute path of the unmutated rtl folder
      {gate}       absolute path of the mutated copy
      {params}     the build as chparam arguments, -set VLEN 256 -set LANES 2 ...
      {overrides}  the build as read_slang arguments, -GVLEN=256 -GLANES=2 ...
    A build counts only when eqy exits 0 and every partition's final status is PASS.
    """
    template = proofs / f"{row['id']}.eqy"
    if not template.is_file():
        return "UNPROVED", f"missing {template}"
    text = template.read_text()
    first = text.split("\n", 1)[0]
    builds = first.split(":", 1)[1].split() if first.startswith("# builds:") else []
    if not builds:
        return "UNPROVED", f"{template} names no builds on its first line"
    if "{gold}" not in text or "{gate}" not in text:
        return "UNPROVED", f"{template} does not read both {{gold}} and {{gate}}"

    configs = rt.read_configs()
    missing = [build for build in builds if build not in configs]
    if missing:
        return "UNPROVED", f"build {missing[0]} is not in dv/configs.txt"

    def run(build):
        pairs = [arg[2:].split("=", 1) for arg in configs[build]]
        config = (text.replace("{gold}", str(Path("rtl").resolve()))
                  .replace("{gate}", str((root / "rtl").resolve()))
                  .replace("{params}", " ".join(f"-set {name} {value}" for name, value in pairs))
                  .replace("{overrides}", " ".join(configs[build])))
        work = root / "eqy" / build
        work.parent.mkdir(parents=True, exist_ok=True)
        (root / "eqy" / f"{build}.eqy").write_text(config)
        log = root / "eqy" / f"{build}.log"
        start = time.monotonic()
        # Yosys's abc stalls under a long TMPDIR
        code, _ = rt.execute(["env", "TMPDIR=/tmp", "eqy", "-f", "-d", str(work),
                              str(root / "eqy" / f"{build}.eqy")], log, PROOF_TIMEOUT)
        reason = proof_failure(work, code)
        if reason:
            return f"{build}: {reason}, log {log}"
        return None, f"{build} {time.monotonic() - start:.0f} s"

    # The builds of a proof run side by side, since the large ones take minutes each.
    with ThreadPoolExecutor(len(builds)) as pool:
        results = list(pool.map(run, builds))
    failures = [result for result in results if isinstance(result, str)]
    if failures:
        return "UNPROVED", failures[0]
    return "PROVED", ", ".join(detail for _, detail in results)


def proof_failure(work, code):
    """Why the eqy run in work proved nothing, or None when every partition is proved."""
    if code in (124, 137):
        return "time-out"
    partitions = work / "partition.list"
    targets = work / "summary_targets.list"
    if not partitions.is_file() or not targets.is_file():
        return f"no partition list, eqy exit status {code}"
    count = len(partitions.read_text().splitlines())
    results = {}
    for line in targets.read_text().split():
        status = work / line
        words = status.read_text().split() if status.is_file() else []
        results[status.parent.parent.name] = words[0] if words else "no status"
    unproved = [f"{name} {result}" for name, result in results.items() if result != "PASS"]
    if unproved:
        return f"{len(unproved)} of {count} partitions unproved ({unproved[0]} first)"
    if code != 0:
        return f"eqy exit status {code}"
    if count == 0 or len(results) != count:
        return f"{len(results)} results for {count} partitions"
    if not (work / "PASS").is_file():
        return "no PASS status"
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--proofs", type=Path, default=HERE / "proofs")
    args = parser.parse_args()
    if not args.table.is_file():
        print(f"FAIL missing {args.table}")
        print("0 passed, 1 failed")
        return 1
    rows = read_table(args.table)
    base = rt.BUILD / "mutants"
    tests = sorted({row["test"] for row in rows})
    build_jobs = max(1, rt.JOBS // max(1, len(rows) + len(tests)))

    def baseline(test):
        return test, build_and_run(base / "base" / test.replace("/", "_"), "rtl", test, build_jobs)

    def mutant(row):
        def apply(rtl):
            path = rtl / Path(row["file"]).relative_to("rtl")
            if not path.is_file():
                return "LINE-GONE", f"{row['file']} is gone"
            lines = path.read_text().split("\n")
            index = locate(lines, int(row["line"]), row["old"])
            if index is None:
                return "LINE-GONE", f"{row['file']}:{row['line']} no longer holds the old text, and no single other line does"
            indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
            lines[index] = indent + row["new"]
            path.write_text("\n".join(lines))
            row["at"] = index + 1
            return None

        result = build_and_run(base / row["id"], "rtl", row["test"], build_jobs, apply)
        if result[0] == "PASS" and row["status"].startswith("proved:"):
            result = prove(row, base / row["id"], args.proofs)
        return row, result

    with ThreadPoolExecutor(rt.JOBS) as pool:
        base_results = pool.map(baseline, tests)
        row_results = list(pool.map(mutant, rows))
        base_results = dict(base_results)

    killed = proved = failed = waived = 0
    for test, (state, detail) in base_results.items():
        if state != "PASS":
            print(f"BASELINE-FAIL {test} ({state.lower()}: {detail})")
    for row, (state, detail) in row_results:
        where = f"{row['id']} {row['file']}:{row.get('at', row['line'])} {row['class']} {row['test']}"
        waiver = row["status"].startswith("waived:") and row["status"][7:].strip()
        proof = row["status"].startswith("proved:") and row["status"][7:].strip()
        if state == "FAIL" and base_results[row["test"]][0] == "PASS":
            killed += 1
            print(f"KILLED {where} ({detail.split(',')[0]})")
        elif state == "FAIL":
            failed += 1
            print(f"NO-BASELINE {where} (the test fails without the mutant)")
        elif state == "PROVED":
            proved += 1
            print(f"PROVED {where} ({proof}; {detail})")
        elif state == "PASS" and waiver:
            waived += 1
            print(f"WAIVED {where} ({waiver})")
        elif state == "PASS":
            failed += 1
            print(f"SURVIVED {where}: {row['old']} -> {row['new']}")
        else:
            failed += 1
            print(f"{state} {where} ({detail})")

    waivers = sum(1 for row in rows if row["status"].startswith("waived:"))
    if waivers > MAX_WAIVED:
        failed += 1
        print(f"FAIL {waivers} waived rows, at most {MAX_WAIVED} are allowed")
    print(f"{len(rows)} rows: {killed} killed, {proved} proved equivalent, {waived} waived")
    print(f"{killed + proved} passed, {failed} failed")
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv/mutants/table.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
EQUIVALENT = ROOT / "dv/mutants/equivalent.tsv"
WORK = ROOT / "build/mutants"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "category", "target"]
MAX_WAIVERS = 2

# Messages of a failed build, as opposed to a failed run of the testbench
BUILD_ERROR = re.compile(r"%Error: Exiting due to|^\S+:\d+:\d+: (fatal )?error:|No rule to make target|"
                         r"error\(s\) during elaboration", re.M)


def read_rows():
    rows = []
    for text in TABLE.read_text().splitlines():
        if not text or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants_run: cannot parse table row: {text}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_list(path):
    lines = [text.strip() for text in path.read_text().splitlines()]
    return [text for text in lines if text and not text.startswith("#")]


def read_waivers():
    if not WAIVERS.exists():
        return {}
    waivers = {}
    for text in read_list(WAIVERS):
        fields = text.split("\t")
        if len(fields) != 2 or not fields[1].strip():
            sys.exit(f"mutants_run: a waiver needs an id, a tab and a reason: {text}")
        waivers[fields[0]] = fields[1]
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"mutants_run: {len(waivers)} survivors are waived, at most {MAX_WAIVERS} may be")
    return waivers


# Rows whose mutant is claimed equal to the original: id, module, and the other files it needs
def read_equivalent():
    if not EQUIVALENT.exists():
        return {}
    claims = {}
    for text in read_list(EQUIVALENT):
        fields = text.split("\t")
        if len(fields) != 3:
            sys.exit(f"mutants_run: an equivalence row needs an id, a module and its files: {text}")
        claims[fields[0]] = (fields[1], fields[2].split())
    return claims


# A survivor counts as equivalent only when eqy proves the mutated file equal to the original
def prove_equivalent(row, module, files, folder, timeout):
    gold = " ".join([str(ROOT / name) for name in files] + [str(ROOT / row["file"])])
    gate = " ".join([str(ROOT / name) for name in files] + [str(folder / row["file"])])
    config = folder / "equivalent.eqy"
    config.write_text(f"""[gold]
read_slang {gold} --top {module}
prep -top {module}

[gate]
read_slang {gate} --top {module}
prep -top {module}

[strategy sby]
use sby
depth 2
engine smtbmc yices
""")
    command = ["eqy", "-f", str(config), "-d", str(folder / "equivalent")]
    try:
        result = subprocess.run(command, stdin=subprocess.DEVNULL, capture_output=True, text=True,
                                timeout=timeout, cwd=folder)
    except subprocess.TimeoutExpired:
        return False, "eqy ran out of time"
    return result.returncode == 0, result.stdout[-2000:]


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(ROOT, destination, symlinks=True,
                    ignore=lambda folder, names: {"build", ".git"} if Path(folder) == ROOT else set())
    # Some targets write into build/ without creating it first
    (destination / "build").mkdir()


def run_target(folder, target, timeout):
    # The inner make must not inherit the jobserver of a make that started this script
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    environment["KNOWN_ISSUES"] = os.devnull
    # The test targets stop at their first failing run, which is all a kill needs
    environment["MUTANT_RUN"] = "1"
    # Every copy compiles into one ccache, the one of the repository's own build
    environment.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    command = ["make", "--no-print-directory", "-C", str(folder), target, "VL_JOBS=1"]
    start = time.monotonic()
    # The output goes to a file and the process is reaped with wait4, so its CPU time is kept
    with tempfile.TemporaryFile(mode="w+") as output_file:
        process = subprocess.Popen(command, env=environment, stdin=subprocess.DEVNULL, stdout=output_file,
                                   stderr=subprocess.STDOUT, text=True, start_new_session=True)
        timed_out = False
        while True:
            pid, wait_status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() - start > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                pid, wait_status, usage = os.wait4(process.pid, 0)
                timed_out = True
                break
            time.sleep(0.5)
        process.returncode = os.waitstatus_to_exitcode(wait_status)
        output_file.seek(0)
        output = output_file.read()
    status = None if timed_out else process.returncode
    return status, output, time.monotonic() - start, usage.ru_utime + usage.ru_stime


def baseline(target, timeout, keep):
    folder = WORK / f"baseline_{target}"
    copy_tree(folder)
    status, output, _, cpu = run_target(folder, target, timeout)
    (WORK / f"baseline_{target}.log").write_text(output)
    if not keep:
        shutil.rmtree(folder)
    return status == 0, cpu


# Edits above a row move its line, so the old text is looked for at the row's line first and then
# outward from it. A text that now occurs twice at the same distance is ambiguous and not applied.
def locate(lines, number, old):
    for distance in range(len(lines) + 1):
        found = [index for index in {number - 1 - distance, number - 1 + distance}
                 if 0 <= index < len(lines) and lines[index].strip() == old]
        if len(found) == 1:
            return found[0]
        if len(found) > 1:
            return None
    return None


def mutant(row, claims, timeout, keep):
    folder = WORK / row["id"]
    copy_tree(folder)
    source = folder / row["file"]
    lines = source.read_text().splitlines(keepends=True) if source.exists() else []
    index = locate(lines, int(row["line"]), row["old"])
    if index is None:
        shutil.rmtree(folder)
        return "not-applied", 0.0, 0.0
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    source.write_text("".join(lines))

    status, output, seconds, cpu = run_target(folder, row["target"], timeout)
    verdict = "killed" if status != 0 else "survived"
    if status is None:
        verdict = "timeout"
    elif BUILD_ERROR.search(output):
        verdict = "build-error"
    elif verdict == "survived" and row["id"] in claims:
        module, files = claims[row["id"]]
        proved, report = prove_equivalent(row, module, files, folder, timeout)
        output += f"\neqy on {module}: {'equivalent' if proved else 'not proved equivalent'}\n{report}"
        if proved:
            verdict = "equivalent"
    (WORK / f"{row['id']}.log").write_text(output)
    if not keep:
        shutil.rmtree(folder)
    return verdict, seconds, cpu


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant of the table to a copy of the "
                                     "repository and run the test that should catch it.")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--units", nargs="*", help="run only the rows of these units")
    parser.add_argument("--units-file", type=Path, help="file listing the units to run, one a line")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one run, in seconds")
    parser.add_argument("--keep", action="store_true", help="keep the copies under build/mutants")
    parser.add_argument("--targets-passed", action="store_true",
                        help="the caller ran every target on this tree and each passed, so no "
                        "unmodified copy is run")
    args = parser.parse_args()

    units = args.units
    if args.units_file:
        units = read_list(args.units_file)
        if not units:
            print(f"mutants: no unit is listed in {args.units_file}, so no mutant was run")
            return 0
    if not TABLE.exists():
        sys.exit(f"mutants_run: {TABLE.relative_to(ROOT)} does not exist")
    rows = read_rows()
    if units is not None:
        missing = [unit for unit in units if not any(row["unit"] == unit for row in rows)]
        if missing:
            sys.exit(f"mutants_run: no row of unit {', '.join(missing)} in the table")
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        sys.exit("mutants_run: the table has no row to run")
    waivers = read_waivers()
    claims = read_equivalent()
    WORK.mkdir(parents=True, exist_ok=True)

    # An unmodified copy must pass each target, or no mutant of it can be judged. make mutants-ci
    # runs the targets in the tree first, without the known-issue list, and only then this script.
    targets = sorted({row["target"] for row in rows})
    if args.targets_passed:
        baselines = {target: (True, 0.0) for target in targets}
    else:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            baselines = dict(zip(targets, pool.map(lambda target: baseline(target, args.timeout, args.keep),
                                                   targets)))
    passing = {target: baselines[target][0] for target in targets}
    broken = [target for target in targets if not passing[target]]
    for target in broken:
        print(f"FAIL: mutants baseline {target} fails without any mutant (build/mutants/baseline_{target}.log)")
    rows = [row for row in rows if passing[row["target"]]]

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: mutant(row, claims, args.timeout, args.keep), rows))

    counts = {}
    with (WORK / "results.tsv").open("w") as results:
        results.write("id\tunit\ttarget\tstatus\tseconds\tcpu_seconds\tlog\n")
        for target in targets:
            source = "make ci" if args.targets_passed else f"build/mutants/baseline_{target}.log"
            results.write(f"baseline\t-\t{target}\t{'passed' if passing[target] else 'failed'}\t-\t"
                          f"{baselines[target][1]:.0f}\t{source}\n")
        for row, (status, seconds, cpu) in zip(rows, outcomes):
            if status == "survived" and row["id"] in waivers:
                status = "waived"
            counts[status] = counts.get(status, 0) + 1
            log = f"build/mutants/{row['id']}.log" if status != "not-applied" else "-"
            results.write(f"{row['id']}\t{row['unit']}\t{row['target']}\t{status}\t{seconds:.0f}\t{cpu:.0f}\t{log}\n")
            label = f"mutant {row['id']} {row['file']}:{row['line']}"
            if status == "killed":
                print(f"PASS: {label} killed by {row['target']}")
            elif status == "equivalent":
                print(f"PASS: {label} survives {row['target']} and eqy proves it equal to the original")
            elif status == "waived":
                print(f"WAIVED: {label} survives {row['target']} ({waivers[row['id']]})")
            elif status == "not-applied":
                print(f"FAIL: {label} not applied, its old text is not found once nearest its line: {row['old']}")
            else:
                print(f"FAIL: {label} {status} ({row['target']}, {log})")

    order = ["killed", "equivalent", "survived", "waived", "not-applied", "build-error", "timeout"]
    print("mutants: " + ", ".join(f"{counts.get(status, 0)} {status}" for status in order)
          + f", {len(broken)} failing baseline")
    failed = broken or any(counts.get(status) for status in order
                           if status not in ("killed", "equivalent", "waived"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

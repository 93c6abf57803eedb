#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path


def read_time(path):
    lines = [text for text in path.read_text().splitlines() if text.strip()]
    if not lines:
        return None
    fields = lines[-1].split()
    if len(fields) != 3:
        return None
    try:
        wall, user, system = (float(field) for field in fields)
    except ValueError:
        return None
    return wall, user + system


def main():
    parser = argparse.ArgumentParser(description="Sum the CPU seconds of the runs whose times "
                                     "scripts/run_test.sh kept beside their logs.")
    parser.add_argument("folder", type=Path, nargs="?", default=Path("build/logs"))
    parser.add_argument("--top", type=int, default=15, help="how many of the longest runs to list")
    args = parser.parse_args()

    runs = {}
    unreadable = []
    for path in sorted(args.folder.glob("*.time")):
        result = read_time(path)
        if result is None:
            unreadable.append(path.name)
        else:
            runs[path.stem] = result
    if not runs:
        print(f"ci_times: no run time in {args.folder}")
        return 1

    total = sum(cpu for _, cpu in runs.values())
    print(f"ci_times: {len(runs)} runs, {total:.0f} CPU seconds in the runs (model builds not counted)")
    for name, (wall, cpu) in sorted(runs.items(), key=lambda item: -item[1][1])[:args.top]:
        print(f"  {cpu:8.0f} s CPU  {wall:8.0f} s wall  {name}")
    results = args.folder.parent / "mutants" / "results.tsv"
    if results.exists():
        rows = [text.split("\t") for text in results.read_text().splitlines()[1:] if text.strip()]
        seconds = [float(row[5]) for row in rows if len(row) == 7 and row[0] != "baseline"]
        print(f"ci_times: {len(seconds)} mutant runs, {sum(seconds):.0f} CPU seconds with their builds")
    for name in unreadable:
        print(f"ci_times: {name} has no time line")
    return 1 if unreadable else 0


if __name__ == "__main__":
    sys.exit(main())

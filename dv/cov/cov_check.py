#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict

RTL_PREFIX = "rtl/"
SKIP_PREFIXES = ("rtl/chk/",)


class CoverageError(Exception):
    pass


# DATA FILE
def parse_key(text):
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            raise CoverageError(f"coverage key without a value: {item!r}")
        name, value = item.split("\x02", 1)
        fields[name] = value
    return fields


def read_data(path):
    points = []
    line_pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="strict") as stream:
        header = stream.readline().rstrip("\n")
        if not header.startswith("# SystemC::Coverage"):
            raise CoverageError(f"{path} does not start with a coverage header")
        for number, raw in enumerate(stream, start=2):
            raw = raw.rstrip("\n")
            if not raw or raw.startswith("#"):
                continue
            match = line_pattern.match(raw)
            if not match:
                raise CoverageError(f"{path}:{number}: line not understood")
            fields = parse_key(match.group(1))
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def line_set(spec):
    lines = set()
    for part in spec.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def is_rtl(path):
    return path.startswith(RTL_PREFIX) and not path.startswith(SKIP_PREFIXES)


# CODE POINTS
# Case items and elsif arms come out of Verilator as line points, so they are counted as
# branches too. Ternary arms are branches only, because they hold no statement of their own.
ARM_COMMENTS = ("case", "elsif", "if", "else")
EXPRESSION_COMMENTS = ("cond_then", "cond_else")


def code_points(points):
    merged = {}
    for point in points:
        kind = point.get("t", "")
        if kind not in ("line", "branch"):
            continue
        path = point.get("f", "")
        if not is_rtl(path):
            continue
        comment = point.get("o", "")
        key = (path, int(point["l"]), int(point.get("n", 0)), kind, comment)
        entry = merged.setdefault(key, {"count": 0, "lines": set()})
        entry["count"] += point["count"]
        entry["is_branch"] = kind == "branch" or comment in ARM_COMMENTS
        if comment not in EXPRESSION_COMMENTS:
            entry["lines"].update(line_set(point.get("S", "")))
    return merged


# EXCLUSIONS
class Exclusion:
    def __init__(self, source, target, lines, comment, reason):
        self.source = source
        self.target = target
        self.lines = lines
        self.comment = comment
        self.reason = reason
        self.matched = 0
        self.hit = 0

    def covers(self, path, line, comment):
        if self.target != path or line not in self.lines:
            return False
        return self.comment is None or self.comment == comment

    def where(self):
        first, last = min(self.lines), max(self.lines)
        span = f"{first}" if first == last else f"{first}-{last}"
        return f"{self.target}:{span}" + (f" {self.comment}" if self.comment else "")


def find_text(path, text, source):
    with open(path, encoding="utf-8") as stream:
        found = [n for n, line in enumerate(stream, start=1) if text in line]
    if len(found) != 1:
        raise CoverageError(f"{source}: text /{text}/ is on {len(found)} lines of {path}, not one")
    return set(found)


def read_exclusions(path):
    code = []
    bins = []
    where_pattern = re.compile(r"^(?:(\d+)(?:-(\d+))?|/(.+)/)(?::(\w+))?$")
    with open(path, encoding="utf-8") as stream:
        for number, raw in enumerate(stream, start=1):
            text = raw.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            source = f"{path}:{number}"
            fields = text.split("\t")
            if len(fields) != 3 or not fields[2].strip():
                raise CoverageError(f"{source}: not 'file<TAB>where<TAB>reason': {text}")
            target, where, reason = (field.strip() for field in fields)
            if target == "cover":
                bins.append(Exclusion(source, where, set(), None, reason))
                continue
            if not is_rtl(target):
                raise CoverageError(f"{source}: {target} is not an RTL file under measure")
            match = where_pattern.match(where)
            if not match:
                raise CoverageError(f"{source}: place not understood: {where}")
            first, last, fragment, comment = match.groups()
            if fragment is not None:
                lines = find_text(target, fragment, source)
            else:
                lines = set(range(int(first), int(last or first) + 1))
            code.append(Exclusion(source, target, lines, comment, reason))
    return code, bins


# LINE AND BRANCH FIGURES
def code_figures(merged, exclusions):
    per_file = defaultdict(lambda: {"line": {}, "branch": [0, 0]})
    for (path, line, _column, _kind, comment), entry in merged.items():
        hit = entry["count"] > 0
        owner = next((e for e in exclusions if e.covers(path, line, comment)), None)
        if owner is not None:
            owner.matched += 1
            owner.hit += hit
            continue
        record = per_file[path]
        if entry["is_branch"]:
            record["branch"][0] += hit
            record["branch"][1] += 1
        # A line is hit only when every statement block that reaches it was hit
        for number in entry["lines"]:
            record["line"][number] = record["line"].get(number, True) and hit
    return per_file


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# COVER POINTS
def bin_points(points, groups):
    found = {}
    for point in points:
        if point.get("t") != "covergroup":
            continue
        page = point.get("page", "")
        group = page.rsplit("/", 1)[-1].replace("__vlAnonCG_", "")
        if group not in groups:
            continue
        name = point.get("h", "").replace("__vlAnonCG_", "")
        found[name] = found.get(name, 0) + point["count"]
    return found


def read_groups(path):
    groups = {}
    with open(path, encoding="utf-8") as stream:
        for number, raw in enumerate(stream, start=1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) != 2:
                raise CoverageError(f"{path}:{number}: expected a covergroup and its entry")
            groups[parts[0]] = parts[1]
    return groups


# REPORT
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--groups", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--report", help="also write the report to this file")
    args = parser.parse_args()

    out_lines = []

    def say(text=""):
        out_lines.append(text)
        print(text)

    verdicts = []
    try:
        points = read_data(args.data)
        code_exclusions, bin_exclusions = read_exclusions(args.exclusions)
        groups = read_groups(args.groups)
        merged = code_points(points)
        if not merged:
            raise CoverageError(f"{args.data} holds no line or branch point of the RTL")
        per_file = code_figures(merged, code_exclusions)
        bins = bin_points(points, groups)
    except (OSError, ValueError, KeyError, CoverageError) as error:
        for name in ("coverage_lines", "coverage_branches", "coverage_points"):
            print(f"FAIL: {name} ({error})")
        return 1

    # per file
    say(f"{'file':44} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    rows = []
    line_hit = line_total = branch_hit = branch_total = 0
    for path, record in per_file.items():
        hit_lines = sum(record["line"].values())
        all_lines = len(record["line"])
        hit_branches, all_branches = record["branch"]
        rows.append((percent(hit_lines, all_lines), path, hit_lines, all_lines,
                     hit_branches, all_branches))
        line_hit += hit_lines
        line_total += all_lines
        branch_hit += hit_branches
        branch_total += all_branches
    for line_pct, path, hit_lines, all_lines, hit_branches, all_branches in sorted(rows):
        say(f"{path:44} {hit_lines:>7}/{all_lines:<7} {line_pct:6.1f} "
            f"{hit_branches:>7}/{all_branches:<7} {percent(hit_branches, all_branches):6.1f}")
    line_pct = percent(line_hit, line_total)
    branch_pct = percent(branch_hit, branch_total)
    say(f"{'total':44} {line_hit:>7}/{line_total:<7} {line_pct:6.1f} "
        f"{branch_hit:>7}/{branch_total:<7} {branch_pct:6.1f}")

    # uncovered points, in the report file only
    out_lines.append("")
    for (path, line, column, kind, comment), entry in sorted(merged.items()):
        if entry["count"] == 0 and path in per_file:
            if any(e.covers(path, line, comment) for e in code_exclusions):
                continue
            out_lines.append(f"not hit: {path}:{line}:{column} {kind} {comment}")

    # exclusions
    say()
    stale = [e for e in code_exclusions if e.matched == 0]
    reached = [e for e in code_exclusions if e.hit]
    for exclusion in code_exclusions:
        say(f"excluded {exclusion.where()}: {exclusion.matched} points, {exclusion.hit} hit")
    for exclusion in stale:
        say(f"error: {exclusion.source} matches no point")
    for exclusion in reached:
        say(f"error: {exclusion.source} excludes code that was reached")
    exclusions_ok = not stale and not reached

    # cover points
    say()
    bin_missing = []
    bin_waived = []
    used_waivers = set()
    for name, count in sorted(bins.items()):
        if count:
            continue
        waiver = next((e for e in bin_exclusions if re.fullmatch(e.target, name)), None)
        if waiver is not None:
            bin_waived.append(name)
            used_waivers.add(waiver.source)
        else:
            bin_missing.append(name)
    for waiver in bin_exclusions:
        hits = [n for n, c in bins.items() if c and re.fullmatch(waiver.target, n)]
        if hits:
            shown = ", ".join(sorted(hits)[:4])
            say(f"error: {waiver.source} excludes bins that were hit: {shown}")
            exclusions_ok = False
        elif waiver.source not in used_waivers:
            say(f"error: {waiver.source} matches no bin")
            exclusions_ok = False
    present = {name.split(".", 1)[0] for name in bins}
    absent = sorted(set(groups) - present)
    for group in sorted(groups):
        names = [n for n in bins if n.split(".", 1)[0] == group]
        hit = sum(1 for n in names if bins[n])
        say(f"{group:14} {hit:>5}/{len(names):<5} bins hit  ({groups[group]})")
    for name in bin_missing:
        say(f"never hit: {name}")
    for group in absent:
        say(f"error: covergroup {group} has no bin in {args.data}")
    bin_total = len(bins) - len(bin_waived)
    bin_hit = sum(1 for count in bins.values() if count)

    # verdicts
    say()
    lines_ok = line_pct >= args.target and exclusions_ok
    branches_ok = branch_pct >= args.target and exclusions_ok
    points_ok = not bin_missing and not absent and exclusions_ok
    verdicts.append(("coverage_lines", lines_ok, f"{line_pct:.1f}%, target {args.target:.0f}%"))
    verdicts.append(("coverage_branches", branches_ok,
                     f"{branch_pct:.1f}%, target {args.target:.0f}%"))
    verdicts.append(("coverage_points", points_ok,
                     f"{bin_hit}/{bin_total} bins, {len(bin_missing)} never hit"))
    for name, ok, detail in verdicts:
        print(f"{'PASS' if ok else 'FAIL'}: {name} ({detail})")
        out_lines.append(f"{'PASS' if ok else 'FAIL'} {name} ({detail})")

    if args.report:
        with open(args.report, "w", encoding="utf-8") as stream:
            stream.write("\n".join(out_lines) + "\n")
    return 0 if all(ok for _, ok, _ in verdicts) else 1


if __name__ == "__main__":
    sys.exit(main())

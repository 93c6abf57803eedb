#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text(errors="replace")


def section(path, title):
    """Lines of a '==== title ====' section of the STA report, up to the next section."""
    lines = read(path).splitlines()
    header = f"==== {title} ===="
    if header not in lines:
        raise ReportError(f"{path}: section '{title}' is missing")
    body = []
    for line in lines[lines.index(header) + 1:]:
        if line.startswith("==== "):
            break
        body.append(line)
    return body


def number(lines, label, path):
    """The number after 'label' on the one line that starts with it."""
    pattern = re.compile(rf"^{re.escape(label)} (-?[0-9.]+(?:e[+-]?[0-9]+)?)$")
    values = [pattern.match(line) for line in lines if line.startswith(label)]
    if len(values) != 1 or values[0] is None:
        raise ReportError(f"{path}: no single parsable '{label}' line")
    return float(values[0].group(1))


# ROUTING
def unrouted_nets(sta_report):
    return int(number(section(sta_report, "Routing"), "unrouted nets", sta_report))


def drc_violations(drc_report, route_log):
    # The router rewrites its DRC report after every iteration, so the report and the last count
    # in the log must agree.
    entries = sum(1 for line in read(drc_report).splitlines() if line.startswith("violation type:"))
    counts = re.findall(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.$", read(route_log),
                        re.MULTILINE)
    if not counts:
        raise ReportError(f"{route_log}: no violation count from the detailed router")
    if int(counts[-1]) != entries:
        raise ReportError(f"{drc_report} lists {entries} violations, {route_log} counts {counts[-1]}")
    return entries


# TIMING
def corner_slacks(sta_report, corner):
    lines = section(sta_report, f"Corner {corner}")
    setup = number(lines, "setup worst slack", sta_report)
    hold = number(lines, "hold worst slack", sta_report)
    # OpenSTA gives 1e30 when a check has no constrained path at all
    for check, slack in (("setup", setup), ("hold", hold)):
        if abs(slack) >= 1e29:
            raise ReportError(f"{sta_report}: corner {corner} has no constrained {check} path")
    return setup, hold


def flow_setup_slack(finish_report):
    values = re.findall(r"^worst slack max (-?[0-9.]+)$", read(finish_report), re.MULTILINE)
    if len(values) != 1:
        raise ReportError(f"{finish_report}: no single 'worst slack max' line")
    return float(values[0])


# PORT DELAYS
def port_bits(netlist, design):
    text = read(netlist)
    header = re.search(rf"^module {re.escape(design)}\s*\((.*?)\);(.*?)^\s*(wire|assign|endmodule)", text,
                       re.MULTILINE | re.DOTALL)
    if not header:
        raise ReportError(f"{netlist}: no port list of module {design}")
    ports = {"input": set(), "output": set()}
    for line in header.group(2).splitlines():
        line = line.strip()
        if not line:
            continue
        # Interface ports of a partition are escaped names such as \cfg_if.cfg, ended by a space
        match = re.fullmatch(r"(input|output|inout) (?:\[(\d+):(\d+)\] )?(\\\S+ |[^\s\\]+);", line)
        if not match:
            raise ReportError(f"{netlist}: cannot parse port line '{line}'")
        direction, msb, lsb, name = match.groups()
        name = name.strip().lstrip("\\")
        if direction == "inout":
            raise ReportError(f"{netlist}: inout port {name} is not expected")
        if msb is None:
            ports[direction].add(name)
        else:
            low, high = sorted((int(msb), int(lsb)))
            ports[direction].update(f"{name}[{bit}]" for bit in range(low, high + 1))
    return ports


def port_delays(sdc):
    """Ports of every clock, and the min and max input and output delays of each port."""
    clocks = set()
    delays = {}
    for line in read(sdc).splitlines():
        if line.startswith("create_clock"):
            match = re.search(r"\[get_ports \{(\S+)\}\]$", line)
            if not match:
                raise ReportError(f"{sdc}: cannot parse '{line}'")
            clocks.add(match.group(1))
        elif line.startswith(("set_input_delay", "set_output_delay")):
            match = re.fullmatch(r"(set_input_delay|set_output_delay) -?[0-9.]+"
                                 r" -clock \[get_clocks \{\S+\}\](?: -(rise|fall))?(?: -(min|max))?"
                                 r" -add_delay(?: -reference_pin \[get_pins \{\S+\}\])?"
                                 r" \[get_ports \{(\S+)\}\]", line)
            if not match:
                raise ReportError(f"{sdc}: cannot parse '{line}'")
            command, _, min_max, port = match.groups()
            kinds = {min_max} if min_max else {"min", "max"}
            delays.setdefault((command, port), set()).update(kinds)
    return clocks, delays


def check_port_delays(netlist, sdc, design):
    ports = port_bits(netlist, design)
    clocks, delays = port_delays(sdc)
    missing = []
    for port in sorted(ports["input"]):
        kinds = delays.get(("set_input_delay", port), set())
        if port in clocks:
            if kinds:
                missing.append(f"{port} (clock with an input delay)")
        elif kinds != {"min", "max"}:
            missing.append(f"{port} (input {'/'.join(sorted({'min', 'max'} - kinds))})")
    for port in sorted(ports["output"]):
        kinds = delays.get(("set_output_delay", port), set())
        if kinds != {"min", "max"}:
            missing.append(f"{port} (output {'/'.join(sorted({'min', 'max'} - kinds))})")
    checked = len(ports["input"] - clocks) + len(ports["output"])
    return checked, missing


# RUN TIME AND MEMORY
def run_resources(time_log):
    """Wall-clock hours and the peak resident memory in GB of the largest flow process."""
    text = read(time_log)
    elapsed = re.findall(r"^\s*Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([0-9:.]+)$", text,
                         re.MULTILINE)
    peak = re.findall(r"^\s*Maximum resident set size \(kbytes\): (\d+)$", text, re.MULTILINE)
    if len(elapsed) != 1 or len(peak) != 1:
        raise ReportError(f"{time_log}: no single wall-clock time and peak memory")
    seconds = 0.0
    for field in elapsed[0].split(":"):
        seconds = 60 * seconds + float(field)
    return seconds / 3600, int(peak[0]) / 1024 ** 2


# SIZE
def cell_count(report_log):
    """Cells of the cell type report less fill and tap cells."""
    lines = read(report_log).splitlines()
    starts = [i for i, line in enumerate(lines) if line.startswith("Cell type report:")]
    if len(starts) != 1:
        raise ReportError(f"{report_log}: no single cell type report")
    counts = {}
    for line in lines[starts[0] + 1:]:
        match = re.fullmatch(r"\s+(\S.*?)\s+(\d+)\s+[0-9.]+", line)
        if not match:
            raise ReportError(f"{report_log}: cannot parse cell type line '{line}'")
        counts[match.group(1)] = int(match.group(2))
        if match.group(1) == "Total":
            break
    if "Total" not in counts or sum(counts.values()) != 2 * counts["Total"]:
        raise ReportError(f"{report_log}: cell type report does not add up to its total")
    return counts["Total"] - counts.get("Fill cell", 0) - counts.get("Tap cell", 0)


def core_area(metrics):
    try:
        return float(json.loads(read(metrics))["finish__design__core__area"])
    except (ValueError, KeyError, TypeError) as error:
        raise ReportError(f"{metrics}: no core area ({error})") from error


def partition_rows(work, design, platform, corners):
    """Figures of one laid-out partition, each with its verdict (None for figures with no limit)."""
    tail = Path(platform, design, "base")
    reports = work / "reports" / tail
    logs = work / "logs" / tail
    results = work / "results" / tail
    sta_report = reports / "7_pnr_sta.rpt"

    rows = []
    unrouted = unrouted_nets(sta_report)
    rows.append(("unrouted nets", str(unrouted), unrouted == 0))
    drc = drc_violations(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    rows.append(("router DRC violations", str(drc), drc == 0))
    setups = []
    for corner in corners:
        setup, hold = corner_slacks(sta_report, corner)
        setups.append(setup)
        rows.append((f"{corner} setup worst slack (ps)", f"{setup:.2f}", setup >= 0))
        rows.append((f"{corner} hold worst slack (ps)", f"{hold:.2f}", hold >= 0))
    # The flow's own figure comes from the constraints it was run with, which syn/pnr_sta.tcl
    # replaces with syn/tq.sdc as it is now, so the two agree only while the budgets are unchanged.
    rows.append(("flow setup worst slack (ps)", f"{flow_setup_slack(reports / '6_finish.rpt'):.2f}",
                 None))
    checked, missing = check_port_delays(results / "6_final.v", results / "6_final.sdc", design)
    rows.append(("ports without min and max delay", f"{len(missing)} of {checked}", not missing))
    rows.append(("cells (no fill or tap)", str(cell_count(logs / "6_report.log")), None))
    rows.append(("core area (um^2)", f"{core_area(logs / '6_report.json'):.1f}", None))
    hours, peak_gb = run_resources(work / "time.txt")
    rows.append(("flow run time (h)", f"{hours:.2f}", None))
    rows.append(("peak memory of one process (GB)", f"{peak_gb:.1f}", None))
    return rows, missing


def main():
    parser = argparse.ArgumentParser(
        description="Figures of a finished make pnr run, failing on any missed criterion.")
    parser.add_argument("partitions", nargs="+", metavar="DESIGN=WORK",
                        help="top module of a partition and its flow work folder (WORK_HOME)")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--corners", default="WC BC")
    args = parser.parse_args()

    failed = []
    totals = {"cells (no fill or tap)": 0, "core area (um^2)": 0.0}
    for entry in args.partitions:
        design, _, work = entry.partition("=")
        if not design or not work:
            print(f"FAIL: pnr_report (cannot parse partition '{entry}')")
            return 1
        print(f"== {design}")
        try:
            rows, missing = partition_rows(Path(work), design, args.platform, args.corners.split())
        except ReportError as error:
            print(f"  report error: {error}")
            failed.append(f"{design} (report error)")
            continue
        width = max(len(row[0]) for row in rows)
        for figure, value, passed in rows:
            verdict = "" if passed is None else ("pass" if passed else "FAIL")
            print(f"  {figure:<{width}}  {value:>12}  {verdict}")
            if figure in totals:
                totals[figure] += float(value)
        for port in missing[:20]:
            print(f"    no delay: {port}")
        failed += [f"{design} {row[0]}" for row in rows if row[2] is False]

    print(f"== all partitions: {totals['cells (no fill or tap)']:.0f} cells, "
          f"{totals['core area (um^2)']:.1f} um^2 of core")
    if failed:
        print(f"FAIL: pnr_report ({', '.join(failed)})")
        return 1
    print("PASS: pnr_report")
    return 0


if __name__ == "__main__":
    sys.exit(main())

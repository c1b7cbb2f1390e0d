#!/usr/bin/env python3
# ============================================================================
# report.py : figures from the OpenROAD flow reports
# ============================================================================
import json
import math
import re
import sys
from pathlib import Path

MACRO_PREFIX = "fakeregfile_"
FLOP_CELL = re.compile(r"^(?:ASYNC_DFF|DFF|SDF)\w*_ASAP7_\w+$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def parse_number(text, path, what):
    try:
        value = float(text)
    except ValueError:
        raise ReportError(f"{path}: cannot parse {what} from '{text}'")
    if not math.isfinite(value):
        raise ReportError(f"{path}: {what} is '{text}'")
    return value


# OpenSTA gives a slack of about 1e42 where nothing is timed, and a slack
# printed as -0.0 is a small negative one
UNTIMED_SLACK = 1e29


def parse_slack(text, path, what):
    value = parse_number(text, path, what)
    if value >= UNTIMED_SLACK:
        raise ReportError(f"{path}: {what} is {text}, nothing timed")
    return value


def negative(value):
    return value < 0 or math.copysign(1.0, value) < 0


# ============================================================================
# Synthesis statistics
# ============================================================================
def synth_stat(path):
    text = read_text(path)
    cells = None
    area = None
    flops = 0
    macros = {}
    for line in text.splitlines():
        match = re.match(r"^\s*(\d+)\s+\S+\s+cells$", line)
        if match:
            cells = int(match.group(1))
            continue
        match = re.match(r"^\s*(\d+)\s+\S+\s+(\S+)$", line)
        if match and FLOP_CELL.match(match.group(2)):
            flops += int(match.group(1))
            continue
        match = re.match(rf"^\s*(\d+)\s+\S+\s+({MACRO_PREFIX}\w+)$", line)
        if match:
            macros[match.group(2)] = int(match.group(1))
            continue
        match = re.match(r"^\s*Chip area for (?:module|top module) '\\?jl2_\w+': (\S+)$", line)
        if match:
            area = parse_number(match.group(1), path, "chip area")
    if cells is None:
        raise ReportError(f"{path}: no cell count line")
    if area is None:
        raise ReportError(f"{path}: no chip area line")
    if flops == 0:
        raise ReportError(f"{path}: no flop cell lines")
    return cells, flops, area, macros


# ============================================================================
# Sectioned reports
# ============================================================================
# Written by syn/synth_timing.tcl and syn/pnr_timing.tcl as "== name" headers
def sections(path, required):
    text = read_text(path)
    found = {}
    name = None
    for line in text.splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            if name in found:
                raise ReportError(f"{path}: section '{name}' repeated")
            found[name] = []
        elif name is not None and line.strip():
            found[name].append(line.strip())
    for section in required + ["end"]:
        if section not in found:
            raise ReportError(f"{path}: section '{section}' missing")
    return found


def single_value(found, section, path):
    lines = found[section]
    if len(lines) != 1:
        raise ReportError(f"{path}: section '{section}' holds {len(lines)} lines, expected one")
    return parse_number(lines[0], path, section)


def worst_paths(found, path, expected):
    paths = []
    for line in found["worst_paths"]:
        fields = line.split()
        if len(fields) != 4:
            raise ReportError(f"{path}: cannot parse path line '{line}'")
        slack = parse_number(fields[0], path, "path slack")
        try:
            depth = int(fields[1])
        except ValueError:
            raise ReportError(f"{path}: cannot parse path depth '{fields[1]}'")
        paths.append((slack, depth, fields[2], fields[3]))
    if len(paths) < expected:
        raise ReportError(f"{path}: {len(paths)} paths listed, expected {expected}")
    return paths


# ============================================================================
# make synth
# ============================================================================
def report_synth_stat(unit, reports):
    cells, flops, area, macros = synth_stat(reports / "synth_stat.txt")
    macro_list = ", ".join(f"{count} {name}" for name, count in sorted(macros.items())) or "none"
    print(f"synth {unit}")
    print(f"  cells            {cells}")
    print(f"  flops            {flops}")
    print(f"  area             {area:.1f} um2")
    print(f"  macros           {sum(macros.values())} ({macro_list})")


def report_synth(build, reports):
    stat_path = reports / "synth_stat.txt"
    timing_path = reports / "jl2_synth_timing.rpt"
    cells, flops, area, macros = synth_stat(stat_path)
    found = sections(timing_path, ["corner", "clock_period", "worst_slack", "tns", "worst_paths"])
    corner = found["corner"][0] if len(found["corner"]) == 1 else None
    if corner is None:
        raise ReportError(f"{timing_path}: cannot parse corner")
    period = single_value(found, "clock_period", timing_path)
    worst = single_value(found, "worst_slack", timing_path)
    tns = single_value(found, "tns", timing_path)
    paths = worst_paths(found, timing_path, 20)

    macro_list = ", ".join(f"{count} {name}" for name, count in sorted(macros.items())) or "none"
    print(f"synth {build}")
    print(f"  cells            {cells}")
    print(f"  flops            {flops}")
    print(f"  area             {area:.1f} um2")
    print(f"  macros           {sum(macros.values())} ({macro_list})")
    print(f"  clock period     {period:.0f} ps")
    print(f"  worst slack {corner:<4} {worst:.1f} ps")
    print(f"  TNS {corner:<12} {tns:.1f} ps")
    print(f"  worst paths ({corner}, reset paths excluded before placement)")
    print(f"    {'slack':>9} {'depth':>5}  start -> end")
    for slack, depth, start, end in paths:
        print(f"    {slack:>9.1f} {depth:>5}  {start} -> {end}")


# ============================================================================
# make pnr
# ============================================================================
def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: metric '{key}' missing")
    try:
        return float(metrics[key])
    except (TypeError, ValueError):
        raise ReportError(f"{path}: cannot parse metric '{key}'")


def power_by_corner(path):
    text = read_text(path)
    power = {}
    corner = None
    for line in text.splitlines():
        match = re.match(r"^Corner: (\S+)$", line.strip())
        if match:
            corner = match.group(1)
            continue
        if corner and line.strip().startswith("Total"):
            fields = line.split()
            if len(fields) < 5:
                raise ReportError(f"{path}: cannot parse power line '{line.strip()}'")
            power[corner] = parse_number(fields[4], path, "total power")
            corner = None
    return power


def route_drc_count(path):
    text = read_text(path)
    counts = re.findall(r"Number of violations = (\d+)", text)
    if not counts:
        raise ReportError(f"{path}: no violation count from the detailed router")
    return int(counts[-1])


# Flow steps by the stem of their log, in order
FLOW_STEPS = [
    ("1_2_yosys", "synthesis"),
    ("2_1_floorplan", "floorplan"),
    ("2_2_floorplan_macro", "macro placement"),
    ("2_4_floorplan_pdn", "power grid"),
    ("3_1_place_gp_skip_io", "placement without pins"),
    ("3_2_place_iop", "pin placement"),
    ("3_3_place_gp", "global placement"),
    ("3_4_place_resized", "resizing"),
    ("3_5_place_dp", "detailed placement"),
    ("4_1_cts", "clock tree"),
    ("5_1_grt", "global route"),
    ("5_2_route", "detailed route"),
    ("5_3_fillcell", "fill"),
    ("6_report", "final report"),
]


# A step is done when its result exists, newer than that of the step before
# it. A stopped step leaves a log but no result.
def step_result(logs, stem):
    if stem == "1_2_yosys":
        return Path(str(logs).replace("/logs/", "/results/")) / "1_2_yosys.v"
    if stem == "6_report":
        return logs / "6_report.json"
    return Path(str(logs).replace("/logs/", "/results/")) / f"{stem}.odb"


def stage_reached(logs):
    done = "nothing"
    done_time = 0.0
    for stem, step in FLOW_STEPS:
        result = step_result(logs, stem)
        if not result.is_file() or result.stat().st_mtime < done_time:
            started = (logs / f"{stem}.log").is_file() or (logs / f"{stem}.tmp.log").is_file()
            if started:
                return f"{done}, then {step} started and did not end"
            return done
        done = step
        done_time = result.stat().st_mtime
    return done


def last_setup_slack(logs):
    for stem, name in reversed(FLOW_STEPS):
        path = logs / f"{stem}.json"
        if not path.is_file():
            continue
        try:
            metrics = json.loads(path.read_text())
        except json.JSONDecodeError:
            continue
        for key, value in metrics.items():
            if key.endswith("__timing__setup__ws") and isinstance(value, (int, float)):
                return name, float(value)
    return None


def path_lines(lines, corners, path):
    paths = {}
    for line in lines:
        fields = line.split()
        if len(fields) == 3 and fields[2] == "none":
            raise ReportError(f"{path}: no timed {fields[1]} path at {fields[0]}")
        if len(fields) != 5:
            raise ReportError(f"{path}: cannot parse path line '{line}'")
        if (fields[0], fields[1]) in paths:
            raise ReportError(f"{path}: {fields[1]} path at {fields[0]} repeated")
        paths[(fields[0], fields[1])] = (parse_slack(fields[2], path, "path slack"), fields[3], fields[4])
    for corner in corners:
        for check in ("max", "min"):
            if (corner, check) not in paths:
                raise ReportError(f"{path}: no {check} path at {corner}")
    return paths


# Port bits folded into buses, as "rd_data0[255:0]"
def port_buses(lines, path):
    if lines == ["none"]:
        return []
    buses = {}
    for line in lines:
        match = re.match(r"^([\w$]+)(?:\[(\d+)\])?$", line)
        if not match:
            raise ReportError(f"{path}: cannot parse port '{line}'")
        bits = buses.setdefault(match.group(1), [])
        if match.group(2) is not None:
            bits.append(int(match.group(2)))
    folded = []
    for name, bits in sorted(buses.items()):
        if not bits:
            folded.append(name)
        elif len(bits) == max(bits) - min(bits) + 1:
            folded.append(f"{name}[{max(bits)}:{min(bits)}]")
        else:
            folded.append(f"{name} ({len(bits)} bits of [{max(bits)}:{min(bits)}])")
    return folded


def pnr_figures(reports, logs):
    timing_path = reports / "jl2_pnr_timing.rpt"
    found = sections(timing_path, ["routed", "corners", "setup_ws", "setup_tns", "hold_ws", "hold_tns",
                                   "worst_paths", "tile_outputs"])
    if found["routed"] not in (["yes"], ["no"]):
        raise ReportError(f"{timing_path}: cannot parse section 'routed'")
    corners = found["corners"][0].split() if len(found["corners"]) == 1 else []
    if sorted(corners) != ["BC", "WC"]:
        raise ReportError(f"{timing_path}: corners '{' '.join(corners)}', expected WC and BC")
    figures = {"routed": found["routed"][0] == "yes", "corners": corners}
    figures["paths"] = path_lines(found["worst_paths"], corners, timing_path)
    figures["tile_outputs"] = port_buses(found["tile_outputs"], timing_path)
    for section in ["setup_ws", "setup_tns", "hold_ws", "hold_tns"]:
        values = {}
        for line in found[section]:
            fields = line.split()
            if len(fields) != 2 or fields[0] not in corners or fields[0] in values:
                raise ReportError(f"{timing_path}: cannot parse '{line}' in '{section}'")
            values[fields[0]] = parse_slack(fields[1], timing_path, section)
        if sorted(values) != sorted(corners):
            raise ReportError(f"{timing_path}: section '{section}' lacks a corner")
        figures[section] = values

    metrics_path = logs / "6_report.json"
    try:
        metrics = json.loads(read_text(metrics_path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{metrics_path}: {error}")
    if timing_path.stat().st_mtime < metrics_path.stat().st_mtime:
        raise ReportError(f"{timing_path} is older than {metrics_path}")
    figures["core_area"] = metric(metrics, "finish__design__core__area", metrics_path)
    figures["utilization"] = metric(metrics, "finish__design__instance__utilization", metrics_path)
    figures["cells"] = metric(metrics, "finish__design__instance__count__stdcell", metrics_path)
    figures["macros"] = metric(metrics, "finish__design__instance__count__macros", metrics_path)

    figures["power"] = power_by_corner(reports / "6_finish.rpt")
    for corner in corners:
        if corner not in figures["power"]:
            raise ReportError(f"{reports / '6_finish.rpt'}: no power total for corner {corner}")
    figures["drc"] = route_drc_count(logs / "5_2_route.log")

    gds = Path(str(reports).replace("/reports/", "/results/")) / "6_final.gds"
    if not gds.is_file():
        raise ReportError(f"missing layout {gds}")
    return figures


# Written by /usr/bin/time -v -a, one record for each flow run of a unit
def run_usage(path):
    text = read_text(path)
    elapsed = re.findall(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    memory = re.findall(r"Maximum resident set size \(kbytes\): (\d+)", text)
    status = re.findall(r"Exit status: (\d+)", text)
    if len(elapsed) < 2 or len(elapsed) != len(memory) or len(elapsed) != len(status):
        raise ReportError(f"{path}: cannot parse run time, memory or exit status of both runs")
    seconds = 0.0
    for record in elapsed:
        record_seconds = 0.0
        for field in record.split(":"):
            record_seconds = record_seconds * 60 + parse_number(field, path, "elapsed time")
        seconds += record_seconds
    return seconds, max(int(value) for value in memory) / 1024 ** 2, max(int(value) for value in status)


# ============================================================================
# Paths from inputs to outputs
# ============================================================================
# Written by syn/comb_paths.tcl on the synthesized unit, one line per pair
# of buses: start, bits, end, bits, logic delay and slack
def comb_paths(path):
    found = sections(path, ["corner", "paths", "tile_outputs"])
    paths = []
    if found["paths"] != ["none"]:
        for line in found["paths"]:
            fields = line.split()
            if len(fields) != 6:
                raise ReportError(f"{path}: cannot parse path line '{line}'")
            paths.append((fields[0], fields[2], parse_number(fields[4], path, "path delay"),
                          parse_number(fields[5], path, "path slack")))
    return paths


# The flow closes every step log with its elapsed and CPU time and peak
# memory. A step that kept more than one core busy here is taken to keep
# both busy on a two-core machine, and any other to run on one.
STEP_USAGE = re.compile(r"Elapsed time: (\S+)\[h:\]min:sec\. CPU time: user (\S+) sys (\S+) "
                        r"\((\d+)%\)\. Peak memory: (\d+)KB\.")


def step_usage(logs):
    cpu_total = 0.0
    two_cores = 0.0
    peak = 0
    steps = 0
    for path in sorted(logs.glob("*.log")):
        for match in STEP_USAGE.finditer(path.read_text(errors="replace")):
            cpu = float(match.group(2)) + float(match.group(3))
            cpu_total += cpu
            two_cores += cpu / 2 if int(match.group(4)) > 100 else cpu
            peak = max(peak, int(match.group(5)))
            steps += 1
    if steps == 0:
        raise ReportError(f"{logs}: no step with a run time")
    return cpu_total, two_cores, peak / 1024 ** 2


def report_pnr(name, reports, time_path):
    logs = Path(str(reports).replace("/reports/", "/logs/"))
    unread = []
    try:
        usage = run_usage(time_path)
        usage_text = f"{usage[0] / 60:.1f} min, peak {usage[1]:.1f} GB, exit {usage[2]}"
    except ReportError as error:
        usage_text = f"unknown ({error})"
        unread.append("run time")
    try:
        cpu_total, two_cores, step_peak = step_usage(logs)
        steps_text = (f"CPU {cpu_total / 60:.1f} min, largest step {step_peak:.1f} GB, "
                      f"two cores about {two_cores / 60:.0f} min")
    except ReportError as error:
        steps_text = f"unknown ({error})"
        unread.append("step times")
    step = stage_reached(logs)
    try:
        figures = pnr_figures(reports, logs)
        figures["comb_paths"] = comb_paths(reports / "jl2_comb_paths.rpt")
    except ReportError as error:
        print(f"pnr {name}: not finished")
        print(f"  step reached     {step}")
        print(f"  {error}")
        slack = last_setup_slack(logs)
        if slack:
            print(f"  setup slack      {slack[1]:.1f} ps after {slack[0]}")
        print(f"  runs ended       {usage_text}")
        print(f"  flow steps       {steps_text}")
        return False

    misses = [f"{what} not read" for what in unread]
    if not unread and usage[2] != 0:
        misses.append(f"a flow run exited {usage[2]}")
    if step != FLOW_STEPS[-1][1]:
        misses.append(f"flow stopped after {step}")
    if not figures["routed"]:
        misses.append("unrouted nets")
    if figures["drc"] > 0:
        misses.append(f"{figures['drc']} router DRC violations")
    for corner in figures["corners"]:
        if negative(figures["setup_ws"][corner]):
            misses.append(f"setup at {corner}")
        if negative(figures["hold_ws"][corner]):
            misses.append(f"hold at {corner}")

    print(f"pnr {name}")
    print(f"  step reached     {step}")
    print(f"  routed           {'yes' if figures['routed'] else 'no'}")
    for corner in figures["corners"]:
        print(f"  setup slack {corner}   {figures['setup_ws'][corner]:.1f} ps, "
              f"TNS {figures['setup_tns'][corner]:.1f} ps")
        print(f"  hold slack {corner}    {figures['hold_ws'][corner]:.1f} ps, "
              f"TNS {figures['hold_tns'][corner]:.1f} ps")
    print(f"  core area        {figures['core_area']:.1f} um2")
    print(f"  utilization      {figures['utilization'] * 100:.1f} %")
    print(f"  standard cells   {figures['cells']:.0f}")
    print(f"  macros           {figures['macros']:.0f}")
    for corner in figures["corners"]:
        print(f"  power {corner}         {figures['power'][corner] * 1e3:.3f} mW")
    print(f"  router DRC       {figures['drc']}")
    for (corner, check), worst in sorted(figures["paths"].items()):
        label = f"worst {'setup' if check == 'max' else 'hold'} {corner}"
        print(f"  {label:<16} {worst[0]:.1f} ps, {worst[1]} -> {worst[2]}")
    print(f"  tile outputs     {', '.join(figures['tile_outputs']) or 'none'}")
    print(f"  input to output  {len(figures['comb_paths'])} bus pairs after synthesis")
    for start, end, delay, slack in figures["comb_paths"]:
        print(f"    {start} -> {end}, {delay:.1f} ps, slack {slack:.1f} ps (WC)")
    print(f"  runs ended       {usage_text}")
    print(f"  flow steps       {steps_text}")
    print(f"  result           {'met' if not misses else 'missed: ' + ', '.join(misses)}")
    return not misses


def main():
    if len(sys.argv) < 3 or sys.argv[1] not in ("synth", "synth-stat", "pnr"):
        print("usage: report.py synth|synth-stat build=reports_dir ...", file=sys.stderr)
        print("       report.py pnr name=reports_dir,time_file ...", file=sys.stderr)
        return 2
    mode = sys.argv[1]
    passed = True
    try:
        for argument in sys.argv[2:]:
            build, _, folder = argument.partition("=")
            if not folder:
                raise ReportError(f"argument '{argument}' is not build=reports_dir")
            if mode == "synth":
                report_synth(build, Path(folder))
            elif mode == "synth-stat":
                report_synth_stat(build, Path(folder))
            else:
                folder, _, time_file = folder.partition(",")
                if not time_file:
                    raise ReportError(f"argument '{argument}' is not name=reports_dir,time_file")
                passed = report_pnr(build, Path(folder), Path(time_file)) and passed
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 1
    if not passed:
        print("report: a unit is unfinished or missed", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

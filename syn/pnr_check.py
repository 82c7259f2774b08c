#!/usr/bin/env python3
# Layout sign-off check

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

work = Path(sys.argv[1])
design = sys.argv[2]
logs = work / "logs" / "asap7" / design / "base"
reports = work / "reports" / "asap7" / design / "base"
results = work / "results" / "asap7" / design / "base"
netlist = results / "1_2_yosys.v"
failures = []


def fail(message):
    print(f"pnr: FAIL {message}")
    failures.append(message)


# Read a report of this layout
# A report older than the synthesized netlist is left from an earlier layout of the unit.
def read_text(path):
    if not path.is_file():
        fail(f"missing report {path}")
        return ""
    if netlist.is_file() and path.stat().st_mtime < netlist.stat().st_mtime:
        fail(f"{path} is older than the netlist {netlist}")
    return path.read_text()


def read_metrics(path):
    text = read_text(path)
    return json.loads(text) if text else {}


def metric(metrics, key):
    if key not in metrics:
        fail(f"metric {key} not reported")
        return None
    return metrics[key]


# Check the router's DRC count
route = read_metrics(logs / "5_2_route.json")
drc_errors = metric(route, "detailedroute__route__drc_errors")
print(f"pnr: router DRC violations {drc_errors}")
if drc_errors is not None and drc_errors != 0:
    fail(f"{drc_errors} router DRC violations, see {reports / '5_route_drc.rpt'}")

# Check that every net is routed
signoff = read_text(reports / "6_signoff.rpt")
routed = re.search(r"^routed (\d)", signoff, re.M)
if not routed:
    fail("routing status not reported")
elif routed.group(1) != "1":
    fail("nets left unrouted, see the signoff log")
else:
    print("pnr: every net routed")

# Find the path groups every section must hold
# Paths that end at an output port form port_clk, and paths that end at a flop or macro form clk,
# which is missing when the clock reaches no register. A netlist without flops, latches or RAM
# macros (a unit that only steers wires) has port_clk only.
if not netlist.is_file():
    fail(f"missing netlist {netlist}")
sequential = r"^\s*(DFF|SDF|ASYNC_DFF|DHL|DLL|ICG|fakeram|fakeregfile)\w*\s"
clocked = re.search(sequential, read_text(netlist), re.M) is not None
groups = ("clk", "port_clk") if clocked else ("port_clk",)
signoff_path = reports / "6_signoff.rpt"
final = results / "6_final.odb"
if signoff_path.is_file() and final.is_file() and signoff_path.stat().st_mtime < final.stat().st_mtime:
    fail(f"{signoff_path} is older than the layout {final}")

# Check setup and hold slack at each corner, in every path group
# The report gives the worst path of each group (clk, and port_clk for the ports), so every path
# in a section is read, not only the first.
sections = dict(re.findall(r"^== (\w+ m\w+)\n(.*?)(?=^== |\Z)", signoff, re.M | re.S))
for corner in CORNERS:
    for delay, check in (("max", "setup"), ("min", "hold")):
        text = sections.get(f"{corner} {delay}") or ""
        paths = re.split(r"^(?=Startpoint: )", text, flags=re.M)[1:]
        if not paths:
            fail(f"no {check} path reported at {corner}")
            continue
        seen = set(re.findall(r"^Path Group: (\S+)", text, re.M))
        for group in groups:
            if group not in seen:
                fail(f"no {check} path of group {group} at {corner}")
        for path in paths:
            start = re.search(r"^Startpoint: (\S+)", path, re.M)
            end = re.search(r"^Endpoint: (\S+)", path, re.M)
            group = re.search(r"^Path Group: (\S+)", path, re.M)
            slack = re.search(r"(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", path)
            if not (start and end and group and slack):
                fail(f"unparsed {check} path at {corner}")
                continue
            value = float(slack.group(1))
            print(f"pnr: {corner} {check} slack {value:.2f} ps in {group.group(1)}, "
                  f"{start.group(1)} to {end.group(1)}")
            if value < 0:
                fail(f"{corner} {check} slack {value:.2f} ps from {start.group(1)} to {end.group(1)}")

# Check the unconstrained endpoints and the port delays
# Every line of the section must parse and both counts must be there, so that a section cut
# short or a message of check_setup that was not foreseen fails the layout.
constraints = re.search(r"^== constraints\n(.*?)(?=^== |\Z)", signoff, re.M | re.S)
if not constraints:
    fail("no constraints section in the signoff report")
else:
    counts = {}
    listed = {"max": 0, "min": 0}
    ports = None
    undelayed = 0
    warning = None
    for line in constraints.group(1).splitlines():
        if not line.strip():
            continue
        if warning and (match := re.fullmatch(r"  (\S+)", line)):
            print(f"pnr: {warning}: {match.group(1)}")
            continue
        warning = None
        if match := re.fullmatch(r"Warning: There (?:is|are) (\d+) (.+)\.", line):
            warning = match.group(2)
            fail(f"check_setup finds {match.group(1)} {warning}")
        elif match := re.fullmatch(r"unconstrained endpoint (max|min) (\S+)", line):
            listed[match.group(1)] += 1
            print(f"pnr: unconstrained {match.group(1)} endpoint {match.group(2)}")
        elif match := re.fullmatch(r"unconstrained endpoints (max|min) (\d+)", line):
            counts[match.group(1)] = int(match.group(2))
        elif match := re.fullmatch(r"port (input|output) (\S+) lacks (.+) delay", line):
            undelayed += 1
            fail(f"{match.group(1)} {match.group(2)} has no {match.group(3)} delay")
        elif match := re.fullmatch(r"ports (\d+) inputs (\d+) outputs, (\d+) without a min and a max delay",
                                   line):
            ports = [int(number) for number in match.groups()]
        elif line.startswith("unparsed port delay: "):
            fail(f"signoff.tcl did not parse a port delay, {line.removeprefix('unparsed port delay: ')}")
        else:
            fail(f"unparsed line in the constraints section: {line}")

    for delay in ("max", "min"):
        if delay not in counts:
            fail(f"no count of unconstrained {delay} endpoints")
            continue
        print(f"pnr: unconstrained {delay} endpoints {counts[delay]}")
        if counts[delay] != listed[delay]:
            fail(f"{counts[delay]} unconstrained {delay} endpoints counted but {listed[delay]} listed")
        if counts[delay] > 0:
            fail(f"{counts[delay]} unconstrained {delay} endpoints")
    if ports is None:
        fail("no port delay count")
    else:
        inputs, outputs, without = ports
        print(f"pnr: {inputs} inputs and {outputs} outputs, {without} without a min and a max delay")
        if inputs + outputs == 0:
            fail("no port checked for its delays")
        if without != undelayed:
            fail(f"{without} ports without a min and a max delay counted but {undelayed} listed")
        if without > 0:
            fail(f"{without} ports without a min and a max delay")

# Report size and runtime
final = read_metrics(logs / "6_report.json")
for key in ("finish__design__instance__count", "finish__design__instance__area",
            "finish__design__instance__utilization"):
    print(f"pnr: {key.removeprefix('finish__')} {metric(final, key)}")

# Check the flow's own worst slack over every corner and group
for key in ("finish__timing__setup__ws", "finish__timing__hold__ws"):
    value = metric(final, key)
    print(f"pnr: {key.removeprefix('finish__')} {value}")
    if value is not None and value < 0:
        fail(f"{key.removeprefix('finish__')} {value} in the flow's final report")
seconds = 0
for log in logs.glob("*.log"):
    for hours, minutes, secs in re.findall(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)", log.read_text()):
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
print(f"pnr: flow runtime {seconds / 60:.1f} min")

print("pnr: passed" if not failures else f"pnr: failed, {len(failures)} problems")
sys.exit(1 if failures else 0)

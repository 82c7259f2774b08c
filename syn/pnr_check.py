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
failures = []


def fail(message):
    print(f"pnr: FAIL {message}")
    failures.append(message)


def read_text(path):
    if not path.is_file():
        fail(f"missing report {path}")
        return ""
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

# Check setup and hold slack at each corner
sections = dict(re.findall(r"^== (\w+ m\w+)\n(.*?)(?=^== |\Z)", signoff, re.M | re.S))
for corner in CORNERS:
    for delay, check in (("max", "setup"), ("min", "hold")):
        text = sections.get(f"{corner} {delay}")
        slack = re.search(r"(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", text or "")
        if not slack:
            fail(f"no {check} path reported at {corner}")
            continue
        start = re.search(r"^Startpoint: (\S+)", text, re.M).group(1)
        end = re.search(r"^Endpoint: (\S+)", text, re.M).group(1)
        value = float(slack.group(1))
        print(f"pnr: {corner} {check} slack {value:.2f} ps, {start} to {end}")
        if value < 0:
            fail(f"{corner} {check} slack {value:.2f} ps from {start} to {end}")

# Report size and runtime
final = read_metrics(logs / "6_report.json")
for key in ("finish__design__instance__count", "finish__design__instance__area",
            "finish__design__instance__utilization", "finish__timing__setup__ws",
            "finish__timing__hold__ws"):
    print(f"pnr: {key.removeprefix('finish__')} {metric(final, key)}")
seconds = 0
for log in logs.glob("*.log"):
    for hours, minutes, secs in re.findall(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)", log.read_text()):
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
print(f"pnr: flow runtime {seconds / 60:.1f} min")

print("pnr: passed" if not failures else f"pnr: failed, {len(failures)} problems")
sys.exit(1 if failures else 0)

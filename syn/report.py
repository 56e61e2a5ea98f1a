#!/usr/bin/env python3
"""Summarize the ASAP7 flow reports of make synth or make pnr and fail where a target is missed."""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK = r"wns (\S+) tns (\S+) failing (\d+)"
LINES = {
    "clocks": re.compile(r"clocks (.+)"),
    "size": re.compile(r"size cells (\d+) macros (\d+) area_um2 ([\d.]+)"),
    "route": re.compile(r"route nets (\d+) unrouted (\d+)"),
    "slack": re.compile(rf"slack (WC|BC) (\S+) (setup|hold) {SLACK}"),
    "crossing": re.compile(rf"crossing (WC|BC) {SLACK}"),
    "async": re.compile(rf"async (WC|BC) (recovery|removal) {SLACK}"),
}
KEY_FIELDS = {"slack": 3, "crossing": 1, "async": 2}


def fail(message):
    print(f"report: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def parse(text):
    """Sort the lines of the OpenSTA report by kind, keyed by their leading fields."""
    found = {kind: {} for kind in LINES}
    for number, line in enumerate(text.splitlines(), 1):
        for kind, pattern in LINES.items():
            match = pattern.fullmatch(line)
            if match:
                break
        else:
            fail(f"unparsed line {number}: {line!r}")
        fields = match.groups()
        key = fields[:KEY_FIELDS.get(kind, 0)]
        if key in found[kind]:
            fail(f"repeated line {number}: {line!r}")
        found[kind][key] = fields[len(key):]
    return found


def wns(fields, what):
    if fields[0] == "none":
        fail(f"no {what} path found")
    try:
        return float(fields[0]), float(fields[1]), int(fields[2])
    except ValueError:
        fail(f"unreadable slack for {what}: {' '.join(fields)}")


def slack_table(found, checks):
    """Print the slack table and return the worst slack of each check over both corners."""
    if () not in found["clocks"]:
        fail("no clock list")
    clocks = found["clocks"][()][0].split()
    rows = []
    for corner in CORNERS:
        for clock in clocks:
            for check in ("setup", "hold"):
                fields = found["slack"].get((corner, clock, check))
                if fields is None:
                    fail(f"no {check} slack for {clock} at {corner}")
                rows.append((corner, clock, check, *wns(fields, f"{check} {clock} {corner}")))
    if len(clocks) > 1:
        for corner in CORNERS:
            fields = found["crossing"].get((corner,))
            if fields is None:
                fail(f"no clock crossing line at {corner}")
            rows.append((corner, "crossing", "setup", *wns(fields, f"clock crossing {corner}")))
    for corner in CORNERS:
        for check in checks:
            fields = found["async"].get((corner, check))
            if fields is None:
                fail(f"no {check} slack at {corner}")
            rows.append((corner, "async", check, *wns(fields, f"{check} {corner}")))

    print(f"{'corner':6} {'clock':9} {'check':8} {'WNS ps':>9} {'TNS ps':>12} {'failing':>8}")
    worst = {}
    for corner, clock, check, slack, total, failing in rows:
        print(f"{corner:6} {clock:9} {check:8} {slack:9.1f} {total:12.1f} {failing:8d}")
        worst[check] = min(slack, worst.get(check, slack))
    return worst


def size(found):
    if () not in found["size"]:
        fail("no size line")
    cells, macros, area = found["size"][()]
    print(f"cells {cells}, macros {macros}, area {area} um2")


def verdict(worst, problems, passed):
    for check, slack in worst.items():
        if slack < 0:
            problems.append(f"negative {check} slack {slack} ps")
    if problems:
        fail("targets missed: " + ", ".join(problems))
    print(f"report: {passed}")


def synth(reports):
    found = parse(read(reports / "cpd_sta_synth.rpt"))
    size(found)
    worst = slack_table(found, ())
    verdict(worst, [], "no negative setup or hold slack on data pins at WC and BC, no wire load")


def pnr(reports):
    found = parse(read(reports / "cpd_sta_final.rpt"))
    size(found)
    if () not in found["route"]:
        fail("no routing line")
    nets, unrouted = found["route"][()]
    drc = read(reports / "5_route_drc.rpt")
    violations = len(re.findall(r"violation type", drc))
    print(f"nets {nets}, unrouted {unrouted}, router DRC violations {violations}")
    worst = slack_table(found, ("recovery", "removal"))
    problems = []
    if int(unrouted):
        problems.append(f"{unrouted} unrouted nets")
    if violations:
        problems.append(f"{violations} DRC violations")
    verdict(worst, problems, "routed, DRC clean, no negative setup, hold, recovery or removal slack at WC and BC")


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in ("synth", "pnr"):
        fail("usage: report.py synth|pnr REPORTS_DIR")
    reports = Path(sys.argv[2])
    if sys.argv[1] == "synth":
        synth(reports)
    else:
        pnr(reports)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Layout summary read from the flow's reports."""

import argparse
import json
import re
import sys
from pathlib import Path

STAGE_ROW = re.compile(r"^(\d_\w+)\s+(\d+)\s+(\d+)\s+(\S+)$")


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"{path} not found")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{path}: {key} is not a number")
    return value


def read_signoff(path):
    """Return the routing counts, the hold buffers and the slack rows of the final report."""
    if not path.is_file():
        raise ReportError(f"{path} not found")
    routing = {}
    hold = {}
    hold_ports = {}
    hold_total = None
    slacks = []
    section = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("==path"):
            break
        if line in ("==routing", "==hold", "==hold_ports", "==slack", "==end"):
            section = line[2:]
            continue
        fields = line.split()
        if section == "routing":
            if len(fields) == 2 and fields[0] in ("nets", "unrouted") and fields[1].isdigit():
                routing[fields[0]] = int(fields[1])
            elif len(fields) == 2 and fields[0] == "unrouted_net":
                routing.setdefault("unrouted_names", []).append(fields[1])
            else:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        elif section == "hold":
            if fields == ["kind", "clock", "buffers", "endpoints"]:
                continue
            if len(fields) == 2 and fields[0] == "total" and fields[1].isdigit():
                hold_total = int(fields[1])
            elif len(fields) == 4 and fields[2].isdigit() and fields[3].isdigit():
                hold[(fields[0], fields[1])] = (int(fields[2]), int(fields[3]))
            else:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        elif section == "hold_ports":
            if fields == ["port", "buffers", "bits"]:
                continue
            if len(fields) == 3 and fields[1].isdigit() and fields[2].isdigit():
                hold_ports[fields[0]] = (int(fields[1]), int(fields[2]))
            else:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        elif section == "slack":
            if fields == ["corner", "clock", "check", "slack", "startpoint", "endpoint"]:
                continue
            if len(fields) != 6 or fields[2] not in ("setup", "hold"):
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
            corner, clock, check, slack, start, end = fields
            if slack == "none":
                value = None
            else:
                try:
                    value = float(slack)
                except ValueError as error:
                    raise ReportError(f"{path}:{number}: cannot parse '{line}'") from error
            slacks.append((corner, clock, check, value, start, end))
        elif section != "end" and line.strip():
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    for key in ("nets", "unrouted"):
        if key not in routing:
            raise ReportError(f"{path}: no routing section or no '{key}' line")
    if hold_total is None:
        raise ReportError(f"{path}: no hold section or no 'total' line")
    if sum(buffers for buffers, _ in hold.values()) != hold_total:
        raise ReportError(f"{path}: hold buffers of the groups do not add up to {hold_total}")
    if not hold_ports:
        raise ReportError(f"{path}: no hold_ports section")
    on_outputs = sum(buffers for (kind, _), (buffers, _) in hold.items() if kind == "output")
    if sum(buffers for buffers, _ in hold_ports.values()) != on_outputs:
        raise ReportError(f"{path}: hold buffers of the ports do not add up to {on_outputs}")
    if not slacks:
        raise ReportError(f"{path}: no slack section")
    if section != "end":
        raise ReportError(f"{path}: slack section not closed")
    return routing, (hold_total, hold, hold_ports), slacks


def count_drc(path):
    """Count the violations listed in the router's DRC report."""
    if not path.is_file():
        raise ReportError(f"{path} not found")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    return count


def read_times(path):
    if not path.is_file():
        raise ReportError(f"{path} not found")
    times = {}
    for line in path.read_text().splitlines():
        match = STAGE_ROW.match(line.strip())
        if match:
            times[match.group(1)] = int(match.group(2))
    if not times:
        raise ReportError(f"{path}: no stage times")
    return times


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--work", required=True, type=Path, help="work folder of the flow")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    args = parser.parse_args()

    logs = args.work / "logs" / args.platform / args.top / args.variant
    reports = args.work / "reports" / args.platform / args.top / args.variant

    print(f"layout report of {args.top}")
    try:
        final = read_json(logs / "6_report.json")
        route = read_json(logs / "5_2_route.json")
        final_path = logs / "6_report.json"
        route_path = logs / "5_2_route.json"
        cells = metric(final, "finish__design__instance__count__stdcell", final_path)
        area = metric(final, "finish__design__instance__area", final_path)
        utilization = metric(final, "finish__design__instance__utilization", final_path)
        macros = metric(final, "finish__design__instance__count__macros", final_path)
        drc = metric(route, "detailedroute__route__drc_errors", route_path)
        drc_listed = count_drc(reports / "5_route_drc.rpt")
        routing, (hold_total, hold, hold_ports), slacks = read_signoff(reports / "6_signoff.rpt")
        times = read_times(args.work / "flow.log")
    except ReportError as error:
        print(f"error: {error}", file=sys.stderr)
        print(f"FAIL: layout report of {args.top} (unreadable)")
        return 1

    failures = []
    print(f"  cells (without fill)  {int(cells)}")
    print(f"  area                  {area:.1f} um2")
    print(f"  utilization           {100 * utilization:.1f} %")
    print(f"  macros                {int(macros)}")
    print(f"  routed nets           {routing['nets'] - routing['unrouted']} of {routing['nets']}")
    print(f"  router DRC count      {int(drc)} ({drc_listed} listed)")
    print(f"  hold buffers          {hold_total} ({100 * hold_total / cells:.1f} % of cells)")
    print(f"  flow time             {sum(times.values())} s")
    if routing["unrouted"]:
        failures.append(f"{routing['unrouted']} unrouted nets")
        for name in routing.get("unrouted_names", [])[:10]:
            print(f"    unrouted {name}")
    if drc or drc_listed:
        failures.append(f"{max(int(drc), drc_listed)} DRC violations")
    if int(macros) == 0:
        failures.append("no macro")

    print()
    print(f"  {'hold buffers':<15}{'clock':<18}{'buffers':>8}{'endpoints':>11}")
    for (kind, clock), (buffers, endpoints) in hold.items():
        print(f"  {kind:<15}{clock:<18}{buffers:>8}{endpoints:>11}")

    print()
    print(f"  {'output port':<33}{'buffers':>8}{'bits':>11}")
    for port, (buffers, bits) in sorted(hold_ports.items()):
        print(f"  {port:<33}{buffers:>8}{bits:>11}")

    print()
    print(f"  {'corner':<7}{'clock':<10}{'check':<7}{'slack (ps)':>12}  endpoint")
    for corner, clock, check, slack, start, end in slacks:
        shown = "none" if slack is None else f"{slack:.1f}"
        print(f"  {corner:<7}{clock:<10}{check:<7}{shown:>12}  {end}")
        if slack is None:
            failures.append(f"no {check} path to {clock} at {corner}")
        elif slack < 0:
            failures.append(f"{check} slack {slack:.1f} ps at {corner} on {clock} ({start} to {end})")

    if failures:
        for failure in failures:
            print(f"  miss: {failure}")
        print(f"FAIL: layout of {args.top}")
        return 1
    print(f"PASS: layout of {args.top}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

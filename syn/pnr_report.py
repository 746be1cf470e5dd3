"""Reads the flow's reports after layout (`pnr_report.py <reports> <logs>`) and prints the layout figures.

Exit status 1 means a report or a figure in it is missing, 2 that the layout fails a check.
"""
import json
import re
import sys

CORNERS = ("WC", "BC")


def fail(message):
    print(f"pnr report: {message}")
    sys.exit(1)


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError as error:
        fail(f"cannot read {path}: {error}")


def metric(metrics, name, path):
    if name not in metrics:
        fail(f"no {name} in {path}")
    return metrics[name]


def main():
    reports, logs = sys.argv[1:3]
    final_path = f"{logs}/6_report.json"
    route_path = f"{logs}/5_2_route.json"
    final = json.loads(read(final_path))
    route = json.loads(read(route_path))
    drc = read(f"{reports}/5_route_drc.rpt")

    cells = metric(final, "finish__design__instance__count__stdcell", final_path)
    area = metric(final, "finish__design__instance__area__stdcell", final_path)
    utilization = metric(final, "finish__design__instance__utilization", final_path)
    print(f"standard cells {cells}, area {area:.1f} um2, utilization {100 * utilization:.1f} %")

    corners = read(f"{reports}/6_corners.rpt")
    failed = []
    for corner in CORNERS:
        slacks = []
        for check in ("setup", "hold"):
            found = re.search(rf"^{corner} {check} worst slack (-?[\d.]+) ps$", corners, re.M)
            if not found:
                fail(f"no {check} slack at corner {corner} in 6_corners.rpt")
            slacks.append(f"{check} {float(found.group(1)):+.1f} ps")
            if float(found.group(1)) < 0:
                failed.append(f"{check} at {corner}")
        print(f"{corner} worst slack: {', '.join(slacks)}")

    unrouted = re.search(r"^unrouted nets (\d+)$", corners, re.M)
    if not unrouted:
        fail("no unrouted net count in 6_corners.rpt")
    unrouted = int(unrouted.group(1))
    violations = metric(route, "detailedroute__route__drc_errors", route_path)
    listed = len(re.findall(r"violation type", drc))
    if listed != violations:
        fail(f"the router counts {violations} violations and its report lists {listed}")
    print(f"unrouted nets {unrouted}, router violations {violations}")
    if unrouted:
        failed.append("unrouted nets")
    if violations:
        failed.append("router violations")

    print(f"pnr: {'failed, ' + ' and '.join(failed) if failed else 'passed'}")
    sys.exit(2 if failed else 0)


if __name__ == "__main__":
    main()

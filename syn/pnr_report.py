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
    grt_path = f"{logs}/5_1_grt.json"
    grt = json.loads(read(grt_path))
    drc = read(f"{reports}/5_route_drc.rpt")

    synthesized = re.search(r"^\s*(\d+)\s+[\d.]+(?:[eE][+-]?\d+)?\s+cells$", read(f"{reports}/synth_stat.txt"), re.M)
    if not synthesized:
        fail("no cell count in synth_stat.txt")
    cells = metric(final, "finish__design__instance__count__stdcell", final_path)
    taps = metric(final, "finish__design__instance__count__class:tap_cell", final_path)
    area = metric(final, "finish__design__instance__area__stdcell", final_path)
    utilization = metric(final, "finish__design__instance__utilization", final_path)
    print(f"standard cells {synthesized.group(1)} after synthesis, {cells} after layout with {taps} tap cells, "
          f"area {area:.1f} um2, utilization {100 * utilization:.1f} %")

    # hold buffers of the repair after clock-tree synthesis and of the one in global routing
    cts_path = f"{logs}/4_1_cts.json"
    hold = [metric(json.loads(read(cts_path)), "cts__design__instance__count__hold_buffer", cts_path),
            metric(grt, "globalroute__design__instance__count__hold_buffer", grt_path)]
    print(f"hold buffers {hold[0]} after clock-tree synthesis, {hold[1]} in global routing")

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

    # check_setup lists the ports without a delay in 6_port_delays.rpt
    delays = re.search(r"^port delays (complete|missing)$", corners, re.M)
    if not delays:
        fail("no port delay check in 6_corners.rpt")
    print(f"port delays {delays.group(1)}")
    if delays.group(1) == "missing":
        failed.append("ports without delays")
    if unrouted:
        failed.append("unrouted nets")
    if violations:
        failed.append("router violations")

    print(f"pnr: {'failed, ' + ' and '.join(failed) if failed else 'passed'}")
    sys.exit(2 if failed else 0)


if __name__ == "__main__":
    main()

"""Reports make synth: `flat <stat> <timing> <macros>` for the checked run, `units <stat>` for the per-unit table.

Exit status 1 means a report, section or expected macro is missing, 2 that the flat run misses a target.
"""
import re
import sys

CELL_TARGET = 60000
PERIOD_PS = 3000
LAYOUT_MARGIN_PS = 450
NUMBER = r"[\d.]+(?:[eE][+-]?\d+)?"
MACRO = r"fakeram7_\w+|fakeregfile_\w+"

# budgets in cells of the default build, against the instance path below ddb_hub
BUDGETS = [
    ("child link {}", 5300, r"g_child_link\[(\d+)\]\.u_link"),
    ("parent and backup pair", 8500, r"g_parent_pair\.u_links|g_parent_link\.u_link"),
    ("arrival port, member state, table arbitration", 9500, r"u_arrival|u_result_table"),
    ("  of which the member state", 5500, r"u_arrival\.u_members"),
    ("fold sequencer with FP32 adder", 6000, r"g_fold\.u_fold"),
    ("  of which the FP32 adder", 2300, r"g_fold\.u_fold\.u_add"),
    ("engine, ALU, update, port map", 7000, r"u_engine"),
    ("event scheduler", 3000, r"u_sched"),
    ("configuration registers", 3800, r"u_csr"),
    ("release fan-out", 1700, r"u_fanout"),
    ("timeout, failover, reconfiguration", 2100, r"u_timeout|g_failover\.u_failover|u_reconfig"),
    ("top level", 500, r""),
]


def fail(message):
    print(f"synth report: {message}")
    sys.exit(1)


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError as error:
        fail(f"cannot read {path}: {error}")


def modules(stat):
    """Returns the instance path, local cells and macros of each module of the cell report."""
    sections = re.findall(r"^=== (\S+) ===\n(.*?)(?=^=== |\Z)", stat, re.M | re.S)
    if not sections:
        fail("no module sections in the cell report")
    for module, block in sections:
        local = re.search(rf"^\s+(\d+)\s+(?:{NUMBER}\s+)?cells$", block, re.M)
        if not local:
            fail(f"no cell count for {module}")
        macros = {name: int(count) for count, name in re.findall(rf"^\s+(\d+)\s+(?:{NUMBER}\s+)?({MACRO})$", block, re.M)}
        path = module.split("$", 1)[1].split(".", 1)[1] if "$" in module and "." in module else ""
        yield path, int(local.group(1)) - sum(macros.values()), macros


def units(stat):
    """Counts each module in the first unit whose instance it is in, and in every indented part."""
    lines = {}
    macros = 0
    for path, count, found in modules(stat):
        macros += sum(found.values())
        counted = False
        for order, (label, budget, pattern) in enumerate(BUDGETS):
            part = label.startswith(" ")
            match = re.match(rf"(?:{pattern})(?:\.|$)" if pattern else "", path)
            if match and (part or not counted):
                lines.setdefault((order, label.format(*match.groups())), [0, budget])[0] += count
                counted = counted or not part
    total = sum(count for (_, label), (count, _) in lines.items() if not label.startswith(" "))
    design = re.search(rf"^=== design hierarchy ===$.*?^\s+(\d+)\s+(?:{NUMBER}\s+)?ddb_hub$", stat, re.M | re.S)
    if not design or int(design.group(1)) - macros != total:
        fail("the units do not add up to the design total of the cell report")
    over = [label.strip() for (_, label), (count, budget) in sorted(lines.items()) if count > budget]

    print(f"{'unit, hierarchical run':46s} {'cells':>7s} {'budget':>7s}")
    for (_, label), (count, budget) in sorted(lines.items()):
        print(f"{label:46s} {count:7d} {budget:7d}{'  over budget' if count > budget else ''}")
    print(f"{'total, macros excluded':46s} {total:7d}")
    for label in over:
        print(f"over budget: {label}")
    if not over:
        print("every unit within its budget")


def flat(stat, timing, expected):
    sections = list(modules(stat))
    if len(sections) != 1:
        fail(f"the flat cell report has {len(sections)} modules, not 1")
    _, cells, macros = sections[0]
    path = re.search(r"^Startpoint:.*?^\s+-?[\d.]+\s+slack \((?:MET|VIOLATED)\)$", timing, re.M | re.S)
    slack = re.search(r"^worst_setup_slack\s+(-?[\d.]+)$", timing, re.M)
    if not path or not slack:
        fail("no worst path or worst slack in the timing report")

    print(path.group(0))
    length = PERIOD_PS - float(slack.group(1))
    print(f"worst path, flat run, slow corner: {length:.1f} ps with setup, slack {float(slack.group(1)):.1f} ps, "
          f"against {PERIOD_PS - LAYOUT_MARGIN_PS} ps ({LAYOUT_MARGIN_PS} ps of the {PERIOD_PS} ps clock kept for wires and skew)")
    for macro in expected:
        print(f"macro left out of the count: {macro} x {macros.get(macro, 0)}")
    print(f"standard cells, flat run, macros excluded: {cells} against {CELL_TARGET}")

    if sorted(macros) != sorted(expected):
        fail(f"macros not as configured: found {sorted(macros)}, expected {sorted(expected)}")
    missed = []
    if cells > CELL_TARGET:
        missed.append("cell total")
    if float(slack.group(1)) < LAYOUT_MARGIN_PS:
        missed.append("worst path")
    print(f"synth: {'missed ' + ' and '.join(missed) if missed else 'passed'}")
    sys.exit(2 if missed else 0)


if __name__ == "__main__":
    if sys.argv[1:2] == ["units"] and len(sys.argv) == 3:
        units(read(sys.argv[2]))
    elif sys.argv[1:2] == ["flat"] and len(sys.argv) == 5:
        flat(read(sys.argv[2]), read(sys.argv[3]), sys.argv[4].split())
    else:
        fail("usage: report.py units <stat> | flat <stat> <timing> <macros>")

"""Prints the synthesized cells of each unit against its budget, the macros left out and the slow-corner slack.

Exits 1 when a report or an expected macro is missing or a line cannot be parsed, and 2 when the
cell total or the slack misses its target.
"""
import re
import sys

CELL_TARGET = 60000
PERIOD_PS = 3000
NUMBER = r"[\d.]+(?:E[+-]?\d+)?"
MACRO = r"fakeram7_\w+|fakeregfile_\w+"

# budget lines in cells of the default build, matched against the unit instance below ddb_hub
BUDGETS = [
    ("child link {}", 5200, r"g_child_link\[(\d+)\]\.u_link"),
    ("parent and backup links", 7800, r"g_parent_pair\.u_links|g_parent_link\.u_link"),
    ("arrival port, member state, table", 6000, r"u_arrival|u_result_table"),
    ("fold sequencer and FP32 adder", 5000, r"g_fold\.u_fold"),
    ("engine, ALU, update, port map", 6500, r"u_engine"),
    ("event scheduler", 3500, r"u_sched"),
    ("configuration registers", 3500, r"u_csr"),
    ("release fan-out", 2000, r"u_fanout"),
    ("timeout, failover, reconfiguration", 2500, r"u_timeout|g_failover\.u_failover|u_reconfig"),
    ("top level", 1000, r"|u_reset_sync"),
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


def unit_of(module):
    """Returns the instance path below ddb_hub up to and including its first u_ instance."""
    if "$" not in module:
        return ""
    unit = []
    for part in re.split(r"\.(?![^\[]*\])", module.split("$", 1)[1])[1:]:
        unit.append(part)
        if part.startswith("u_"):
            break
    return ".".join(unit)


def budget_line(unit):
    for order, (label, budget, pattern) in enumerate(BUDGETS):
        match = re.fullmatch(pattern, unit)
        if match:
            return order, label.format(*match.groups()), budget
    fail(f"unit {unit} has no budget line")


def main():
    stat = read(sys.argv[1])
    timing = read(sys.argv[2])
    expected_macros = sys.argv[3].split()

    # local cell counts per module, summed per budget line
    lines = {}
    macros = {}
    modules = re.findall(r"^=== (\S+) ===\n(.*?)(?=^=== |\Z)", stat, re.M | re.S)
    if not modules:
        fail("no module sections in the cell report")
    for module, block in modules:
        local = re.search(rf"^\s+(\d+)\s+{NUMBER}\s+cells$", block, re.M)
        if not local:
            fail(f"no cell count for {module}")
        count = int(local.group(1))
        for number, macro in re.findall(rf"^\s+(\d+)\s+{NUMBER}\s+({MACRO})$", block, re.M):
            macros[macro] = macros.get(macro, 0) + int(number)
            count -= int(number)
        order, label, budget = budget_line(unit_of(module))
        lines.setdefault((order, label), [0, budget])[0] += count

    hierarchy = re.search(r"^=== design hierarchy ===\n(.*)", stat, re.M | re.S)
    if not hierarchy:
        fail("no design hierarchy section in the cell report")
    total = re.search(rf"^\s+(\d+)\s+{NUMBER}\s+ddb_hub$", hierarchy.group(1), re.M)
    if not total:
        fail("no total cell count in the design hierarchy section")
    standard_cells = int(total.group(1)) - sum(macros.values())
    if standard_cells != sum(count for count, _ in lines.values()):
        fail("unit counts do not add up to the design total")

    slack = re.search(r"^worst_setup_slack\s+(-?[\d.]+)", timing, re.M)
    if not slack:
        fail("no worst setup slack in the timing report")

    print(f"{'unit':36s} {'cells':>8s} {'budget':>8s}")
    for (_, label), (count, budget) in sorted(lines.items()):
        print(f"{label:36s} {count:8d} {budget:8d}{'  over budget' if count > budget else ''}")
    over = standard_cells > CELL_TARGET
    print(f"{'standard cells, SRAM excluded':36s} {standard_cells:8d} {CELL_TARGET:8d}{'  over target' if over else ''}")
    for macro in expected_macros:
        print(f"macro excluded: {macro} x {macros.get(macro, 0)}")
    print(f"worst setup slack, slow corner: {slack.group(1)} ps at a {PERIOD_PS} ps clock")

    unexpected = sorted(set(macros) - set(expected_macros))
    missing = [macro for macro in expected_macros if macro not in macros]
    if unexpected or missing:
        fail(f"macros not as configured, missing {missing}, unexpected {unexpected}")
    sys.exit(2 if over or float(slack.group(1)) < 0 else 0)


if __name__ == "__main__":
    main()

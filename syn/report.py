"""Reads the synthesis cell report and the slow-corner timing report and prints the figures.

Exits 1 when a report is missing or a needed line cannot be parsed, and 2 when a target is missed.
"""
import re
import sys

CELL_TARGET = 60000
PERIOD_PS = 3000
NUMBER = r"[\d.]+(?:E[+-]?\d+)?"


def fail(message):
    print(f"synth report: {message}")
    sys.exit(1)


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError as error:
        fail(f"cannot read {path}: {error}")


def main():
    stat = read(sys.argv[1])
    timing = read(sys.argv[2])

    hierarchy = re.search(r"=== design hierarchy ===\n(.*)", stat, re.S)
    if not hierarchy:
        fail("no design hierarchy section in the cell report")
    section = hierarchy.group(1)
    total = re.search(rf"^\s+(\d+)\s+{NUMBER}\s+cells$", section, re.M)
    if not total:
        fail("no total cell count in the design hierarchy section")

    # local counts per module instance, summed per unit of the top
    units = {}
    for name, block in re.findall(r"^=== (\S+) ===\n(.*?)(?=^=== |\Z)", stat, re.M | re.S):
        if "$" not in name:
            continue
        local = re.search(rf"^\s+(\d+)\s+{NUMBER}\s+cells$", block, re.M)
        if not local:
            fail(f"no cell count for {name}")
        path = name.split("$", 1)[1].split(".")[1:]
        unit = []
        for part in path:
            unit.append(part)
            if part.startswith("u_"):
                break
        key = ".".join(unit)
        units[key] = units.get(key, 0) + int(local.group(1))
    if not units:
        fail("no unit blocks in the cell report")

    macros = 0
    for count, cell in re.findall(rf"^\s+(\d+)\s+{NUMBER}\s+(fakeram7_\w+)$", stat, re.M):
        macros += int(count)
    if macros == 0:
        fail("no SRAM macro in the cell report")

    slack = re.search(r"^worst_setup_slack\s+(-?[\d.]+)", timing, re.M)
    if not slack:
        fail("no worst setup slack in the timing report")

    for name, count in units.items():
        print(f"{name:32s} {count:8d}")
    standard_cells = int(total.group(1)) - macros
    print(f"standard cells, SRAM excluded: {standard_cells} (target at most {CELL_TARGET})")
    print(f"worst setup slack, slow corner: {slack.group(1)} ps at a {PERIOD_PS} ps clock")
    sys.exit(0 if standard_cells <= CELL_TARGET and float(slack.group(1)) >= 0 else 2)


if __name__ == "__main__":
    main()

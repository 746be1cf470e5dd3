"""Draws mutant lines from the RTL and appends them to dv/mutants/mutants.tsv.

Lines are drawn with shuf from a fixed seed, half from control logic and half from datapath
logic, and each line's fault is the first operator of a fixed list that applies to it. Rows
already in the table are kept; a later draw only adds rows. With --relocate, a row whose line
has moved is pointed at the nearest line that now holds its exact text, and a row whose text
is gone from its file is dropped before the draw. With --changed REF, only lines added or
changed since the commit REF are drawn, for the rows of a feature.
"""
import argparse
import os
import re
import subprocess

TABLE = "dv/mutants/mutants.tsv"
NOTE = "# deliberate test bugs: each row is applied to a copy of the tree by dv/scripts/run_mutants.sh, never to the product\n"
HEADER = "id\tfile\tline\tclass\told\tnew\ttest\n"

# fixed operator list, tried in this order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=", "<"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>=", ">"),
    (r"(?<![-<>=])>(?![>=])", ">="),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"\^", "|"),
]

# the run that each unit's mutants are tried against
UNIT_RUNS = [
    (("ddb_combine_alu", "ddb_fp32_add"), "unit/alu all 1"),
    (("ddb_event_sched", "ddb_group_engine", "ddb_engine_update", "ddb_port_map", "ddb_sram_sp"), "unit/engine all 1"),
    (("ddb_arrival_port", "ddb_member_regs", "ddb_release_fanout"), "unit/arrival all 1"),
    (("ddb_result_table", "ddb_regfile", "ddb_clock_gate"), "unit/table all 1"),
    (("ddb_crc32", "ddb_link"), "unit/link all 1"),
    (("ddb_csr", "ddb_timeout"), "unit/csr all 1"),
    (("ddb_fold_seq", "ddb_fold_top"), "unit/fold random 1"),
    (("ddb_failover",), "unit/failover all 1"),
    (("ddb_reconfig",), "hub1_latency quiesce_fifth_refused 1"),
    (("ddb_hub", "ddb_reset_sync"), "hub1 arrive_all_ops 1"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|pop|push|state|grant|pending|busy|full|empty|enable|done)\b|&&|\|\||==|!=")
DECLARATION = re.compile(r"^\w+(::\w+)?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(=.*)?;$")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|logic|localparam|parameter|typedef|function|endfunction|genvar|end\b|begin\b|else\s*$|default:|\.|\)|assert|cover)")


def checking_loops(lines):
    """Numbers of the lines of generate loops that hold only assertions and covers."""
    skipped = set()
    for start, text in enumerate(lines):
        if not text.strip().startswith("for (genvar"):
            continue
        depth, body = 0, []
        for index in range(start, len(lines)):
            code = lines[index].split("//", 1)[0]
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            body.append(index)
            if depth == 0:
                break
        inner = [lines[index].strip() for index in body]
        inner = [line for line in inner if line and not line.startswith(("for (genvar", "end"))]
        if inner and inner[0].startswith("`DDB_") and not any(re.match(r"(assign|always)\b", line) for line in inner):
            skipped.update(index + 1 for index in body)
    return skipped


def candidates(files):
    rows = []
    for path in files:
        with open(path) as handle:
            lines = handle.readlines()
        skipped = checking_loops(lines)
        in_assert = False
        for number, text in enumerate(lines, 1):
            if number in skipped:
                continue
            stripped = text.strip()
            if "DDB_ASSERT" in stripped or "DDB_COVER" in stripped:
                in_assert = not stripped.endswith(")")
                continue
            if in_assert:
                in_assert = not stripped.endswith(")")
                continue
            if not stripped or SKIP.match(stripped) or "$" in stripped or "unused" in stripped:
                continue
            code = stripped.split("//", 1)[0].rstrip()
            if DECLARATION.match(code):
                continue
            if mutate(code) is not None:
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append(f"{kind}\t{path}\t{number}")
    return rows


def changed_lines(ref, path):
    diff = subprocess.run(["git", "diff", "-U0", ref, "--", path], capture_output=True, text=True, check=True)
    lines = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff.stdout, re.M):
        start, count = int(hunk.group(1)), int(hunk.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def shuffled(lines, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    with open("/dev/shm/ddb_mutant_seed" if os.path.isdir("/dev/shm") else "ddb_mutant_seed", "wb") as handle:
        handle.write(source)
        seed_file = handle.name
    result = subprocess.run(["shuf", f"--random-source={seed_file}"], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    os.remove(seed_file)
    return [line for line in result.stdout.splitlines() if line]


def outside_brackets(code, position):
    depth = 0
    for character in code[:position]:
        depth += character == "["
        depth -= character == "]"
    return depth == 0


def mutate(code):
    """The line with the first applicable operator replaced, never inside a width or index."""
    for pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            assignment = pattern.startswith("<=") and re.match(r"^[\w.\[\]':\s+-]*$", code[:match.start()])
            if outside_brackets(code, match.start()) and not assignment:
                return code[:match.start()] + replacement + code[match.end():]
    return None


def relocated(rows, dropped):
    kept = []
    for row in rows:
        path, number, old = row[1], int(row[2]), row[4]
        if not os.path.exists(path):
            print(f"{row[0]} dropped: {path} is gone")
            dropped.append(f"# dropped\t{row[0]}\t{path}\t{number}\tfile gone\n")
            continue
        lines = [line.strip() for line in open(path)]
        if number <= len(lines) and lines[number - 1] == old:
            kept.append(row)
            continue
        places = [index + 1 for index, line in enumerate(lines) if line == old]
        if places:
            nearest = min(places, key=lambda place: abs(place - number))
            print(f"{row[0]} moved from line {number} to {nearest}")
            kept.append(row[:2] + [str(nearest)] + row[3:])
        else:
            print(f"{row[0]} dropped: its line is gone from {path}")
            dropped.append(f"# dropped\t{row[0]}\t{path}\t{number}\tline gone\n")
    return kept


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--relocate", action="store_true")
    parser.add_argument("--changed", metavar="REF")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    existing = []
    dropped = []
    survivors = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            lines = handle.readlines()
        existing = [line.rstrip("\n").split("\t") for line in lines if not line.startswith("#")][1:]
        dropped = [line for line in lines if line.startswith("# dropped")]
        survivors = [line for line in lines if line.startswith("# known survivor")]
    if args.relocate:
        existing = relocated(existing, dropped)
    taken = {(row[1], row[2]) for row in existing}

    drawn = candidates(args.files)
    if args.changed:
        changed = {path: changed_lines(args.changed, path) for path in args.files}
        drawn = [entry for entry in drawn if int(entry.split("\t")[2]) in changed[entry.split("\t")[1]]]
    pool = shuffled(drawn, args.seed)
    picks = {"control": [], "data": []}
    for entry in pool:
        kind, path, number = entry.split("\t")
        if (path, number) not in taken and len(picks[kind]) < args.count // 2:
            picks[kind].append((path, int(number)))

    # ids of dropped rows are never given again
    used = [row[0] for row in existing] + [line.split("\t")[1] for line in dropped]
    next_id = max([int(name[1:]) for name in used], default=0) + 1
    rows = []
    for kind in ("control", "data"):
        for path, number in picks[kind]:
            with open(path) as handle:
                old = handle.readlines()[number - 1].rstrip("\n")
            new = mutate(old.split("//", 1)[0].rstrip())
            name = os.path.basename(path)
            run = next(run for prefixes, run in UNIT_RUNS if name.startswith(prefixes))
            rows.append([f"M{next_id:02d}", path, str(number), kind, old.strip(), new.strip(), run])
            next_id += 1

    with open(TABLE, "w") as handle:
        handle.write(NOTE)
        handle.writelines(dropped)
        handle.writelines(survivors)
        handle.write(HEADER)
        for row in existing + rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(rows)} rows added to {TABLE}")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py
# Draws one-line RTL faults into the mutant table
# ============================================================================

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

# ============================================================================
# Fixed settings
# ============================================================================

TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test", "waiver"]

# A file belongs to the first unit here whose testbench lists it
UNIT_ORDER = [
    "zf_rx_align",
    "zf_rx_map",
    "zf_sched",
    "zf_inner",
    "zf_outer",
    "zf_xupd",
    "zf_bufctl",
    "zf_rx_out",
    "zf_tx",
    "zf_regs",
]

# Units without a testbench of their own are checked by this top-level scenario
TOP_TEST = "dv/tests/apb_first_cycle"

# The top level is integration only and has no unit share
EXCLUDED_FILES = {"rtl/zf_top.sv"}

CLASSES = ["control", "datapath"]
PER_CLASS = 15
PER_UNIT_CLASS = 2

OPERATORS = [
    "invert_condition",
    "swap_and_or",
    "xor_to_or",
    "swap_bit_and_or",
    "relational",
    "plus_minus",
    "constant_off_by_one",
    "bit_index",
    "stuck_at",
]

CONTROL_NAME = re.compile(
    r"valid|state|count|cnt|enable|_en$|_en_|^en_|ready|busy|done|start|last|first"
    r"|lock|sof|push|pop|hit|ptr|pointer|wr_|rd_|_wr|_rd|addr|index|slot|phase|run"
    r"|admit|frame|half|iter|flag|sel|stop|cut|defer|pend|live|full|empty|req|grant"
    r"|commit|discard|clear|credit|budget|kill|active|accept|stall|issue|round|cycle"
    r"|evt|event|drop|step|any|err|match|miss|ok$|_ok|found|hold|wait|go$"
)

# Scalar nets and variables, which count as control wherever they are assigned
SCALAR = re.compile(r"^\s*(input|output)?\s*(logic|wire|reg|bit)\s+([A-Za-z_]\w*)\s*[,;)]")

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|genvar|input|output|inout|localparam|parameter"
    r"|typedef|function|endfunction|task|endtask|module|endmodule|import|package"
    r"|endpackage|struct|enum|always_ff|always_comb|always|initial|for|case|unique"
    r"|priority|default|generate|endgenerate|begin|end(?!\s+else\s+if)|else\s+begin|endcase)\b"
)
TYPED_DECLARATION = re.compile(r"^\w+_t\b(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*[;,=]")
ASSIGNMENT = re.compile(r"^(assign\s+)?([A-Za-z_][\w.]*)(\s*\[[^\]]*\])*\s*(<=|=|\^=|\|=|&=)\s*(.*)$")

# ============================================================================
# Reproducible shuffle
# ============================================================================


def random_source(seed, tag, size=1 << 16):
    """Byte stream from SHA-256 in counter mode, keyed by seed and tag."""
    out = bytearray()
    counter = 0
    while len(out) < size:
        out += hashlib.sha256(f"{seed}:{tag}:{counter}".encode()).digest()
        counter += 1
    return bytes(out)


def shuffle(items, seed, tag):
    """Order items with shuf, fed a fixed random source."""
    if not items:
        return []
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "source")
        with open(source, "wb") as handle:
            handle.write(random_source(seed, tag))
        text = "".join(f"{i}\n" for i in range(len(items)))
        result = subprocess.run(
            ["shuf", f"--random-source={source}"],
            input=text,
            capture_output=True,
            text=True,
            check=True,
        )
    return [items[int(index)] for index in result.stdout.split()]


# ============================================================================
# Source reading
# ============================================================================


def git_text(revision, path):
    return subprocess.run(
        ["git", "show", f"{revision}:{path}"], capture_output=True, text=True, check=True
    ).stdout


def git_files(revision):
    listing = subprocess.run(
        ["git", "ls-tree", "-r", "--name-only", revision, "rtl/", "dv/unit/"],
        capture_output=True,
        text=True,
        check=True,
    ).stdout
    return listing.split()


def unit_lists(revision, files):
    lists = {}
    for unit in UNIT_ORDER:
        path = f"dv/unit/{unit}/files.f"
        if path in files:
            lists[unit] = set(git_text(revision, path).split())
    return lists


def file_unit(path, lists):
    for unit in UNIT_ORDER:
        if path in lists.get(unit, ()):
            return unit, f"dv/unit/{unit}"
    stem = os.path.splitext(os.path.basename(path))[0]
    if stem in UNIT_ORDER:
        return stem, TOP_TEST
    sys.exit(f"error: {path} belongs to no unit")


# ============================================================================
# Line classification
# ============================================================================


def code_lines(text):
    """Yield (number, line) for lines of logic outside headers and assertions."""
    in_header = False
    skip_depth = 0
    for number, line in enumerate(text.splitlines(), 1):
        stripped = line.strip()
        if stripped.startswith("`ifndef SYNTHESIS") or (skip_depth and stripped.startswith("`if")):
            skip_depth += 1
            continue
        if skip_depth:
            if stripped.startswith("`endif"):
                skip_depth -= 1
            continue
        if stripped.startswith("module "):
            in_header = True
            continue
        if in_header:
            if stripped == ");":
                in_header = False
            continue
        code = stripped.split("//")[0].strip()
        if not code or code.startswith("`"):
            continue
        if DECLARATION.match(code) or TYPED_DECLARATION.match(code):
            continue
        if "i_rst_n" in code or "$" in code or "assert" in code:
            continue
        yield number, line


def condition_span(line):
    """Start and end of the condition in 'if (...)' when it closes on this line."""
    match = re.search(r"\bif \(", line)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for position in range(start, len(line)):
        depth += line[position] == "("
        depth -= line[position] == ")"
        if depth == 0:
            return start, position
    return None


def scalars(text):
    return {match.group(3) for match in map(SCALAR.match, text.splitlines()) if match}


def line_class(code, scalar_names):
    if re.match(r"^(end\s+)?(else\s+)?if \(", code):
        return "control"
    port = re.match(r"^\.(\w+)\(", code)
    if port:
        return "control" if CONTROL_NAME.search(port.group(1).lower()) else "datapath"
    assignment = ASSIGNMENT.match(code)
    if assignment:
        name = assignment.group(2)
        if name in scalar_names or CONTROL_NAME.search(name.lower()):
            return "control"
        return "datapath"
    return None


# ============================================================================
# Mutation sites
# ============================================================================


def replace_at(line, start, end, text):
    return line[:start] + text + line[end:]


def spaced(line, token, replacement, operator):
    sites = []
    for match in re.finditer(re.escape(f" {token} "), line):
        sites.append((operator, replace_at(line, match.start(), match.end(), f" {replacement} ")))
    return sites


def mutation_sites(line, kind):
    """Every (operator, new line) for a line, in the fixed operator order."""
    code = line.split("//")[0].rstrip()
    sites = []

    # invert_condition
    span = condition_span(code)
    if span:
        start, end = span
        inner = code[start + 1 : end]
        sites.append(("invert_condition", replace_at(code, start, end + 1, f"(!({inner}))")))

    # swap_and_or
    sites += spaced(code, "&&", "||", "swap_and_or")
    sites += spaced(code, "||", "&&", "swap_and_or")

    # xor_to_or
    sites += spaced(code, "^", "|", "xor_to_or")
    sites += spaced(code, "^=", "|=", "xor_to_or")

    # swap_bit_and_or
    sites += spaced(code, "&", "|", "swap_bit_and_or")
    sites += spaced(code, "|", "&", "swap_bit_and_or")

    # relational
    for token, replacement in (("==", "!="), ("!=", "=="), ("<", "<="), (">", ">="), (">=", ">")):
        sites += spaced(code, token, replacement, "relational")

    # plus_minus
    sites += spaced(code, "+", "-", "plus_minus")
    sites += spaced(code, "-", "+", "plus_minus")

    # constant_off_by_one: decimal constants outside bit selects, and single-bit constants
    depth = 0
    for position, char in enumerate(code):
        depth += char == "["
        depth -= char == "]"
        if depth or not char.isdigit():
            continue
        if position and (code[position - 1].isalnum() or code[position - 1] in "_'$."):
            continue
        match = re.match(r"\d+", code[position:])
        end = position + match.end()
        if end < len(code) and code[end] in "'_.":
            continue
        value = int(match.group())
        sites.append(
            ("constant_off_by_one", replace_at(code, position, end, str(value + 1)))
        )
    for match in re.finditer(r"1'b([01])", code):
        flipped = "1'b1" if match.group(1) == "0" else "1'b0"
        sites.append(("constant_off_by_one", replace_at(code, match.start(), match.end(), flipped)))

    # bit_index
    for match in re.finditer(r"\[(\d+)\]", code):
        value = int(match.group(1))
        other = value - 1 if value else value + 1
        sites.append(("bit_index", replace_at(code, match.start(), match.end(), f"[{other}]")))

    # stuck_at: control assignments only, whole statement on this line
    assignment = ASSIGNMENT.match(code.strip())
    if kind == "control" and assignment and code.endswith(";"):
        value = assignment.group(5)[:-1].strip()
        if value and not re.fullmatch(r"'[01]|\d*'[bdh][0-9a-fA-F]+", value):
            prefix = code[: code.rindex(value)]
            for constant in ("'0", "'1"):
                sites.append(("stuck_at", prefix + constant + ";"))

    return [(operator, new) for operator, new in sites if new != code]


# ============================================================================
# Table
# ============================================================================


def read_table(path):
    header = []
    rows = []
    if not os.path.exists(path):
        return header, rows
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("#") or not line:
                header.append(line)
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return header, rows


def write_table(path, header, rows):
    with open(path, "w") as handle:
        for line in header:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def table_header(seed, revision):
    return [
        "# " + "=" * 76,
        "# mutants.tsv",
        "# Deliberate test bugs, one line each",
        "# " + "=" * 76,
        "#",
        "# Every row is a fault planted on purpose to check that its test fails.",
        "# The runner applies it to a copy of the repository under build/mutants/,",
        "# never to rtl/. Rows are only added by later draws. A row is removed only",
        "# when the mutant does not build or its line is gone from the RTL. The",
        "# waiver column holds the reason for a survivor that is accepted.",
        "#",
        f"# Draw: seed {seed}, revision {revision}",
    ]


# ============================================================================
# Draw
# ============================================================================


def changed_files(since, revision):
    listing = subprocess.run(
        ["git", "diff", "--name-only", since, revision, "--", "rtl/"],
        capture_output=True,
        text=True,
        check=True,
    ).stdout
    return set(listing.split())


def candidates(revision, taken, only=None):
    files = git_files(revision)
    lists = unit_lists(revision, files)
    pool = {kind: [] for kind in CLASSES}
    for path in sorted(files):
        if not re.fullmatch(r"rtl/zf_\w+\.sv", path) or path.endswith("_pkg.sv"):
            continue
        if path in EXCLUDED_FILES or (only is not None and path not in only):
            continue
        unit, test = file_unit(path, lists)
        text = git_text(revision, path)
        scalar_names = scalars(text)
        for number, line in code_lines(text):
            code = line.split("//")[0].strip()
            kind = line_class(code, scalar_names)
            if kind is None or (path, code) in taken:
                continue
            if mutation_sites(line, kind):
                pool[kind].append((path, number, line, unit, test))
    return pool


def draw(pool, seed, count_per_class, unit_counts):
    chosen = []
    for kind in CLASSES:
        picked = 0
        for path, number, line, unit, test in shuffle(pool[kind], seed, kind):
            if picked == count_per_class:
                break
            if unit_counts.get((unit, kind), 0) >= PER_UNIT_CLASS:
                continue
            operator, new = shuffle(mutation_sites(line, kind), seed, f"{path}:{number}")[0]
            indent = len(line) - len(line.lstrip())
            chosen.append(
                {
                    "file": path,
                    "line": number,
                    "unit": unit,
                    "class": kind,
                    "operator": operator,
                    "old": line.split("//")[0].strip(),
                    "new": new[indent:].strip(),
                    "test": test,
                    "waiver": "",
                }
            )
            unit_counts[(unit, kind)] = unit_counts.get((unit, kind), 0) + 1
            picked += 1
        if picked < count_per_class:
            sys.exit(f"error: only {picked} {kind} lines could be drawn")
    return chosen


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants")
    parser.add_argument("--seed", default="1", help="seed of this draw")
    parser.add_argument("--revision", default="HEAD", help="git revision to draw from")
    parser.add_argument("--table", default=TABLE)
    parser.add_argument(
        "--add", type=int, default=0, help="append this many rows per class to an existing table"
    )
    parser.add_argument(
        "--since", help="draw only from RTL files that changed after this git revision"
    )
    args = parser.parse_args()

    revision = subprocess.run(
        ["git", "rev-parse", args.revision], capture_output=True, text=True, check=True
    ).stdout.strip()
    header, rows = read_table(args.table)

    if rows and not args.add:
        sys.exit(f"error: {args.table} already holds a draw; use --add with a new seed")
    if args.add and any(f"seed {args.seed}," in line for line in header):
        sys.exit(f"error: seed {args.seed} was drawn before")

    taken = {(row["file"], row["old"]) for row in rows}
    unit_counts = {}
    if args.add:
        per_class = args.add
    else:
        per_class = PER_CLASS
        header = table_header(args.seed, revision)

    only = None
    scope = ""
    if args.since:
        since = subprocess.run(
            ["git", "rev-parse", args.since], capture_output=True, text=True, check=True
        ).stdout.strip()
        only = changed_files(since, revision)
        scope = f", files changed since {since}"

    chosen = draw(candidates(revision, taken, only), args.seed, per_class, unit_counts)

    if args.add:
        header.append(f"# Draw: seed {args.seed}, revision {revision}{scope}")
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for row in chosen:
        row["id"] = f"m{next_id:02d}"
        next_id += 1
    write_table(args.table, header, rows + chosen)
    print(f"{len(chosen)} rows drawn into {args.table}")


if __name__ == "__main__":
    main()

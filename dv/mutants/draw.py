#!/usr/bin/env python3
import argparse
import functools
import pathlib
import re
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
TOTAL = 30

# UNITS
UNITS = {
    "prim": ["agd_fifo", "agd_skid", "agd_ram_1p", "agd_ram_1r1w", "agd_sync", "agd_rst_sync"],
    "codec": ["agd_crc_core", "agd_crc_gen", "agd_crc_chk", "agd_scrambler", "agd_prbs_chk"],
    "replay": ["agd_replay*"],
    "packer": ["agd_packer*", "agd_str_port", "agd_coh_port"],
    "align": ["agd_lane_dist", "agd_lane_map", "agd_deskew*"],
    "unpack": ["agd_unpacker*", "agd_credit"],
    "sideband": ["agd_sideband*"],
    "link_mgr": ["agd_link_mgr*"],
    "regs": ["agd_regs*", "agd_status"],
    "reconfig": ["agd_reconfig*", "agd_remote*"],
    "axi_sub": ["agd_axi_sub*"],
    "axi_mgr": ["agd_axi_mgr*"],
}

# Default catching test of each unit, changed by hand in the table where another fits better
DEFAULT_TEST = {
    "prim": "prim:fifo_random:1",
    "codec": "codec:crc_chk_x32:1",
    "replay": "replay:random_mix:1",
    "packer": "packer:random:1",
    "align": "align:loop:1",
    "unpack": "unpack:random:1",
    "sideband": "sideband:random_mix:1",
    "link_mgr": "link_mgr:reset_random:1",
    "regs": "regs:access:1",
    "reconfig": "reconfig:under_load:1",
    "axi_sub": "axi_sub:random:1",
    "axi_mgr": "axi_mgr:random:1",
}

# Vectors named for one of these are control as well as every one-bit signal and every enum
CONTROL_WORDS = {
    "valid", "ready", "state", "en", "enable", "lock", "locked", "req", "grant", "ack", "pending",
    "hold", "active", "sel", "phase", "mode",
}
SIGNAL = re.compile(r"^(?:(?:input|output|inout)\s+)?(logic|bit|wire|reg|[\w:]+_[te])\s+"
                    r"(?:signed\s+)?((?:\[[^\]]*\]\s*)*)(\w+)\s*((?:\[[^\]]*\]\s*)*)[;,]?$")
DECLARATION = re.compile(
    r"^(logic|bit|int|integer|wire|reg|genvar|localparam|parameter|typedef|input|output|inout|"
    r"import|function|endfunction|task|endtask|module|endmodule|\w+_[te]\b|\w+::\w+_[te]\b)")
SKIP = re.compile(r"^(for\b|end\b(?!\s+else\s+if)|endcase\b|begin\b|default\s*:\s*;|\.|\)|\w+\s*#\s*\(|`)")
ASSIGNMENT = re.compile(r"^(assign\s+)?([\w.]+(\[[^\]]*\])*(\.\w+)*)\s*(<=|=)(?!=)\s*")
LABEL = re.compile(r"^[\w:']+\s*:\s*(?![:])")


# FAULT OPERATORS
def outside_brackets(text, position):
    return text[:position].count("[") == text[:position].count("]")


def first_match(region, pattern, replacement, bracketed=False):
    for match in re.finditer(pattern, region):
        if outside_brackets(region, match.start()) != bracketed:
            new = replacement(match) if callable(replacement) else replacement
            return region[:match.start()] + new + region[match.end():]
    return None


def op_invert(region):
    match = re.match(r"^(.*?\bif\s*)\((.*)\)(\s*(begin)?.*)$", region)
    if match and match.group(2).count("(") == match.group(2).count(")") and "if" not in match.group(3):
        return f"{match.group(1)}(!({match.group(2)})){match.group(3)}"
    return first_match(region, r"!(?!=)", "")


def op_equality(region):
    return first_match(region, r"(?<![=!<>])(==|!=)(?!=)",
                       lambda m: "!=" if m.group(1) == "==" else "==")


def op_compare(region):
    return first_match(region, r"(?<![<>=!])(<=|>=|<|>)(?![<>=])",
                       lambda m: {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[m.group(1)])


def op_and_or(region):
    return first_match(region, r"(&&|\|\||(?<![&|])&(?![&])|(?<![|])\|(?![|\->=]))",
                       lambda m: {"&&": "||", "||": "&&", "&": "|", "|": "&"}[m.group(1)])


def op_plus_minus(region):
    return first_match(region, r"(?<![+\-])([+\-])(?![+\-:=>])",
                       lambda m: "-" if m.group(1) == "+" else "+")


def op_xor(region):
    return first_match(region, r"(?<![~])\^(?![~])", "~^")


def op_constant(region):
    swap = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0", "'(0)": "'(1)", "'(1)": "'(0)"}
    return first_match(region, r"(1'b[01]|(?<![\w'])'[01](?!\w)|'\([01]\))",
                       lambda m: swap[m.group(1)])


def op_index(region):
    return first_match(region, r"\[([1-9][0-9]*)\]", lambda m: f"[{int(m.group(1)) - 1}]",
                       bracketed=False)


OPERATORS = {
    "invert-condition": op_invert,
    "swap-eq-ne": op_equality,
    "swap-lt-le": op_compare,
    "swap-and-or": op_and_or,
    "swap-plus-minus": op_plus_minus,
    "xor-to-xnor": op_xor,
    "swap-constant": op_constant,
    "index-minus-one": op_index,
}


# ELIGIBLE LINES
def strip_comment(text):
    return re.sub(r"//.*", "", text).rstrip()


def classify(target, signals):
    base = re.match(r"\w+", target).group(0)
    kind, packed, unpacked = signals.get(base, ("", "", ""))
    if kind.endswith("_e") or kind in ("logic", "bit") and not packed and not unpacked \
            and target == base:
        return "control"
    words = [word for word in re.split(r"[_.]+", re.sub(r"\[[^\]]*\]", "", target.lower()))]
    words = [word for word in words if word not in ("q", "d", "next")]
    return "control" if words and words[-1] in CONTROL_WORDS else "data"


def signal_table(lines):
    """Type and dimensions of every signal declared in a file."""
    signals = {}
    for raw in lines:
        match = SIGNAL.match(strip_comment(raw).strip())
        if match:
            signals[match.group(3)] = (match.group(1), match.group(2), match.group(4))
    return signals


def condition_end(code):
    """End of the condition of an if line, or of the line when it goes on to the next."""
    opening = code.find("(")
    depth = 0
    for position in range(opening, len(code)):
        depth += {"(": 1, ")": -1}.get(code[position], 0)
        if depth == 0:
            return position + 1
    return len(code)


def scan(path):
    """Yield (line number, line, kind, region, reset) for every line of logic."""
    depth_pp = 0
    in_header = False
    in_reset = False
    statement_kind = None
    lines = path.read_text().splitlines()
    signals = signal_table(lines)
    for number, raw in enumerate(lines, 1):
        code = strip_comment(raw).strip()
        if re.match(r"`(ifdef|ifndef)\b", code):
            depth_pp += 1
            continue
        if code.startswith("`endif"):
            depth_pp -= 1
            continue
        if depth_pp or not code:
            continue
        if code.startswith("module "):
            in_header = True
        if in_header:
            in_header = not code.endswith(");")
            continue

        # Reset branch of an always_ff
        if re.match(r"^if\s*\(\s*!rst_n\s*\)", code):
            in_reset = True
            continue
        if in_reset and re.match(r"^end\b.*\belse\b", code) or code.startswith("always"):
            in_reset = False

        continued = statement_kind is not None
        region = (0, len(code))
        if continued:
            kind = statement_kind
        else:
            if DECLARATION.match(code) or SKIP.match(code) or re.search(r"begin\s*:\s*g_", code):
                continue
            is_condition = re.match(r"^(end\s+)?(else\s+)?(if|unique case|case)\b", code)
            body = code if is_condition else LABEL.sub("", code)
            assignment = ASSIGNMENT.match(body)
            if is_condition:
                kind = "control"
                if is_condition.group(3) == "if":
                    region = (0, condition_end(code))
            elif assignment:
                kind = classify(assignment.group(2), signals)
                region = (len(code) - len(body) + assignment.end(), len(code))
            else:
                continue
        balanced = code.count("(") == code.count(")")
        if code.endswith((";", "begin")) or re.search(r"\bbegin\s*:\s*\w+$", code):
            statement_kind = None
        elif not continued and code.startswith(("if", "else", "end", "unique", "case")) and balanced:
            statement_kind = None
        else:
            statement_kind = kind
        yield number, raw.strip(), kind, region, in_reset


def mutations(line, region, reset):
    """Applicable operators on one line, in the fixed order, with the mutated line."""
    start, end = region
    found = []
    for name, operator in OPERATORS.items():
        new_region = operator(line[start:end])
        if new_region is not None and new_region != line[start:end]:
            found.append(("reset-value" if reset and name == "swap-constant" else name,
                          line[:start] + new_region + line[end:]))
    return found


# DRAW
def shuffled(items, key):
    """Shuffle with shuf and a fixed random source so that every draw repeats."""
    result = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {key})"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.splitlines()


def unit_of(module):
    """Unit whose patterns hold a module."""
    for unit, patterns in UNITS.items():
        if any(pathlib.Path(module).match(pattern) for pattern in patterns):
            return unit
    raise SystemExit(f"{module} is in no unit")


def unit_files(patterns):
    files = []
    for pattern in patterns:
        files += sorted(pathlib.Path("rtl").glob(pattern + ".sv"))
    return files


def quotas(weights, total):
    """Largest remainder split of total over the units by weight."""
    whole = sum(weights.values())
    exact = {unit: total * weight / whole for unit, weight in weights.items()}
    share = {unit: int(value) for unit, value in exact.items()}
    for unit in sorted(exact, key=lambda u: share[u] - exact[u])[:total - sum(share.values())]:
        share[unit] += 1
    return share


@functools.lru_cache(maxsize=None)
def git_show(commit, path):
    """Text of a file at a commit, or None where the commit does not hold it."""
    result = subprocess.run(["git", "show", f"{commit}:{path}"], capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


@functools.lru_cache(maxsize=None)
def table_at(commit):
    """Rows of the table at a commit by id, each a list of its fields."""
    rows = {}
    for row in (git_show(commit, str(TABLE)) or "").splitlines():
        fields = row.split("\t")
        if row and not row.startswith("#") and fields[0] != "id":
            rows[fields[0]] = fields
    return rows


def stripped_lines(text):
    return [line.strip() for line in text.splitlines()]


def committed_pin(fields, commits):
    """Commit, line and file lines of the row's committed revision: the newest commit whose table
    holds the row with the same file and old text, on a line of that file holding the text."""
    for commit in commits:
        pinned = table_at(commit).get(fields[0])
        if pinned is None or (pinned[2], pinned[6]) != (fields[2], fields[6]):
            return None, None, None
        text = git_show(commit, fields[2])
        line = int(pinned[3])
        if text is not None and stripped_lines(text)[line - 1:line] == [fields[6]]:
            return commit, line, stripped_lines(text)
    return None, None, None


@functools.lru_cache(maxsize=None)
def lcs_table(first, second):
    """Length of the longest common subsequence of every pair of prefixes."""
    table = [[0] * (len(second) + 1)]
    for item in first:
        above = table[-1]
        row = [0]
        for column, other in enumerate(second):
            row.append(above[column] + 1 if item == other else max(above[column + 1], row[column]))
        table.append(row)
    return table


def partners(old_lines, old_index, lines):
    """Lines that a line of the old file meets in the longest common subsequences of the two
    files, and None as well where one of them leaves it out."""
    forward = lcs_table(tuple(old_lines), tuple(lines))
    backward = lcs_table(tuple(reversed(old_lines)), tuple(reversed(lines)))
    total = forward[-1][-1]
    after = len(old_lines) - old_index - 1
    found = [index for index, other in enumerate(lines) if other == old_lines[old_index] and
             forward[old_index][index] + 1 + backward[after][len(lines) - index - 1] == total]
    if any(forward[old_index][split] + backward[after][len(lines) - split] == total
           for split in range(len(lines) + 1)):
        found.append(None)
    return found


def repin():
    """Follow rows whose line moved. A row stays where its line alone holds the old text. Any
    other row goes where its line at the row's committed revision went, which must be the same
    line in every longest common subsequence of the file then and now."""
    commits = subprocess.run(["git", "log", "--format=%H", "--", str(TABLE)], capture_output=True,
                             text=True, check=True).stdout.split()
    rows = []
    problems = []
    for row in TABLE.read_text().splitlines():
        fields = row.split("\t")
        rows.append(fields)
        if not row or row.startswith("#") or fields[0] == "id":
            continue
        lines = stripped_lines(pathlib.Path(fields[2]).read_text())
        line = int(fields[3])
        found = [index for index, other in enumerate(lines) if other == fields[6]]
        if found == [line - 1]:
            continue
        if not found:
            problems.append(f"{fields[0]}: the old text is on no line of {fields[2]}")
            continue

        commit, old_line, old_lines = committed_pin(fields, commits)
        if old_lines is None:
            problems.append(f"{fields[0]}: no commit holds the row on a line of {fields[2]} with "
                            f"its old text")
            continue
        found = [old_line - 1] if old_lines == lines else partners(old_lines, old_line - 1, lines)
        if found in ([], [None]):
            problems.append(f"{fields[0]}: line {old_line} of {fields[2]} was changed or removed "
                            f"since {commit[:10]}")
            continue
        if len(found) > 1:
            places = ", ".join("removed" if index is None else str(index + 1) for index in found)
            problems.append(f"{fields[0]}: line {old_line} of {fields[2]} at {commit[:10]} can be "
                            f"taken as {places} now")
            continue
        if found[0] != line - 1:
            print(f"{fields[0]}: line {line} moved to {found[0] + 1}", file=sys.stderr)
            fields[3] = str(found[0] + 1)

    # The table is written only when every row is placed
    if problems:
        for problem in problems:
            print(problem, file=sys.stderr)
        raise SystemExit(f"{len(problems)} rows could not be repinned, the table is unchanged")
    TABLE.write_text("\n".join("\t".join(fields) for fields in rows) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--add", type=int, default=0, help="rows to add to the current table")
    parser.add_argument("--repin", action="store_true", help="update the lines of moved rows")
    parser.add_argument("--units", nargs="+", default=[],
                        help="draw only these units' share of the total, for units built later")
    parser.add_argument("--modules", nargs="+", default=[],
                        help="draw one control and one data row in each of these modules")
    args = parser.parse_args()
    if args.repin:
        return repin()

    taken = set()
    next_id = 1
    if args.add or args.units or args.modules:
        for row in TABLE.read_text().splitlines():
            fields = row.split("\t")
            if row.startswith("#") or fields[0] == "id":
                continue
            taken.add((fields[2], fields[6]))
            next_id = max(next_id, int(fields[0][1:]) + 1)

    # One control and one data line per module. The order of a module's lines is keyed by the
    # first id of the draw, so that a later draw of the same module does not repeat it.
    if args.modules:
        rows = []
        for module in args.modules:
            path = pathlib.Path("rtl") / f"{module}.sv"
            pool = {"control": [], "data": []}
            for number, line, kind, region, reset in scan(path):
                if mutations(line, region, reset) and (str(path), line) not in taken:
                    pool[kind].append(f"{path}:{number}")
            for kind in ("control", "data"):
                if not pool[kind]:
                    print(f"{module}: no {kind} line left", file=sys.stderr)
                    continue
                site = shuffled(pool[kind], f"agd-{module}-{kind}-m{next_id}")[0]
                rows.append((unit_of(module), kind, site))
        return print_rows(rows, next_id)

    pools = {}
    logic_lines = {}
    for unit, patterns in UNITS.items():
        pools[unit] = {"control": [], "data": []}
        logic_lines[unit] = 0
        for path in unit_files(patterns):
            for number, line, kind, region, reset in scan(path):
                logic_lines[unit] += 1
                if mutations(line, region, reset) and (str(path), line) not in taken:
                    pools[unit][kind].append(f"{path}:{number}")
    share = quotas({unit: count for unit, count in logic_lines.items() if count},
                   args.add or TOTAL)
    if args.units:
        share = {unit: count for unit, count in share.items() if unit in args.units}

    # Half control, half data: odd shares give their extra row to each kind in turn
    rows = []
    extra_kind = "control"
    for unit in UNITS:
        count = share.get(unit, 0)
        control = count // 2
        if count % 2:
            control += extra_kind == "control"
            extra_kind = "data" if extra_kind == "control" else "control"
        for kind, wanted in (("control", control), ("data", count - control)):
            for site in shuffled(pools[unit][kind], f"agd-{unit}-{kind}")[:wanted]:
                rows.append((unit, kind, site))

    if not args.add and not args.units:
        print("# Deliberate faults for mutation testing. Every row is a bug put into a copy of "
              "rtl/ on purpose, never into the design.")
        print("\t".join(["id", "unit", "file", "line", "kind", "operator", "old", "new", "test",
                         "status"]))
    print_rows(rows, next_id)


def print_rows(rows, next_id):
    for unit, kind, site in rows:
        file, number = site.rsplit(":", 1)
        line, region, reset = next((text, span, in_reset)
                                   for n, text, _, span, in_reset in scan(pathlib.Path(file))
                                   if n == int(number))
        options = mutations(line, region, reset)
        chosen = shuffled([name for name, _ in options], f"agd-m{next_id}")[0]
        new = dict(options)[chosen]
        print("\t".join([f"m{next_id:02d}", unit, file, number, kind, chosen, line, new,
                         DEFAULT_TEST[unit], "pending"]))
        next_id += 1


if __name__ == "__main__":
    sys.exit(main())

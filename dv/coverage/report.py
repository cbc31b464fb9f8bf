#!/usr/bin/env python3
import argparse
import fnmatch
import glob
import os
import re
import shlex
import subprocess
import sys

TARGET = 90.0


def fail(message):
    print(f"coverage error: {message}")
    sys.exit(1)


# INPUTS
def rtl_files(path):
    files = []
    with open(path) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line:
                files.append(line)
    return files


def passing_tests(build, benches):
    results = os.path.join(build, "test_results.txt")
    if not os.path.exists(results):
        fail(f"{results} is missing, so make test has not run")
    tests = []
    with open(results) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2 and fields[0] == "PASS":
                bench = fields[1].split(":")[0]
                if (not benches or bench in benches) and fields[1] not in tests:
                    tests.append(fields[1])
    if not tests:
        fail(f"no passing test in {results}")
    return tests


def data_files(build, tests):
    files = []
    for entry in tests:
        bench, test, seed = entry.split(":")
        stem = os.path.join(build, bench, "logs", f"{test}_{seed}")
        found = glob.glob(stem + ".dat") + sorted(glob.glob(stem + ".*.dat"))
        if not found:
            fail(f"{entry} passed but wrote no coverage data ({stem}.dat)")
        files += found
    return files


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            end = line.rfind("'")
            fields = {}
            for part in line[3:end].split("\x01"):
                if "\x02" in part:
                    key, value = part.split("\x02", 1)
                    fields[key] = value
            try:
                count = int(line[end + 1:])
            except ValueError:
                fail(f"unparsable count in {path}: {line.strip()}")
            if "f" not in fields or "l" not in fields or "t" not in fields:
                fail(f"unparsable point in {path}: {line.strip()}")
            fields["count"] = count
            points.append(fields)
    if not points:
        fail(f"{path} holds no coverage points")
    return points


def line_ranges(text):
    lines = set()
    for item in text.split(","):
        if "-" in item:
            first, last = item.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif item:
            lines.add(int(item))
    return lines


# EXCLUSIONS
def read_exclusions(path, files):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            try:
                fields = shlex.split(line)
            except ValueError as error:
                fail(f"{path}:{number}: {error}")
            if len(fields) < 4 or fields[1] not in ("from", "line", "function"):
                fail(f"{path}:{number}: expected <file glob> from|line|function <text> <reason>")
            rules.append({"where": f"{path}:{number}", "glob": fields[0], "kind": fields[1],
                          "text": fields[2], "reason": " ".join(fields[3:]), "lines": {}})

    sources = {}
    for name in files:
        with open(name) as handle:
            sources[name] = handle.read().splitlines()
    for rule in rules:
        for name in files:
            if not fnmatch.fnmatch(name, rule["glob"]):
                continue
            if rule["kind"] == "function":
                pattern = re.compile(r"\bfunction\b.*\b" + re.escape(rule["text"]) + r"\s*\(")
                hits = [index + 1 for index, text in enumerate(sources[name]) if pattern.search(text)]
            else:
                hits = [index + 1 for index, text in enumerate(sources[name]) if rule["text"] in text]
            if not hits:
                continue
            if rule["kind"] == "from":
                rule["lines"][name] = set(range(hits[0], len(sources[name]) + 1))
            elif rule["kind"] == "function":
                lines = set()
                for first in hits:
                    last = first
                    while last < len(sources[name]) and "endfunction" not in sources[name][last - 1]:
                        last += 1
                    lines |= set(range(first, last + 1))
                rule["lines"][name] = lines
            else:
                rule["lines"][name] = set(hits)
        if not rule["lines"]:
            fail(f"{rule['where']}: '{rule['text']}' matches no line of {rule['glob']}")
    return rules


# COVER POINT LIST
def cover_points(path):
    with open(path) as handle:
        text = handle.read()
    labels = {}
    for module, body in re.findall(r"^module\s+(\w+)(.*?)^endmodule", text, re.S | re.M):
        labels[module] = re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", body, re.M)
    expected = []
    for module in re.findall(r"^bind\s+\w+\s+(\w+)", text, re.M):
        if module not in labels:
            fail(f"{path}: bind of unknown module {module}")
        expected += [cover_name(module, label) for label in labels[module] if cover_name(module, label) not in expected]
    if not expected:
        fail(f"{path} declares no cover point")
    return expected


# Verilator merges the points of one module line over its instances, so a point is named by
# its module and label. A parameterized module carries a suffix after a double underscore.
def cover_name(module, label):
    return f"{module.removeprefix('agd_cover_')}.{label}"


# REPORT
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    if total == 0:
        return f"{'-':>20}"
    return f"{hit:>6}/{total:<6}{percent(hit, total):6.1f}%"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--bench", action="append", default=[])
    parser.add_argument("--strict", action="store_true")
    args = parser.parse_args()

    files = rtl_files(args.rtl)
    rules = read_exclusions(args.exclusions, files)
    expected = cover_points(args.points)
    tests = passing_tests(args.build, args.bench)
    inputs = data_files(args.build, tests)

    # Merge with the standard tool, then annotate the sources for reading the misses
    out = os.path.join(args.build, "coverage")
    os.makedirs(out, exist_ok=True)
    merged = os.path.join(out, "merged.dat")
    for command in (["verilator_coverage", "--write", merged] + inputs,
                    ["verilator_coverage", "--annotate", os.path.join(out, "annotated"), merged]):
        try:
            result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        except OSError as error:
            fail(f"cannot run {command[0]}: {error}")
        if result.returncode != 0:
            fail(f"{command[0]} {command[1]} failed:\n{result.stdout}")

    excluded = {name: set() for name in files}
    for rule in rules:
        for name, lines in rule["lines"].items():
            excluded[name] |= lines

    # Points are summed over instances, configurations and tests
    line_hits = {name: {} for name in files}
    branches = {name: {} for name in files}
    covers = {name: 0 for name in expected}
    dropped = {"line": 0, "branch": 0}
    for point in read_points(merged):
        name, kind, count = point["f"], point["t"], point["count"]
        if kind == "user" and name.endswith(os.path.basename(args.points)):
            module = point.get("page", "").removeprefix("v_user/").split("__")[0]
            key = cover_name(module, point.get("o", ""))
            if key not in covers:
                fail(f"cover point {key} at {point.get('h')} is not in {args.points}")
            covers[key] += count
            continue
        if name not in line_hits:
            continue
        line = int(point["l"])
        if kind == "line":
            lines = line_ranges(point.get("S", str(line))) - excluded[name]
            if not lines:
                dropped["line"] += 1
            for number in lines:
                line_hits[name][number] = line_hits[name].get(number, 0) + count
        elif kind == "branch":
            if line in excluded[name]:
                dropped["branch"] += 1
                continue
            key = (line, point.get("n", ""), point.get("o", ""))
            branches[name][key] = branches[name].get(key, 0) + count

    report = [f"coverage of {len(tests)} passing tests ({len(inputs)} data files)", ""]
    report.append(f"{'file':34} {'lines':>20} {'branches':>20}")
    totals = [0, 0, 0, 0]
    empty = []
    for name in files:
        lines = line_hits[name]
        arms = branches[name]
        figures = [sum(1 for c in lines.values() if c), len(lines), sum(1 for c in arms.values() if c), len(arms)]
        totals = [a + b for a, b in zip(totals, figures)]
        if figures[1] + figures[3] == 0:
            empty.append(name)
        report.append(f"{name:34} {figure(figures[0], figures[1])} {figure(figures[2], figures[3])}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    report.append(f"{'total':34} {figure(totals[0], totals[1])} {figure(totals[2], totals[3])}")
    report.append("")
    report.append(f"excluded by {args.exclusions}: {dropped['line']} line points, {dropped['branch']} branch points")
    if empty:
        report.append(f"no points in the data, so not in the total: {' '.join(empty)}")

    hit = [name for name in expected if covers[name] > 0]
    report.append("")
    report.append(f"cover points: {len(hit)} of {len(expected)} hit")
    for name in expected:
        state = "hit" if covers[name] > 0 else "NOT HIT"
        report.append(f"  {state:8} {name:44} {covers[name]}")

    misses = []
    if line_total < TARGET:
        misses.append(f"lines {line_total:.1f}%")
    if branch_total < TARGET:
        misses.append(f"branches {branch_total:.1f}%")
    report.append("")
    scope = f", over the {len(files) - len(empty)} files with points" if empty else ""
    if misses:
        report.append(f"coverage below target: {', '.join(misses)} against {TARGET:.0f}%{scope}")
    else:
        report.append(f"coverage meets the target of {TARGET:.0f}% on lines and branches{scope}")
    if len(hit) < len(expected):
        report.append(f"cover points not hit: {len(expected) - len(hit)}")

    text = "\n".join(report) + "\n"
    with open(os.path.join(out, "report.txt"), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    if args.strict and (misses or len(hit) < len(expected)):
        sys.exit(1)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Coverage report of the RTL from a merged coverage file."""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
TARGET = 90.0


def parse_points(path):
    points = []
    for text in path.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", text)
        if not match:
            continue
        fields = {}
        for part in match.group(1).split("\x01"):
            if "\x02" in part:
                name, value = part.split("\x02", 1)
                fields[name] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def point_name(point):
    """Label of a cover point. Every label is declared once, and its instances
    in every subchannel and both builds count as one point. The merged names of
    the instances are patterns, so the label is taken from their end."""
    name = point.get("h", "").replace("__DOT__", ".")
    return name.rsplit(".", 1)[-1]


def rtl_path(name, root):
    path = Path(name)
    if path.is_absolute():
        try:
            path = path.resolve().relative_to(root)
        except ValueError:
            return None
    text = path.as_posix()
    return text if text.startswith("rtl/") else None


def read_exclusions(path):
    rules = defaultdict(list)
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        columns = text.split("\t")
        if columns[0] in ("module", "ifndef") and len(columns) == 3 and columns[2].strip():
            rules[columns[0]].append(columns[1])
        elif columns[0] in ("text", "function") and len(columns) == 4 and columns[3].strip():
            rules[columns[0]].append((columns[1], columns[2].strip()))
        else:
            sys.exit(f"{path}:{number}: an exclusion needs a kind, a target and a reason")
    return rules


def excluded_lines(file, lines, rules):
    """Line numbers of a file that lie in an excluded region or function."""
    excluded = set()
    depth = 0
    function = None
    for number, text in enumerate(lines, 1):
        words = text.split()

        # Regions under an excluded ifndef, counting nested conditionals
        if words and words[0] in ("`ifdef", "`ifndef"):
            if depth:
                depth += 1
            elif words[0] == "`ifndef" and len(words) > 1 and words[1] in rules["ifndef"]:
                depth = 1
        elif words and words[0] in ("`else", "`elsif") and depth == 1:
            depth = 0
        elif words and words[0] == "`endif" and depth:
            depth -= 1
            excluded.add(number)
        if depth:
            excluded.add(number)

        # Excluded functions, from their header to endfunction
        match = re.search(r"\bfunction\b.*?\b(\w+)\s*\(", text)
        if match and (file, match.group(1)) in rules["function"]:
            function = match.group(1)
        if function:
            excluded.add(number)
            if re.match(r"\s*endfunction\b", text):
                function = None
    return excluded


def line_ranges(spec):
    for part in spec.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage", type=Path)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--checkers", type=Path, required=True)
    parser.add_argument("--root", type=Path, default=Path.cwd())
    parser.add_argument("--runs", type=Path, help="folder of the counts of each top-level run")
    parser.add_argument("--missed", action="store_true", help="list the lines and branches missed")
    args = parser.parse_args()
    root = args.root.resolve()

    # Read the counts, the exclusions and the declared cover points
    if not args.coverage.is_file():
        sys.exit(f"coverage: no coverage file {args.coverage}")
    points = parse_points(args.coverage)
    rules = read_exclusions(args.exclusions)
    declared = set(re.findall(r"\b(c_\w+)\s*:\s*cover\s+property", args.checkers.read_text()))
    sources = {}
    regions = {}

    def source_line(file, line):
        if file not in sources:
            sources[file] = (root / file).read_text().splitlines()
            regions[file] = excluded_lines(file, sources[file], rules)
        lines = sources[file]
        return lines[line - 1].strip() if 0 < line <= len(lines) else ""

    # Sort the points into lines, branches and cover points
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    covers = defaultdict(int)
    excluded_count = defaultdict(int)
    for point in points:
        kind = point.get("t")
        if kind == "user":
            covers[point_name(point)] += point["count"]
            continue
        if kind not in ("line", "branch"):
            continue
        file = rtl_path(point.get("f", ""), root)
        if file is None:
            continue
        module = re.sub(r"__.*$", "", point.get("page", "").partition("/")[2])
        if any(fnmatch.fnmatch(module, pattern) for pattern in rules["module"]):
            excluded_count[module] += 1
            continue
        line = int(point.get("l", 0))
        text = source_line(file, line)
        if line in regions[file] or (file, text) in rules["text"]:
            excluded_count[module] += 1
            continue
        hit = point["count"] > 0
        if kind == "line":
            for number in line_ranges(point.get("S", str(line))):
                key = (file, number)
                lines[module][key] = lines[module].get(key, False) or hit
        if kind == "branch" or point.get("o") in BRANCH_KINDS:
            key = (file, line, point.get("n"), point.get("o"))
            branches[module][key] = branches[module].get(key, False) or hit

    if not lines:
        sys.exit("coverage: no line of the RTL in the coverage file")

    # Print the figures per module and in total
    def figure(table):
        total = len(table)
        hit = sum(table.values())
        return hit, total, 100.0 * hit / total if total else 100.0

    print(f"{'module':<24} {'lines':>17} {'branches':>17}")
    all_lines = {}
    all_branches = {}
    for module in sorted(set(lines) | set(branches)):
        line_hit, line_total, line_share = figure(lines[module])
        branch_hit, branch_total, branch_share = figure(branches[module])
        all_lines.update(lines[module])
        all_branches.update(branches[module])
        flag = "  below target" if min(line_share, branch_share) < TARGET else ""
        print(f"{module:<24} {line_hit:>5}/{line_total:<5} {line_share:5.1f}% "
              f"{branch_hit:>5}/{branch_total:<5} {branch_share:5.1f}%{flag}")
    line_hit, line_total, line_share = figure(all_lines)
    branch_hit, branch_total, branch_share = figure(all_branches)
    print(f"{'total':<24} {line_hit:>5}/{line_total:<5} {line_share:5.1f}% "
          f"{branch_hit:>5}/{branch_total:<5} {branch_share:5.1f}%")
    for module, count in sorted(excluded_count.items()):
        print(f"excluded: {count} points of {module}")

    # List what was missed, with its source line
    if args.missed:
        for module in sorted(set(lines) | set(branches)):
            for file, number in sorted(key for key, hit in lines[module].items() if not hit):
                print(f"missed line: {file}:{number}: {source_line(file, number)}")
            for file, number, _, kind in sorted(key for key, hit in branches[module].items() if not hit):
                print(f"missed branch ({kind}): {file}:{number}: {source_line(file, number)}")

    # List the cover points and the ones missed
    print(f"cover points: {len(covers)}")
    missed = [name for name, count in sorted(covers.items()) if count == 0]
    for name, count in sorted(covers.items()):
        print(f"  {count:>10}  {name}")
    found = set(covers)

    # Name the top-level runs that hit each cover point
    if args.runs:
        hits = defaultdict(list)
        for run in sorted(args.runs.glob("*.dat")):
            for point in parse_points(run):
                if point.get("t") == "user" and point["count"] > 0:
                    name = point_name(point)
                    if run.stem not in hits[name]:
                        hits[name].append(run.stem)
        print("runs that hit each cover point:")
        for name in sorted(covers):
            runs = hits.get(name, [])
            shown = " ".join(runs[:4]) + (f" and {len(runs) - 4} more" if len(runs) > 4 else "")
            print(f"  {name}: {shown or 'none'}")
    absent = sorted(declared - found)

    failures = 0
    for name in missed:
        print(f"cover point missed: {name}")
        failures += 1
    for name in absent:
        print(f"cover point absent from the counts: {name}")
        failures += 1
    if line_share < TARGET:
        print(f"line coverage {line_share:.1f}% is below {TARGET:.0f}%")
        failures += 1
    if branch_share < TARGET:
        print(f"branch coverage {branch_share:.1f}% is below {TARGET:.0f}%")
        failures += 1
    checks = 2 + len(covers) + len(absent)
    print(f"coverage: {checks - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

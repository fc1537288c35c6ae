#!/usr/bin/env python3
import argparse
import collections
import glob
import os
import re
import sys

BRANCH_KINDS = {"if", "else", "elsif", "cond_then", "cond_else", "case"}
WAIVER_KINDS = {"unreachable", "elaboration", "assertion", "cover"}


class Point:
    def __init__(self, fields, count):
        self.file = os.path.realpath(fields["f"])
        self.line = int(fields["l"])
        self.column = int(fields.get("n", "0"))
        self.type = fields.get("t", "")
        self.kind = fields.get("o", "")
        self.page = fields.get("page", "")
        self.hier = fields.get("h", "")
        self.lines = span(fields)
        self.count = count


def span(fields):
    text = fields.get("S")
    if not text:
        return [int(fields["l"])]
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_points(path, normalized):
    points = []
    with open(path) as data, open(normalized, "w") as out:
        for text in data:
            if not text.startswith("C '"):
                out.write(text)
                continue
            key, count = text[3:].rstrip("\n").rsplit("' ", 1)
            items = [item.split("\x02", 1) for item in key.split("\x01") if item]
            fields = dict(items)
            points.append(Point(fields, int(count)))

            # Same file under one name, so the annotation sums every build
            items = [(name, os.path.realpath(value) if name == "f" else value) for name, value in items]
            out.write("C '" + "".join("\x01" + name + "\x02" + value for name, value in items) + "' " + count + "\n")
    return points


# WAIVERS
class Waiver:
    def __init__(self, number, kind, name, start, end, reason):
        self.number = number
        self.kind = kind
        self.name = name
        self.start = start
        self.end = end
        self.reason = reason
        self.first = 0
        self.last = 0
        self.lines = 0
        self.branches = 0
        self.hits = 0
        self.points = 0


def read_waivers(path, rtl_dir, problems):
    waivers = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) != 5 or fields[0] not in WAIVER_KINDS or not fields[4]:
                problems.append(f"waiver line {number}: expected kind | file | from | to | reason")
                continue
            waiver = Waiver(number, *fields)
            if waiver.kind == "cover":
                waivers.append(waiver)
                continue
            source = os.path.join(rtl_dir, waiver.name)
            if not os.path.isfile(source):
                problems.append(f"waiver line {number}: no file {waiver.name}")
                continue
            with open(source) as rtl:
                lines = rtl.read().split("\n")
            starts = [i + 1 for i, line in enumerate(lines) if waiver.start in line]
            if len(starts) != 1:
                problems.append(f"waiver line {number}: '{waiver.start}' matches {len(starts)} lines of {waiver.name}")
                continue
            waiver.first = waiver.last = starts[0]
            if waiver.end:
                ends = [i + 1 for i, line in enumerate(lines) if i + 1 >= waiver.first and waiver.end in line]
                if not ends:
                    problems.append(f"waiver line {number}: no '{waiver.end}' after line {waiver.first}")
                    continue
                waiver.last = ends[0]
            waivers.append(waiver)
    return waivers


def find_waiver(waivers, path, line):
    for waiver in waivers:
        if waiver.kind == "cover":
            continue
        if waiver.name == os.path.basename(path) and waiver.first <= line <= waiver.last:
            return waiver
    return None


# COVER POINTS NAMED IN THE SOURCES
def cover_labels(folders):
    labels = set()
    for folder in folders:
        for path in sorted(glob.glob(os.path.join(folder, "*.sv"))):
            for name in re.findall(r"`KT_COVER\(\s*(\w+)", open(path).read()):
                labels.add((os.path.realpath(path), name))
    return labels


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="RTL line, branch and cover-point figures with waivers")
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--normalized", required=True, help="merged data rewritten with real file names")
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--covers", required=True, help="folder of the bound cover points")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--uncovered", required=True, help="list of uncovered lines and branches written here")
    parser.add_argument("--engine", default="kt_pol_",
                        help="name prefix of the engine's files, reported apart and held to the figure file by file")
    args = parser.parse_args()

    problems = []
    rtl_dir = os.path.realpath(args.rtl)
    cover_dir = os.path.realpath(args.covers)
    points = read_points(args.data, args.normalized)
    waivers = read_waivers(args.waivers, rtl_dir, problems)

    # LINES AND BRANCHES, summed over instances and builds
    line_hits = collections.defaultdict(dict)  # file -> line -> hit
    branch_hits = collections.defaultdict(dict)  # file -> (line, column, kind) -> hit
    users = collections.OrderedDict()  # (file, line, column, name, page) -> count
    for point in points:
        in_rtl = os.path.dirname(point.file) == rtl_dir and point.file.endswith(".sv")
        if point.type == "user":
            if in_rtl or os.path.dirname(point.file) == cover_dir:
                key = (point.file, point.line, point.column, point.kind, point.page)
                users[key] = users.get(key, 0) + point.count
            continue
        if not in_rtl:
            continue
        for line in point.lines:
            line_hits[point.file][line] = line_hits[point.file].get(line, False) or point.count > 0
        if point.type == "branch" or point.kind in BRANCH_KINDS:
            key = (point.line, point.column, point.kind)
            branch_hits[point.file][key] = branch_hits[point.file].get(key, False) or point.count > 0

    if not line_hits:
        problems.append("no RTL coverage points in the data")

    # Waived lines and branches leave the figures
    uncovered = []
    rows = {"kt_top": [], "engine": []}
    for path in sorted(set(line_hits) | set(branch_hits)):
        name = os.path.basename(path)
        line_total = line_hit = branch_total = branch_hit = 0
        for line, hit in sorted(line_hits[path].items()):
            waiver = find_waiver(waivers, path, line)
            if waiver:
                waiver.lines += 1
                waiver.hits += hit
                continue
            line_total += 1
            line_hit += hit
            if not hit:
                uncovered.append(f"{name}:{line} line")
        for (line, column, kind), hit in sorted(branch_hits[path].items()):
            waiver = find_waiver(waivers, path, line)
            if waiver:
                waiver.branches += 1
                waiver.hits += hit
                continue
            branch_total += 1
            branch_hit += hit
            if not hit:
                uncovered.append(f"{name}:{line} branch {kind} (column {column})")
        part = "engine" if name.startswith(args.engine) else "kt_top"
        rows[part].append((name, line_hit, line_total, branch_hit, branch_total))

    # kt_top is held to the figure as a whole, the engine file by file
    figures = []
    for part, title in (("kt_top", "total"), ("engine", "engine total")):
        totals = [sum(row[i] for row in rows[part]) for i in range(1, 5)]
        if figures:
            print()
        print(f"{'RTL file':24} {'lines':>16} {'branches':>16}")
        for name, line_hit, line_total, branch_hit, branch_total in rows[part] + [(title,) + tuple(totals)]:
            if name == title:
                print("-" * 58)
            print(f"{name:24} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
                  f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
        checked = [(title,) + tuple(totals)] + (rows[part] if part == "engine" else [])
        for name, line_hit, line_total, branch_hit, branch_total in checked:
            if percent(line_hit, line_total) < args.min:
                problems.append(f"{name}: line coverage {percent(line_hit, line_total):.1f}% is below {args.min:g}%")
            if percent(branch_hit, branch_total) < args.min:
                problems.append(f"{name}: branch coverage {percent(branch_hit, branch_total):.1f}%"
                                f" is below {args.min:g}%")
        figures.append(f"{part} lines {percent(totals[0], totals[1]):.1f}%,"
                       f" branches {percent(totals[2], totals[3]):.1f}%")
    if not rows["engine"]:
        problems.append(f"no coverage points of the engine's files ({args.engine}*)")

    print("\nwaivers:")
    for waiver in [waiver for waiver in waivers if waiver.kind != "cover"]:
        print(f"  {waiver.name}:{waiver.first}-{waiver.last} {waiver.kind}, {waiver.lines} lines and"
              f" {waiver.branches} branches, {waiver.hits} hit")
        if waiver.lines + waiver.branches == 0:
            problems.append(f"waiver line {waiver.number} ({waiver.name}:{waiver.first}) covers no point")
        if waiver.kind != "assertion" and waiver.hits:
            problems.append(f"waiver line {waiver.number} ({waiver.name}:{waiver.first}) is {waiver.kind}"
                            f" but {waiver.hits} of its points were hit")

    # COVER POINTS
    print("\ncover points:")
    seen = set()
    missed = 0
    cover_waivers = {(waiver.name, waiver.start): waiver for waiver in waivers if waiver.kind == "cover"}
    for (path, line, column, name, page), count in users.items():
        seen.add((path, name))
        label = page.split("/", 1)[-1] + "." + name
        waiver = cover_waivers.get((os.path.basename(path), label))
        if waiver:
            state = "waived"
            waiver.hits += count
            waiver.points += 1
        else:
            state = "hit" if count else "MISSED"
            missed += not count
        print(f"  {state:6} {count:10} {os.path.basename(path)}:{line} {label}")
    for waiver in cover_waivers.values():
        if not waiver.points:
            problems.append(f"waiver line {waiver.number}: no cover point {waiver.start} in {waiver.name}")
        elif waiver.hits:
            problems.append(f"waiver line {waiver.number}: cover point {waiver.start} is waived as unreachable"
                            f" but was hit {waiver.hits} times")
    if missed:
        problems.append(f"{missed} cover points missed")
    for path, name in sorted(cover_labels([rtl_dir, cover_dir]) - seen):
        problems.append(f"cover point {name} of {os.path.basename(path)} is not in the data")

    with open(args.uncovered, "w") as out:
        out.write("\n".join(uncovered) + ("\n" if uncovered else ""))
    print(f"\n{len(uncovered)} uncovered lines and branches listed in {args.uncovered}")
    for problem in problems:
        print(f"FAIL: {problem}")
    if not problems:
        print(f"PASS: {', '.join(figures)}, every cover point hit")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

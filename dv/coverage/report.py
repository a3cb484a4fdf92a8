#!/usr/bin/env python3
import argparse
import os
import re
import shlex
import sys
from collections import defaultdict

# points whose count decides a branch: if, else and ternary arms of both kinds, case items
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def read_points(path):
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            quote = text.rindex("'")
            fields = {}
            for item in text[3:quote].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            yield fields, int(text[quote + 1:])


def span(text):
    lines = set()
    for part in filter(None, (text or "").split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, root):
    entries = []
    errors = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = shlex.split(text)
            if len(fields) < 3:
                errors.append(f"{path}:{number}: needs file, line text and reason")
                continue
            name, pattern, reason = fields[0], fields[1], " ".join(fields[2:])
            try:
                with open(os.path.join(root, name), encoding="utf-8") as source:
                    hits = [n for n, line in enumerate(source, 1) if pattern in line]
            except OSError:
                hits = []
            if len(hits) != 1:
                errors.append(f"{path}:{number}: '{pattern}' is on {len(hits)} lines of {name}, not one")
                continue
            entries.append((name, hits[0], reason, number))
    return entries, errors


def function_lines(text):
    inside = set()
    start = None
    for number, line in enumerate(text, 1):
        if re.match(r"\s*function\b", line):
            start = number
        elif start and re.match(r"\s*endfunction\b", line):
            inside.update(range(start, number + 1))
            start = None
    return inside


def ranges(numbers):
    result = []
    for number in sorted(numbers):
        if result and number == result[-1][1] + 1:
            result[-1][1] = number
        else:
            result.append([number, number])
    return result


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--root", default=".")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--detail", help="file for every uncovered line and branch")
    parser.add_argument("--top", type=int, default=25)
    args = parser.parse_args()

    # union over instances, builds and tests
    line_hits = defaultdict(lambda: defaultdict(int))
    branch_hits = defaultdict(lambda: defaultdict(int))
    cover_hits = defaultdict(lambda: defaultdict(int))
    point_lines = defaultdict(set)
    points = []
    for fields, count in read_points(args.data):
        name = os.path.relpath(os.path.normpath(os.path.join(args.root, fields.get("f", ""))), args.root)
        kind = fields.get("t", "")
        line = int(fields.get("l", 0))
        if kind == "user" or fields.get("page", "").startswith("v_user"):
            cover_hits[name][(line, fields.get("o", ""))] += count
            continue
        if not re.fullmatch(re.escape(args.rtl) + r"/[^/]+\.svh?", name):
            continue
        # a point starts on the first line of its block, an empty arm on its own line
        start = min(span(fields.get("S")) or {line})
        points.append((name, start, line, fields, count))
        point_lines[name].add(start)

    exclusions, errors = read_exclusions(args.exclusions, args.root)
    excluded = {(name, line) for name, line, _, _ in exclusions}
    for name, line, _, number in exclusions:
        if line not in point_lines.get(name, set()):
            errors.append(f"{args.exclusions}:{number}: {name}:{line} holds no coverage point")

    for name, start, line, fields, count in points:
        if (name, start) in excluded:
            continue
        kind = fields.get("t", "")
        what = fields.get("o", "")
        if kind in ("line", "branch"):
            for covered in span(fields.get("S")):
                line_hits[name][covered] += count
            if kind == "branch" or what in BRANCH_KINDS:
                branch_hits[name][(line, int(fields.get("n", 0)), what)] += count

    sources = {}
    for name in set(line_hits) | set(branch_hits):
        with open(os.path.join(args.root, name), encoding="utf-8") as source:
            sources[name] = source.read().split("\n")

    # wrappers without statements, or modules that no test elaborated
    unmeasured = []
    for path in sorted(os.listdir(os.path.join(args.root, args.rtl))):
        name = os.path.join(args.rtl, path)
        if not path.endswith(".sv") or path.endswith("_pkg.sv"):
            continue
        if name not in line_hits and name not in branch_hits:
            unmeasured.append(name)

    total = [0, 0, 0, 0]
    print(f"{'module':28} {'lines':>15} {'branches':>15}")
    for name in sorted(set(line_hits) | set(branch_hits)):
        lines = line_hits[name]
        branches = branch_hits[name]
        figures = (sum(c > 0 for c in lines.values()), len(lines),
                   sum(c > 0 for c in branches.values()), len(branches))
        total = [a + b for a, b in zip(total, figures)]
        low = "" if min(percent(*figures[:2]), percent(*figures[2:])) >= args.target else "  below"
        module = os.path.splitext(os.path.basename(name))[0]
        print(f"{module:28} {figures[0]:5}/{figures[1]:<5} {percent(*figures[:2]):5.1f}%"
              f" {figures[2]:5}/{figures[3]:<5} {percent(*figures[2:]):5.1f}%{low}")
    line_percent = percent(*total[:2])
    branch_percent = percent(*total[2:])
    print(f"{'total':28} {total[0]:5}/{total[1]:<5} {line_percent:5.1f}%"
          f" {total[2]:5}/{total[3]:<5} {branch_percent:5.1f}%")
    print(f"target {args.target:.0f}% of lines and branches, {len(exclusions)} exclusions")

    # cover points
    covers = [(name, line, what, count) for name in sorted(cover_hits)
              for (line, what), count in sorted(cover_hits[name].items())]
    missed_covers = [c for c in covers if c[3] == 0]
    print(f"cover points: {len(covers) - len(missed_covers)} of {len(covers)} hit")
    for name in sorted(cover_hits):
        counts = cover_hits[name].values()
        print(f"  {name}: {sum(c > 0 for c in counts)} of {len(counts)}")
    for name, line, what, _ in missed_covers:
        print(f"  not hit: {name}:{line} {what}")

    # largest uncovered areas; Verilator can leave the counts of points inside functions at zero
    # although the code ran, so those are marked and counted apart
    areas = []
    detail = []
    in_function = [0, 0]
    for name in sorted(sources):
        text = sources[name]
        functions = function_lines(text)
        missed = [n for n, c in line_hits[name].items() if c == 0]
        in_function[0] += len(functions.intersection(missed))
        for first, last in ranges(missed):
            mark = "function" if first in functions else ""
            areas.append((last - first + 1, name, first, last, mark))
            for number in range(first, last + 1):
                detail.append(f"{name}:{number}: line      {mark:8} {text[number - 1].strip()}")
        for (line, _, what), count in sorted(branch_hits[name].items()):
            if count == 0:
                mark = "function" if line in functions else ""
                in_function[1] += line in functions
                detail.append(f"{name}:{line}: {what:9} {mark:8} {text[line - 1].strip()}")
    areas.sort(key=lambda area: (-area[0], area[1], area[2]))
    if areas:
        print("largest uncovered areas (lines):")
    for size, name, first, last, mark in areas[:args.top]:
        print(f"  {size:4}  {name}:{first}-{last}  {mark:8}  {sources[name][first - 1].strip()[:60]}")
    print(f"uncovered in function bodies: {in_function[0]} lines, {in_function[1]} branches")
    if args.detail:
        with open(args.detail, "w", encoding="utf-8") as out:
            out.write("\n".join(sorted(detail)) + "\n")

    failed = False
    for message in errors:
        print(f"exclusion error: {message}")
        failed = True
    for name in unmeasured:
        print(f"no coverage points: {name}")
    if line_percent < args.target or branch_percent < args.target:
        print(f"coverage below target: lines {line_percent:.1f}%, branches {branch_percent:.1f}%")
        failed = True
    if missed_covers:
        print(f"cover points not hit: {len(missed_covers)}")
        failed = True
    print("coverage " + ("FAILED" if failed else "PASSED"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

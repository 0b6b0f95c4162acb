#!/usr/bin/env python3
"""Line and branch coverage of rtl/ per file, per area and in total."""
import collections
import glob
import re
import sys

LIMIT = 90.0


def read_points(path):
    # Every instance and parameter set of a module adds to one point
    points = collections.defaultdict(lambda: [0, set()])
    with open(path, encoding="latin-1") as dat:
        for text in dat:
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1)
                          for item in match.group(1).split("\x01")[1:])
            line = int(fields.get("l", 0))
            key = (fields.get("f", ""), line, int(fields.get("n", 0)),
                   fields.get("t", ""), fields.get("o", ""))
            points[key][0] += int(match.group(2))
            span = points[key][1]
            span.add(line)
            for item in filter(None, fields.get("S", "").split(",")):
                first, _, last = item.partition("-")
                span.update(range(int(first), int(last or first) + 1))
    return points


def read_exclusions(path):
    # Rows of the list-table in README.rst: file, source text, reason
    rows = []
    lines = open(path, encoding="utf-8").read().splitlines()
    for number, text in enumerate(lines):
        head = re.match(r"\s*\* - ``(rtl/\S+)``\s*$", text)
        if head and number + 1 < len(lines):
            body = re.match(r"\s*- ``(.+)``\s*$", lines[number + 1])
            if body:
                rows.append([head.group(1), body.group(1), 0])
    return rows


def excluded_lines(source, pattern):
    # A pattern on a function header or on a line that opens a block covers
    # the whole function or block.
    lines = set()
    for first, text in enumerate(source):
        if pattern not in text:
            continue
        lines.add(first + 1)
        if text.lstrip().startswith("function"):
            for last in range(first + 1, len(source)):
                lines.add(last + 1)
                if source[last].lstrip().startswith("endfunction"):
                    break
        elif re.search(r"\bbegin\s*(//.*)?$", text):
            depth = 1
            for last in range(first + 1, len(source)):
                for token in re.findall(r"\b(begin|end)\b", source[last]):
                    depth += 1 if token == "begin" else -1
                    if not depth:
                        break
                if depth or re.fullmatch(r"\s*end\b\s*(:\s*\w+)?\s*(//.*)?", source[last]):
                    lines.add(last + 1)
                if not depth:
                    break
    return lines


def checker_lines(source):
    # Lines under `ifndef SYNTHESIS hold assertions and their helpers
    lines, depth = set(), 0
    for number, text in enumerate(source, 1):
        word = text.strip().split()[:2]
        if depth:
            if word[:1] in (["`ifdef"], ["`ifndef"]):
                depth += 1
            elif word[:1] == ["`endif"] or (word[:1] == ["`else"] and depth == 1):
                depth -= 1
                if not depth:
                    continue
            lines.add(number)
        elif word == ["`ifndef", "SYNTHESIS"]:
            depth = 1
            lines.add(number)
    return lines


def declared_points(paths):
    # Every labelled cover property of a cover-point file, by file and label
    points = []
    for path in paths:
        for number, text in enumerate(open(path, encoding="utf-8"), 1):
            match = re.match(r"\s*(\w+)\s*:\s*cover\s+property\b", text)
            if match:
                points.append((path, number, match.group(1)))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    points = read_points(sys.argv[1])
    exclusions = read_exclusions(sys.argv[2])
    sources = {}
    lines = collections.defaultdict(dict)
    count = collections.defaultdict(lambda: [0, 0, 0, 0])
    uncovered, excluded, user = [], [], []

    checker = {}
    checker_rule = ["", "`ifndef SYNTHESIS", 0]

    def rule_for(name, line):
        if name not in checker:
            checker[name] = checker_lines(sources[name])
        if line in checker[name]:
            checker_rule[2] += 1
            return checker_rule
        for row in exclusions:
            if row[0] != name:
                continue
            if len(row) < 4:
                row.append(excluded_lines(sources[name], row[1]))
            if line in row[3]:
                row[2] += 1
                return row
        return None

    # Branches per point, lines per source line spanned by any point
    for (name, line, _, kind, comment), (hits, span) in sorted(points.items()):
        if kind not in ("line", "branch"):
            user.append((hits, name, line, comment))
            continue
        if not name.startswith("rtl/"):
            continue
        if name not in sources:
            sources[name] = open(name, encoding="utf-8").read().splitlines()
        text = sources[name][line - 1].strip() if line <= len(sources[name]) else ""
        for number in span:
            lines[name][number] = lines[name].get(number, False) or hits > 0
        if kind != "branch":
            continue
        if rule_for(name, line):
            excluded.append(f"{name}:{line} branch {comment} ({hits}): {text}")
        elif hits:
            count[name][2] += 1
            count[name][3] += 1
        else:
            count[name][3] += 1
            uncovered.append(f"{name}:{line} branch {comment}: {text}")

    for name in sorted(lines):
        for number, hit in sorted(lines[name].items()):
            text = sources[name][number - 1].strip() if number <= len(sources[name]) else ""
            if rule_for(name, number):
                excluded.append(f"{name}:{number} line ({int(hit)}): {text}")
                continue
            count[name][1] += 1
            if hit:
                count[name][0] += 1
            else:
                uncovered.append(f"{name}:{number} line: {text}")
    uncovered.sort(key=lambda item: (item.split(":")[0], int(item.split(":")[1].split()[0])))

    areas = collections.defaultdict(lambda: [0, 0, 0, 0])
    for name, values in count.items():
        for target in (areas[name.split("/")[1]], areas["total"]):
            for index in range(4):
                target[index] += values[index]

    print(f"{'file':44} {'lines':>16} {'branches':>16}")
    for name in sorted(count, key=lambda item: (item.split("/")[1], item)):
        line_hit, line_all, branch_hit, branch_all = count[name]
        print(f"{name:44} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f}"
              f" {branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}")
    print()
    for area in sorted(areas, key=lambda item: (item == "total", item)):
        line_hit, line_all, branch_hit, branch_all = areas[area]
        label = "total" if area == "total" else f"rtl/{area}"
        print(f"{label:44} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f}"
              f" {branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}")

    # A source that no model instantiates has no points at all
    unreached = sorted(name for name in glob.glob("rtl/**/*.sv", recursive=True)
                       if name not in sources)
    print(f"\nfiles without coverage points: {len(unreached)}")
    for name in unreached:
        print("  " + name)

    # A declared point that no model reported counts as never hit
    reported = {(name, comment.split(".")[-1]) for _, name, _, comment in user}
    for name, line, label in declared_points(sys.argv[3:]):
        if (name, label) not in reported:
            user.append((0, name, line, f"{label} (not in the results)"))
    missed = [item for item in user if not item[0]]
    print(f"\ncover points: {len(user) - len(missed)} of {len(user)} hit")
    for hits, name, line, comment in user:
        print(f"  {hits:8} {name}:{line} {comment}")

    print(f"\nexcluded: {len(excluded)} lines and branches,"
          f" {checker_rule[2]} of them assertion code under `ifndef SYNTHESIS")
    unmatched = [row for row in exclusions if not row[2]]
    for row in unmatched:
        reason = "" if row[0] in sources else ", and its file has no points in this run"
        print(f"  exclusion matches nothing: {row[0]} ``{row[1]}``{reason}")
    print(f"\nuncovered points: {len(uncovered)}")
    for item in uncovered:
        print("  " + item)
    if excluded:
        print("\nexcluded:")
        for item in excluded:
            print("  " + item)

    # Every reason is given, so a narrowed run shows all that it misses
    failures = []
    line_hit, line_all, branch_hit, branch_all = areas["total"]
    if not line_all or percent(line_hit, line_all) < LIMIT or \
            percent(branch_hit, branch_all) < LIMIT:
        failures.append(f"lines or branches below {LIMIT:.0f}%")
    if missed:
        failures.append(f"{len(missed)} cover points never hit")
    if unmatched:
        failures.append(f"{len(unmatched)} exclusions that match nothing")
    if failures:
        print()
    for failure in failures:
        print(f"coverage: FAILED, {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Line, branch and cover-point report of a merged Verilator coverage file.

usage: coverage_report.py MERGED_DAT RTL_LIST EXCLUSIONS OUT_DIR MIN_LINE MIN_BRANCH

A line is a source line that holds a line or branch point, hit when any of its
points was hit. A branch is one arm of an if, case or conditional operator.
Points of one source location are merged over every instance and testbench.
Cover points are the covergroup bins and cover properties of the files named
*_cov.sv. The report fails below either minimum on the total, on any cover
point not hit, and on anything it cannot read.
"""
import os
import re
import sys
from collections import defaultdict

BRANCH_TYPES = {"branch"}
LINE_TYPES = {"line"}
POINT_TYPES = {"covergroup", "user"}
POINT_FILE = re.compile(r"_cov\.sv$")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def read_list(path, seen=None):
    """Source files of a file list, following -f and skipping options."""
    seen = seen if seen is not None else set()
    if path in seen:
        return []
    seen.add(path)
    if not os.path.isfile(path):
        fail(f"file list {path} not found")
    files = []
    with open(path) as handle:
        for raw in handle:
            line = re.sub(r"(//|#).*", "", raw).strip()
            if not line:
                continue
            words = line.split()
            if words[0] == "-f" and len(words) == 2:
                files += read_list(words[1], seen)
            elif line.startswith("+") or line.startswith("-"):
                continue
            else:
                files.append(os.path.normpath(line))
    return files


def read_points(path):
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        fail(f"coverage file {path} missing or empty")
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        header = handle.readline().rstrip("\n")
        if header != "# SystemC::Coverage-3":
            fail(f"{path}: unknown header '{header}'")
        for number, raw in enumerate(handle, 2):
            match = re.fullmatch(r"C '(.*)' (\d+)", raw.rstrip("\n"))
            if not match:
                fail(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            if "f" not in fields or "t" not in fields:
                fail(f"{path}:{number}: point without file or type")
            points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{path}: no coverage points")
    return points


def read_exclusions(path, shipped):
    """Line ranges and cover points excluded, each with its reason."""
    lines = defaultdict(list)
    points = {}
    empty = {}
    if not os.path.isfile(path):
        fail(f"exclusion file {path} not found")
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split(None, 3)
            kind = words[0]
            where = f"{path}:{number}"
            if kind == "lines" and len(words) == 4:
                name, span, reason = words[1], words[2], words[3]
                if name not in shipped:
                    fail(f"{where}: {name} is not in the shipped file list")
                first, _, last = span.partition("-")
                if not first.isdigit() or (last and not last.isdigit()):
                    fail(f"{where}: bad line range '{span}'")
                lines[name].append([int(first), int(last or first), reason, 0, 0, where])
            elif kind == "function" and len(words) == 4:
                name, function, reason = words[1], words[2], words[3]
                if name not in shipped:
                    fail(f"{where}: {name} is not in the shipped file list")
                first, last = function_span(name, function)
                if not first:
                    fail(f"{where}: no function {function} in {name}")
                lines[name].append([first, last, reason, 0, 0, where])
            elif kind == "nopoints" and len(words) >= 3:
                if words[1] not in shipped:
                    fail(f"{where}: {words[1]} is not in the shipped file list")
                empty[words[1]] = where
            elif kind == "point" and len(words) >= 3:
                points[words[1]] = [" ".join(words[2:]), where, False]
            elif kind == "list" and len(words) >= 3:
                for name in read_list(words[1]):
                    if name in shipped:
                        fail(f"{where}: {name} of {words[1]} is also shipped")
            else:
                fail(f"{where}: unparsed exclusion, or one without a reason")
    return lines, points, empty


def function_span(name, function):
    """First and last line of a function, found by its declaration."""
    first = 0
    with open(name) as handle:
        for number, text in enumerate(handle, 1):
            if not first and re.match(rf"\s*function\b.*\b{re.escape(function)}\s*[;(]", text):
                first = number
            elif first and re.match(r"\s*endfunction\b", text):
                return first, number
    return 0, 0


def excluded(ranges, line):
    for entry in ranges:
        if entry[0] <= line <= entry[1]:
            return entry
    return None


def source_line(name, line):
    try:
        with open(name) as handle:
            for number, text in enumerate(handle, 1):
                if number == line:
                    return text.strip()
    except OSError:
        pass
    return ""


def main():
    if len(sys.argv) != 7:
        fail("usage: coverage_report.py MERGED_DAT RTL_LIST EXCLUSIONS OUT_DIR MIN_LINE MIN_BRANCH")
    merged, rtl_list, exclusion_file, out_dir = sys.argv[1:5]
    min_line, min_branch = float(sys.argv[5]), float(sys.argv[6])

    shipped = [name for name in read_list(rtl_list) if name.endswith((".v", ".sv"))]
    shipped_set = set(shipped)
    excluded_lines, excluded_points, no_points = read_exclusions(exclusion_file, shipped_set)

    # merge every instance of one source location
    line_hits = defaultdict(lambda: defaultdict(int))
    branch_hits = defaultdict(lambda: defaultdict(int))
    point_hits = defaultdict(int)
    point_where = {}
    for fields, count in read_points(merged):
        name = os.path.normpath(fields["f"])
        kind = fields["t"]
        if kind in POINT_TYPES and POINT_FILE.search(name):
            label = fields.get("h", "")
            if kind == "user":
                label = label.split(".")[-1] if "." in label else label
            point_hits[label] += count
            point_where[label] = f"{name}:{fields.get('l', '?')}"
            continue
        if name not in shipped_set or kind not in LINE_TYPES | BRANCH_TYPES:
            continue
        line = int(fields.get("l", "0"))
        entry = excluded(excluded_lines[name], line)
        if entry:
            entry[3] += 1
            entry[4] += count
            continue
        line_hits[name][line] = max(line_hits[name][line], count)
        comment = fields.get("o", "")
        if kind in BRANCH_TYPES or comment != "block":
            key = (line, fields.get("n", ""), comment)
            branch_hits[name][key] += count

    status = 0
    os.makedirs(out_dir, exist_ok=True)
    rows = []
    missed = []
    total = [0, 0, 0, 0]
    for name in shipped:
        lines = line_hits.get(name, {})
        branches = branch_hits.get(name, {})
        if not lines and name not in no_points:
            print(f"coverage: {name} has no coverage points (not built by any run)")
            status = 1
        elif lines and name in no_points:
            print(f"coverage: {no_points[name]}: {name} is listed without points but has {len(lines)} lines")
            status = 1
        counts = [sum(1 for c in lines.values() if c), len(lines),
                  sum(1 for c in branches.values() if c), len(branches)]
        total = [a + b for a, b in zip(total, counts)]
        rows.append((name, counts))
        for line in sorted(l for l, c in lines.items() if not c):
            missed.append(f"{name}:{line}: line: {source_line(name, line)}")
        for (line, column, comment) in sorted(k for k, c in branches.items() if not c):
            missed.append(f"{name}:{line}: branch {comment} (col {column}): {source_line(name, line)}")

    def percent(hit, count):
        return 100.0 * hit / count if count else 100.0

    width = max(len(name) for name in shipped)
    table = [f"{'File':<{width}}  {'Lines':>13} {'%':>6}  {'Branches':>13} {'%':>6}"]
    for name, (lh, lf, bh, bf) in rows + [("total", total)]:
        if name == "total":
            table.append("-" * len(table[0]))
        table.append(f"{name:<{width}}  {lh:>6}/{lf:<6} {percent(lh, lf):>6.1f}  "
                     f"{bh:>6}/{bf:<6} {percent(bh, bf):>6.1f}")
    print("\n".join(table))

    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    if total[1] == 0 or total[3] == 0:
        print("coverage: no line or branch points of the shipped files")
        status = 1
    if line_total < min_line:
        print(f"coverage: lines {line_total:.1f}% below {min_line:g}%")
        status = 1
    if branch_total < min_branch:
        print(f"coverage: branches {branch_total:.1f}% below {min_branch:g}%")
        status = 1
    low = [name for name, (lh, lf, bh, bf) in rows
           if percent(lh, lf) < min_line or percent(bh, bf) < min_branch]
    if low:
        print(f"coverage: {len(low)} files below {min_line:g}% lines or {min_branch:g}% branches "
              f"(missed points in {out_dir}/missed.txt)")

    # exclusions must still name code that has points and is never reached
    for name, ranges in excluded_lines.items():
        for first, last, reason, points, hits, where in ranges:
            if points == 0:
                print(f"coverage: {where}: exclusion {name}:{first}-{last} holds no points")
                status = 1
            elif hits:
                print(f"coverage: {where}: excluded {name}:{first}-{last} was hit {hits} times")
                status = 1

    # cover points
    if not point_hits:
        print("coverage: no cover points found")
        status = 1
    not_hit = []
    for label in sorted(point_hits):
        if point_hits[label]:
            continue
        if label in excluded_points:
            excluded_points[label][2] = True
            continue
        not_hit.append(label)
    for label, (reason, where, seen) in excluded_points.items():
        if label not in point_hits:
            print(f"coverage: {where}: excluded point {label} does not exist")
            status = 1
        elif point_hits[label]:
            print(f"coverage: {where}: excluded point {label} was hit {point_hits[label]} times")
            status = 1
    hit = sum(1 for c in point_hits.values() if c)
    print(f"cover points: {hit} of {len(point_hits)} hit, {len(excluded_points)} excluded")
    for label in not_hit:
        print(f"NOT HIT {label} ({point_where[label]})")
    if not_hit:
        status = 1

    with open(os.path.join(out_dir, "summary.txt"), "w") as handle:
        handle.write("\n".join(table) + "\n")
        handle.write(f"cover points: {hit} of {len(point_hits)} hit\n")
        for label in sorted(point_hits):
            handle.write(f"{point_hits[label]:>10} {label}\n")
    with open(os.path.join(out_dir, "missed.txt"), "w") as handle:
        handle.write("\n".join(missed) + ("\n" if missed else ""))

    print(f"coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, "
          f"cover points {hit} of {len(point_hits)}: {'passed' if status == 0 else 'failed'}")
    return status


if __name__ == "__main__":
    sys.exit(main())

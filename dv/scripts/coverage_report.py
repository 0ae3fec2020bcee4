#!/usr/bin/env python3
"""Line and branch coverage of the shipped RTL and the plan's cover points."""

import argparse
import collections
import os
import re
import subprocess
import sys

FIELD_START = "\x01"
FIELD_VALUE = "\x02"


class CoverageError(Exception):
    pass


def read_list(path, seen=None):
    """Sources of a file list, following -f, with the list each came from."""
    seen = seen if seen is not None else set()
    if path in seen:
        return []
    seen.add(path)
    entries = []
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line:
                continue
            words = line.split()
            if words[0] == "-f" and len(words) == 2:
                entries.extend(read_list(words[1], seen))
            elif words[0].endswith(".v") or words[0].endswith(".sv"):
                entries.append((path, words[0]))
    return entries


def shipped_units(top_list):
    """Map each shipped source to its unit, named after its file list."""
    units = {}
    for list_path, source in read_list(top_list):
        if list_path == top_list:
            unit = os.path.splitext(os.path.basename(source))[0]
        else:
            unit = os.path.splitext(os.path.basename(list_path))[0]
        units[source] = unit
    return units


def parse_key(key):
    fields = {}
    for part in key.split(FIELD_START):
        if not part:
            continue
        name, sep, value = part.partition(FIELD_VALUE)
        if not sep:
            raise CoverageError("malformed field %r" % part)
        fields[name] = value
    return fields


def read_data(path):
    """Points of a Verilator coverage file as (fields, count)."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise CoverageError("%s is not a coverage data file" % path)
        for number, line in enumerate(handle, start=2):
            line = line.rstrip("\n")
            if not line:
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise CoverageError("%s:%d cannot be parsed" % (path, number))
            try:
                fields = parse_key(match.group(1))
            except CoverageError as error:
                raise CoverageError("%s:%d: %s" % (path, number, error)) from None
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    """Lines "file:first[-last] reason"; every one must give its reason."""
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?\s+(.*)", line)
            if not match or len(match.group(4).split()) < 3:
                raise CoverageError("%s:%d: exclusion without a range and a reason" % (path, number))
            first = int(match.group(2))
            last = int(match.group(3) or first)
            exclusions.append((match.group(1), first, last, match.group(4), number))
    return exclusions


def read_plan(path):
    """Labels in the first column of the table under the heading Cover points."""
    labels = []
    in_section = False
    borders = 0
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    for index, line in enumerate(lines):
        underline = lines[index + 1] if index + 1 < len(lines) else ""
        if line.strip() and re.fullmatch(r"[=\-~^]+", underline) and len(underline) >= len(line):
            in_section = line.strip().lower() == "cover points"
            borders = 0
            continue
        if not in_section:
            continue
        if re.fullmatch(r"=+(\s+=+)+", line):
            borders += 1
            continue
        match = re.match(r"``(\w+)``\s", line)
        if borders == 2 and match:
            labels.append(match.group(1))
    if not labels:
        raise CoverageError("%s lists no cover points" % path)
    return labels


def line_kind(fields):
    """'line', 'branch' or None for a point of line coverage."""
    kind = fields.get("t", "")
    if kind == "branch":
        return "branch"
    if kind == "line":
        return "line"
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--runs", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--merge-tool", required=True)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--detail", required=True)
    parser.add_argument("--known", required=True)
    args = parser.parse_args()

    problems = []

    # runs and their data
    with open(args.tests, encoding="utf-8") as handle:
        tests = [line.strip() for line in handle if line.strip()]
    if not tests:
        raise CoverageError("no tests are registered")
    data_files = []
    not_merged = []
    for test in tests:
        folder = os.path.join(args.runs, test)
        status_path = os.path.join(folder, "status")
        if not os.path.isfile(status_path):
            problems.append("%s has not run with coverage (no %s)" % (test, status_path))
            continue
        with open(status_path, encoding="utf-8") as handle:
            status = handle.read().split(" ", 1)[0]
        data = os.path.join(folder, "coverage.dat")
        if status != "pass":
            not_merged.append(test)
        elif not os.path.isfile(data):
            problems.append("%s passed but wrote no coverage data" % test)
        else:
            try:
                read_data(data)
            except CoverageError as error:
                problems.append(str(error))
            data_files.append(data)
    if not data_files:
        raise CoverageError("no coverage data to merge")

    # merge
    merge = subprocess.run(
        args.merge_tool.split() + ["--write", args.merged] + data_files,
        capture_output=True, text=True, check=False)
    if merge.returncode != 0 or not os.path.isfile(args.merged):
        raise CoverageError("the merge failed: %s" % (merge.stderr.strip() or merge.stdout.strip()))
    points = read_data(args.merged)

    units = shipped_units(args.units)
    exclusions = read_exclusions(args.exclusions)
    labels = read_plan(args.plan)

    # The same source line is a separate point in every build and instance, so
    # points are joined by place and kind; one hit anywhere covers the place.
    places = collections.OrderedDict()
    user_hits = collections.defaultdict(int)
    for fields, count in points:
        source = os.path.normpath(fields.get("f", ""))
        kind = line_kind(fields)
        if fields.get("t") == "user":
            user_hits[fields.get("o", "")] += count
            continue
        if kind is None or source not in units:
            continue
        key = (source, int(fields.get("l", "0")), kind, fields.get("o", ""), fields.get("S", ""))
        places[key] = places.get(key, 0) + count

    # exclusions
    used = set()
    excluded = set()
    for key in places:
        source, line = key[0], key[1]
        for exclusion in exclusions:
            if exclusion[0] == source and exclusion[1] <= line <= exclusion[2]:
                excluded.add(key)
                used.add(exclusion[4])
    for exclusion in exclusions:
        if exclusion[4] not in used:
            problems.append("exclusion %s:%d-%d matches no point of line or branch coverage"
                            % exclusion[:3])

    # totals by unit
    totals = collections.OrderedDict()
    for unit in sorted(set(units.values())):
        totals[unit] = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    all_kinds = {"line": [0, 0], "branch": [0, 0]}
    missed = collections.defaultdict(list)
    for key, count in places.items():
        source, line, kind = key[0], key[1], key[2]
        unit = totals[units[source]]
        if key in excluded:
            unit["excluded"] += 1
            continue
        unit[kind][1] += 1
        all_kinds[kind][1] += 1
        if count > 0:
            unit[kind][0] += 1
            all_kinds[kind][0] += 1
        else:
            missed[source].append((line, kind, key[3]))
    by_file = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for key, count in places.items():
        if key not in excluded:
            by_file[key[0]][key[2]][1] += 1
            by_file[key[0]][key[2]][0] += count > 0

    print("coverage of the shipped RTL from %d runs (%d not passing, not merged)"
          % (len(data_files), len(not_merged)))
    def cells(pair):
        if pair[1] == 0:
            return "%22s" % "no points"
        return "%8d/%-6d %6.1f%%" % (pair[0], pair[1], percent(*pair))

    print("%-16s %22s %22s %9s" % ("unit", "lines", "branches", "excluded"))
    for unit, value in totals.items():
        print("%-16s %s %s %9d" % (unit, cells(value["line"]), cells(value["branch"]),
                                   value["excluded"]))
    print("%-16s %s %s %9d" % ("total", cells(all_kinds["line"]), cells(all_kinds["branch"]),
                               len(excluded)))
    for kind in ("line", "branch"):
        if all_kinds[kind][1] == 0:
            problems.append("no %s point of the shipped RTL was found" % kind)
        elif percent(*all_kinds[kind]) < args.minimum:
            problems.append("%s coverage %.1f%% is below %g%%"
                            % (kind, percent(*all_kinds[kind]), args.minimum))

    # cover points of the plan
    hit_labels = [label for label in labels if user_hits.get(label, 0) > 0]
    print("cover points of the plan: %d of %d hit" % (len(hit_labels), len(labels)))
    # a point that no test reaches yet stands in the known failures as
    # cover_<label>, with its reason in the README
    with open(args.known, encoding="utf-8") as handle:
        known = {line.split("#")[0].strip() for line in handle} - {""}
    for label in labels:
        if label not in user_hits:
            problems.append("cover point %s is in no data file" % label)
        elif user_hits[label] == 0:
            if "cover_" + label in known:
                print("known miss: cover point %s was never hit" % label)
            else:
                problems.append("cover point %s was never hit" % label)
        print("  %-28s %d" % (label, user_hits.get(label, 0)))

    # uncovered places, in blocks of nearby lines, for adding tests
    with open(args.detail, "w", encoding="utf-8") as handle:
        for source in sorted(missed):
            try:
                with open(source, encoding="utf-8") as text_file:
                    text = text_file.read().splitlines()
            except OSError:
                text = []
            counts = by_file[source]
            handle.write("%s (%s): lines %d/%d, branches %d/%d\n" % (
                source, units[source], counts["line"][0], counts["line"][1],
                counts["branch"][0], counts["branch"][1]))
            for line, kind, what in sorted(missed[source]):
                code = text[line - 1].strip() if 0 < line <= len(text) else ""
                handle.write("  %5d %-6s %-10s %s\n" % (line, kind, what, code))
    pointless = sorted(source for source in units if source not in by_file)
    if pointless:
        print("no points in: %s" % " ".join(pointless))
    if not_merged:
        print("not merged: %s" % " ".join(not_merged))
    print("uncovered points: %s" % args.detail)

    for problem in problems:
        print("coverage: %s" % problem)
    if problems:
        print("coverage: FAILED")
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError) as error:
        print("coverage: %s" % error)
        print("coverage: FAILED")
        sys.exit(1)

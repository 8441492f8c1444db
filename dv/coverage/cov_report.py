#!/usr/bin/env python3
"""Coverage figures per RTL file and cover point hits"""

import argparse
import re
import sys
from collections import defaultdict

TARGET = 90.0


def read_points(path):
    points = {}
    with open(path, encoding="latin-1") as data:
        first = data.readline()
        if not first.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path}: not a coverage data file")
        for number, text in enumerate(data, start=2):
            text = text.rstrip("\n")
            if not text:
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            for key in ("f", "l", "t", "page", "o"):
                if key not in fields:
                    raise ValueError(f"{path}:{number}: point without '{key}'")
            points[match.group(1)] = (fields, int(match.group(2)))
    return points


def add_points(total, points):
    for key, (fields, count) in points.items():
        if key in total:
            total[key] = (fields, total[key][1] + count)
        else:
            total[key] = (fields, count)


def tool_summary(path):
    figures = {}
    with open(path) as summary:
        for text in summary:
            match = re.match(r"\s*(line|branch|user)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", text)
            if match:
                figures[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    for kind in ("line", "branch"):
        if kind not in figures:
            raise ValueError(f"{path}: no {kind} figure in the summary")
    return figures


def expected_covers(path):
    names = []
    with open(path) as source:
        for text in source:
            match = re.match(r"\s*(c_\w+)\s*:\s*$", text)
            if match:
                names.append(match.group(1))
    if not names:
        raise ValueError(f"{path}: no cover points found")
    return names


def read_exclusions(path):
    entries = []
    reason = []
    expected = None
    with open(path) as config:
        for number, text in enumerate(config, start=1):
            text = text.strip()
            if text.startswith("// match:"):
                expected = text[len("// match:"):].strip()
            elif text.startswith("//"):
                reason.append(text[2:].strip())
            elif text.startswith("coverage_off"):
                if not reason:
                    raise ValueError(f"{path}:{number}: exclusion without a reason")
                check_match(path, number, text, expected)
                entries.append((text, " ".join(reason)))
                reason = []
                expected = None
            elif not text:
                reason = []
                expected = None
            elif text != "`verilator_config":
                raise ValueError(f"{path}:{number}: unexpected line")
    return entries


def check_match(path, number, text, expected):
    match = re.fullmatch(r'coverage_off -file "\*([^"]+)" -lines (\d+)(-\d+)?', text)
    if not match:
        raise ValueError(f"{path}:{number}: unparsed exclusion")
    if expected is None:
        raise ValueError(f"{path}:{number}: exclusion without the text of its first line")
    with open(match.group(1)) as source:
        source_lines = source.read().splitlines()
    first = int(match.group(2))
    if first > len(source_lines) or expected not in source_lines[first - 1]:
        raise ValueError(f"{path}:{number}: {match.group(1)} line {first} no longer reads '{expected}'")


def span_lines(span):
    numbers = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise ValueError(f"unparsed line span '{span}'")
        numbers.extend(range(int(first), int(last or first) + 1))
    return numbers


def percent(hit, total):
    return 100.0 * hit / total if total else None


def show(hit, total):
    value = percent(hit, total)
    if value is None:
        return f"{'-':>7} {'':>11}"
    return f"{value:6.1f}% {f'({hit}/{total})':>11}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--check-exclusions", action="store_true")
    parser.add_argument("--summary")
    parser.add_argument("--covers")
    parser.add_argument("--files", nargs="+")
    parser.add_argument("--top", nargs="+")
    parser.add_argument("--unit", nargs="+")
    args = parser.parse_args()
    failures = []

    # Check the exclusions alone before the runs
    if args.check_exclusions:
        entries = read_exclusions(args.exclusions)
        print(f"coverage: {len(entries)} exclusions match their source")
        return 0
    for name in ("summary", "covers", "files", "top", "unit"):
        if not getattr(args, name):
            parser.error(f"--{name} is required")

    # Read every run
    print("coverage: reading data files")
    merged = {}
    per_source = {}
    for source, paths in (("top", args.top), ("unit", args.unit)):
        per_source[source] = {}
        for path in paths:
            add_points(per_source[source], read_points(path))
        add_points(merged, per_source[source])

    # Check the parse against the tool's own totals
    figures = tool_summary(args.summary)
    for kind in ("line", "branch"):
        kind_points = [count for fields, count in merged.values() if fields["t"] == kind]
        mine = (sum(1 for count in kind_points if count > 0), len(kind_points))
        if mine != figures[kind]:
            failures.append(f"{kind} points {mine} differ from verilator_coverage {figures[kind]}")

    # Fold the copies of a point made for each parameter set or generate instance, so a
    # point counts once per place in the source and is hit when any copy is hit
    places = {}
    for fields, count in merged.values():
        if fields["f"] in args.files and fields["t"] in ("line", "branch"):
            place = (fields["f"], fields["l"], fields.get("n", ""), fields["t"], fields["o"])
            if place not in places:
                places[place] = [0, fields.get("S", fields["l"])]
            places[place][0] += count

    # Count source lines through the statements of each line point, and branch arms
    lines = {}
    counts = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _, _, kind, _), (count, span) in places.items():
        if kind == "line":
            for line in span_lines(span):
                lines[(path, line)] = lines.get((path, line), True) and count > 0
        else:
            counts[path][2] += count > 0
            counts[path][3] += 1
    for (path, _), hit in lines.items():
        counts[path][0] += hit
        counts[path][1] += 1

    print()
    print(f"{'file':<28} {'lines':>19}  {'branches':>19}")
    totals = [0, 0, 0, 0]
    low = []
    for path in args.files:
        row = counts.get(path)
        if row is None:
            print(f"{path:<28} no coverage points")
            continue
        totals = [total + value for total, value in zip(totals, row)]
        mark = ""
        for hit, total in ((row[0], row[1]), (row[2], row[3])):
            if total and percent(hit, total) < TARGET:
                mark = "  below 90%"
        if mark:
            low.append(path)
        print(f"{path:<28} {show(row[0], row[1])}  {show(row[2], row[3])}{mark}")
    print(f"{'total':<28} {show(totals[0], totals[1])}  {show(totals[2], totals[3])}")

    for kind, hit, total in (("line", totals[0], totals[1]), ("branch", totals[2], totals[3])):
        value = percent(hit, total)
        if value is None:
            failures.append(f"no {kind} points in the shipped RTL")
        elif value < TARGET:
            failures.append(f"{kind} coverage {value:.1f}% is under {TARGET:.0f}%")

    # Count each cover point of the test plan
    hits = {}
    for source, points in per_source.items():
        for fields, count in points.values():
            if fields["t"] == "user" and fields["page"].startswith("v_user/bn_cov_"):
                hits.setdefault(fields["o"], {"top": 0, "unit": 0})[source] += count

    print()
    print(f"{'cover point':<30} {'top':>10} {'unit':>10}")
    for name in expected_covers(args.covers):
        if name not in hits:
            print(f"{name:<30} {'missing':>10}")
            failures.append(f"cover point {name} is not in the data")
            continue
        print(f"{name:<30} {hits[name]['top']:>10} {hits[name]['unit']:>10}")
        if hits[name]["top"] + hits[name]["unit"] == 0:
            failures.append(f"cover point {name} never hit")

    # List the exclusions with their reasons
    print()
    entries = read_exclusions(args.exclusions)
    print(f"coverage: {len(entries)} exclusions")
    for text, reason in entries:
        print(f"  {text}: {reason}")

    print()
    if low:
        print("coverage: files under 90%: " + " ".join(low))
    for failure in failures:
        print(f"coverage: FAILED {failure}")
    if failures:
        return 1
    print("coverage: PASSED")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as error:
        print(f"coverage: FAILED {error}")
        sys.exit(1)

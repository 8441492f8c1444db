#!/usr/bin/env python3
"""Coverage totals and cover point check"""

import argparse
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0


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
                check_source(path, number, text, expected)
                entries.append((text, " ".join(reason)))
                expected = None
            elif not text:
                reason = []
                expected = None
            elif text != "`verilator_config":
                raise ValueError(f"{path}:{number}: unexpected line")
    return entries


# Search the repository and the include folder of Verilator, which holds its std package
def source_roots():
    root = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True,
                          text=True, check=True).stdout.strip()
    return [".", os.path.join(root, "include")]


# A line range must still start with its match text, and a file pattern must still name a file
def check_source(path, number, text, expected):
    match = re.fullmatch(r'coverage_off -file "\*([^"]+)"(?: -lines (\d+)(?:-\d+)?)?', text)
    if not match:
        raise ValueError(f"{path}:{number}: unparsed exclusion")
    if match.group(2) is None:
        if not any(glob.glob(os.path.join(root, match.group(1))) for root in source_roots()):
            raise ValueError(f"{path}:{number}: no file matches {match.group(1)}")
        return
    if expected is None:
        raise ValueError(f"{path}:{number}: line exclusion without the text of its first line")
    with open(match.group(1)) as source:
        source_lines = source.read().splitlines()
    first = int(match.group(2))
    if first > len(source_lines) or expected not in source_lines[first - 1]:
        raise ValueError(f"{path}:{number}: {match.group(1)} line {first} no longer reads '{expected}'")


def read_summary(path):
    figures = {}
    with open(path) as summary:
        for text in summary:
            match = re.fullmatch(r"\s*(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)\s*", text)
            if match:
                figures[match.group(1)] = tuple(int(match.group(index)) for index in (3, 4))
    for kind in ("line", "branch", "user"):
        if kind not in figures or figures[kind][1] == 0:
            raise ValueError(f"{path}: no {kind} total in the summary")
    return figures


# Sum the hits of each cover point of one source file, in a data file written with --filter-type user
def read_user_points(path, source):
    hits = {}
    with open(path, encoding="latin-1") as data:
        if not data.readline().startswith("# SystemC::Coverage"):
            raise ValueError(f"{path}: not a coverage data file")
        for number, text in enumerate(data, start=2):
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01") if item)
            if fields.get("t") != "user" or "o" not in fields:
                raise ValueError(f"{path}:{number}: not a named user point")
            if fields.get("f") == source:
                hits[fields["o"]] = hits.get(fields["o"], 0) + int(match.group(2))
    return hits


def plan_covers(path):
    with open(path) as source:
        names = re.findall(r"^\s*(c_\w+)\s*:\s*$", source.read(), re.MULTILINE)
    if not names:
        raise ValueError(f"{path}: no cover points found")
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--summary")
    parser.add_argument("--user")
    parser.add_argument("--covers")
    args = parser.parse_args()

    # Check the exclusions against the sources
    entries = read_exclusions(args.exclusions)
    if not args.summary:
        print(f"coverage: {len(entries)} exclusions, each with a reason, match their sources")
        return 0
    if not (args.user and args.covers):
        parser.error("--summary needs --user and --covers")
    failures = []

    # Read the totals of verilator_coverage
    figures = read_summary(args.summary)
    for kind in ("line", "branch", "user"):
        hit, total = figures[kind]
        print(f"coverage: {kind:<7} {100.0 * hit / total:5.1f}% ({hit}/{total})")
    for kind in ("line", "branch"):
        hit, total = figures[kind]
        if 100.0 * hit < TARGET * total:
            failures.append(f"{kind} coverage {100.0 * hit / total:.1f}% is under {TARGET:.0f}%")

    # Look up each cover point of the test plan
    hits = read_user_points(args.user, args.covers)
    names = plan_covers(args.covers)
    print(f"\n{'cover point':<30} {'hits':>10}")
    for name in names:
        print(f"{name:<30} {hits.get(name, 'missing'):>10}")
        if hits.get(name, 0) == 0:
            failures.append(f"cover point {name} {'never hit' if name in hits else 'not in the data'}")

    # List the exclusions
    print(f"\ncoverage: {len(entries)} exclusions")
    for text, reason in entries:
        print(f"  {text}\n    {reason}")

    print()
    for failure in failures:
        print(f"coverage: FAILED {failure}")
    if failures:
        return 1
    print(f"coverage: PASSED, {len(names)} of {len(names)} cover points hit")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError, subprocess.CalledProcessError) as error:
        print(f"coverage: FAILED {error}")
        sys.exit(1)

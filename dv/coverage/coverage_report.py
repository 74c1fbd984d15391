#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged Verilator lcov file."""

import argparse
import fnmatch
import re
import sys
from pathlib import Path


def read_info(path):
    lines = {}
    branches = {}
    source = None
    with open(path) as info:
        for number, raw in enumerate(info, 1):
            text = raw.strip()
            if not text or text in ("end_of_record",) or text.startswith("TN:"):
                continue
            tag, _, value = text.partition(":")
            if tag == "SF":
                source = value
                lines.setdefault(source, {})
                branches.setdefault(source, {})
            elif tag == "DA":
                line, count = value.split(",")[:2]
                hits = lines[source]
                hits[int(line)] = max(hits.get(int(line), 0), int(count))
            elif tag == "BRDA":
                line, block, branch, count = value.split(",")
                key = (int(line), block, branch)
                hits = branches[source]
                hits[key] = max(hits.get(key, 0), 0 if count == "-" else int(count))
            elif tag in ("LF", "LH", "BRF", "BRH", "FN", "FNDA", "FNF", "FNH"):
                continue
            else:
                sys.exit(f"coverage: cannot parse line {number} of {path}: {text}")
    return lines, branches


def read_exclusions(path):
    rules = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 1)
        if len(parts) < 2:
            sys.exit(f"coverage: exclusion on line {number} of {path} has no reason")
        pattern, _, scope = parts[0].partition(":")
        if scope not in ("", "functions"):
            sys.exit(f"coverage: unknown scope {scope} on line {number} of {path}")
        rules.append((pattern, scope or None, parts[1]))
    return rules


def function_lines(path):
    """Line numbers inside the function bodies of a source file."""
    inside = set()
    start = None
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if start is None and re.match(r"\s*function\b", text):
            start = number
        elif start is not None and re.match(r"\s*endfunction\b", text):
            inside.update(range(start, number + 1))
            start = None
    return inside


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info", help="merged data of the top-level tests")
    parser.add_argument("--unit-info", help="merged data of the unit tests")
    parser.add_argument("--unit-dirs", nargs="*", default=[],
                        help="RTL folders that the top level does not reach yet")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--sources", nargs="+", required=True,
                        help="Verilator dependency files (*__ver.d) of the measured builds")
    parser.add_argument("--root", default="rtl")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--lowest", type=int, default=10)
    args = parser.parse_args()

    lines, branches = read_info(args.info)
    top_lines = {source: dict(hits) for source, hits in lines.items()}
    top_branches = {source: dict(hits) for source, hits in branches.items()}

    # Unit test data counts only for the folders named on the command line
    unit_sources = set()
    if args.unit_info:
        unit_lines, unit_branches = read_info(args.unit_info)
        for source in unit_lines:
            if not any(f"{folder.rstrip('/')}/" in source for folder in args.unit_dirs):
                continue
            unit_sources.add(source)
            for table, unit_table in ((lines, unit_lines), (branches, unit_branches)):
                hits = table.setdefault(source, {})
                for key, count in unit_table[source].items():
                    hits[key] = max(hits.get(key, 0), count)
    all_rules = read_exclusions(args.exclusions)
    rules = [(pattern, reason) for pattern, span, reason in all_rules if span is None]
    spans = [(pattern, span, reason) for pattern, span, reason in all_rules if span is not None]
    root = args.root.rstrip("/") + "/"

    # Files under the RTL root, by their path relative to the repository
    measured = {}
    for source in lines:
        relative = source[source.find(root):] if root in source else None
        if relative and relative.startswith(root):
            measured[relative] = source

    excluded = {}
    for relative in sorted(measured):
        for pattern, reason in rules:
            if fnmatch.fnmatch(relative, pattern):
                excluded[relative] = reason
                break
    for pattern, _, _ in all_rules:
        if not any(fnmatch.fnmatch(relative, pattern) for relative in measured):
            sys.exit(f"coverage: exclusion {pattern} matches no measured file")

    # Function bodies left out of a file
    for pattern, _, reason in spans:
        for relative, source in measured.items():
            if not fnmatch.fnmatch(relative, pattern):
                continue
            inside = function_lines(relative)
            dropped = [line for line in lines[source] if line in inside]
            for table in (lines, top_lines):
                for line in [line for line in table.get(source, {}) if line in inside]:
                    del table[source][line]
            for table in (branches, top_branches):
                for key in [key for key in table.get(source, {}) if key[0] in inside]:
                    del table[source][key]
            print(f"excluded functions of {relative} ({len(dropped)} lines): {reason}")

    # Every module file of the RTL must be built into a measured binary. A file
    # that was built but has no coverage point holds only instances and assigns.
    built = set()
    for dependency in args.sources:
        text = Path(dependency).read_text()
        built.update(re.findall(re.escape(root) + r"[\w/.-]+\.sv", text))
    failures = []
    structural = []
    for path in sorted(Path(args.root).rglob("*.sv")):
        relative = path.as_posix()
        if relative in measured:
            continue
        if any(fnmatch.fnmatch(relative, pattern) for pattern, _ in rules):
            continue
        if not re.search(r"^\s*module\s", path.read_text(), re.MULTILINE):
            continue
        if relative in built:
            structural.append(relative)
        else:
            failures.append(f"coverage: {relative} is not built into any measured test")

    rows = []
    for relative in sorted(measured):
        if relative in excluded:
            continue
        source = measured[relative]
        line_hits = lines[source]
        branch_hits = branches[source]
        rows.append((relative + (" (unit test)" if source in unit_sources else ""),
                     sum(1 for count in line_hits.values() if count > 0), len(line_hits),
                     sum(1 for count in branch_hits.values() if count > 0), len(branch_hits)))

    print(f"{'file':60} {'lines':>15} {'branches':>15}")
    for relative, line_hit, line_total, branch_hit, branch_total in rows:
        print(f"{relative:60} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
              f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    for relative in structural:
        print(f"{relative:60} no coverage points (instances and assigns only)")
    for relative, reason in excluded.items():
        print(f"excluded {relative}: {reason}")

    line_hit = sum(row[1] for row in rows)
    line_total = sum(row[2] for row in rows)
    branch_hit = sum(row[3] for row in rows)
    branch_total = sum(row[4] for row in rows)
    if line_total == 0:
        failures.append("coverage: no RTL line was measured")

    print(f"\nlowest {args.lowest} files by line coverage")
    for row in sorted(rows, key=lambda row: (percent(row[1], row[2]), row[0]))[:args.lowest]:
        print(f"  {row[0]:60} {percent(row[1], row[2]):5.1f}% lines {percent(row[3], row[4]):5.1f}% branches")

    # The same files measured by the top-level tests alone
    top_rows = [(source, top_lines.get(source, {}), top_branches.get(source, {}))
                for relative, source in sorted(measured.items()) if relative not in excluded]
    top_line_hit = sum(sum(1 for count in hits.values() if count > 0) for _, hits, _ in top_rows)
    top_branch_hit = sum(sum(1 for count in hits.values() if count > 0) for _, _, hits in top_rows)
    if unit_sources:
        print(f"\ntop-level tests alone: lines {top_line_hit}/{line_total} "
              f"{percent(top_line_hit, line_total):.1f}%, branches {top_branch_hit}/{branch_total} "
              f"{percent(top_branch_hit, branch_total):.1f}%")

    line_figure = percent(line_hit, line_total)
    branch_figure = percent(branch_hit, branch_total)
    print(f"\ncoverage: lines {line_hit}/{line_total} {line_figure:.1f}%, "
          f"branches {branch_hit}/{branch_total} {branch_figure:.1f}% (target {args.target:.0f}%)")
    if line_figure < args.target:
        failures.append(f"coverage: line coverage {line_figure:.1f}% is below {args.target:.0f}%")
    if branch_figure < args.target:
        failures.append(f"coverage: branch coverage {branch_figure:.1f}% is below {args.target:.0f}%")
    for failure in failures:
        print(failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

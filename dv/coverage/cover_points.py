#!/usr/bin/env python3
"""Cover points of the top-level tests, from Verilator coverage data files."""
import argparse
import collections
import sys

# Cover groups of the top-level random test
DEFAULT_GROUPS = [
    "command_cg",
    "status_cg",
    "swap_cg",
    "truncation_cg",
    "settings_cg",
    "sync_cg",
    "search_cg",
    "host_cg",
    "reset_cg",
    "landing_cg",
]
ANONYMOUS_PREFIX = "__vlAnonCG_"


def parse_entry(line):
    """Fields and count of one 'C' line, or None for other lines."""
    if not line.startswith("C '"):
        return None
    key, _, count = line[2:].rstrip("\n").rpartition(" ")
    key = key.strip("'")
    fields = {}
    for part in key.split("\x01"):
        name, sep, value = part.partition("\x02")
        if sep:
            fields[name] = value
    return fields, int(count)


def read_bins(paths):
    """Count of every covergroup bin, keyed by (group, point, bin)."""
    counts = collections.OrderedDict()
    for path in paths:
        try:
            handle = open(path, encoding="latin-1")
        except OSError as error:
            sys.exit(f"cover_points: cannot read {path}: {error}")
        with handle:
            for line in handle:
                entry = parse_entry(line)
                if entry is None:
                    continue
                fields, count = entry
                if fields.get("t") != "covergroup" or "h" not in fields:
                    continue
                group, _, rest = fields["h"].partition(".")
                point, _, name = rest.partition(".")
                if group.startswith(ANONYMOUS_PREFIX):
                    group = group[len(ANONYMOUS_PREFIX):]
                key = (group, point, fields.get("bin", name))
                counts[key] = counts.get(key, 0) + count
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("data", nargs="+", help="coverage data files")
    parser.add_argument("--require", nargs="*", default=DEFAULT_GROUPS,
                        help="covergroups that must be present")
    args = parser.parse_args()

    counts = read_bins(args.data)
    if not counts:
        sys.exit("cover_points: no covergroup data in " + " ".join(args.data))

    points = collections.OrderedDict()
    for (group, point, name), count in counts.items():
        points.setdefault((group, point), []).append((name, count))

    total_bins = 0
    total_hit = 0
    for (group, point), bins in points.items():
        hit = [f"{name}={count}" for name, count in bins if count > 0]
        missed = [name for name, count in bins if count == 0]
        total_bins += len(bins)
        total_hit += len(hit)
        print(f"cover {group}.{point}: {len(hit)} of {len(bins)} bins hit")
        print(f"  hit: {', '.join(hit) if hit else '-'}")
        print(f"  missed: {', '.join(missed) if missed else '-'}")

    # Bins never hit are listed, and only missing data fails the run
    present = {group for group, _ in points}
    absent = [group for group in args.require if group not in present]
    print(f"cover points: {total_hit} of {total_bins} bins hit in {len(points)} points "
          f"of {len(present)} groups")
    if absent:
        print("cover_points: no data for " + ", ".join(absent))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

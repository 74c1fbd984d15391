#!/usr/bin/env python3
"""Cover points of the top-level tests, from Verilator coverage data files."""
import argparse
import collections
import fnmatch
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
    "rate_cg",
    "trk_limit_cg",
    "loop_limit_cg",
]
ANONYMOUS_PREFIX = "__vlAnonCG_"

# Bins that cannot occur, with the reason. A rule names a group, a point and one
# glob per component bin (one for a plain point, one per crossed point for a
# cross). A rule that matches no bin, or an excluded bin that is hit, fails the
# report, because either means the reason no longer holds.
NON_CHANNEL = "{acq,abort,latch,unknown}"
EXCLUDED = [
    ("command_cg", "opcode_state_outcome", (NON_CHANNEL, "{tracking,syncing}", "*"),
     "the channel state is sampled only for TRK, RECFG, STOP and SYNC, others count as idle"),
    ("command_cg", "opcode_state_outcome", ("{acq,abort,trk,sync,stop,latch,unknown}", "*",
                                            "replaced"),
     "OK_REPLACED answers only a RECFG that replaces a pending shadow"),
    ("command_cg", "opcode_state_outcome", ("recfg", "idle", "{ok,replaced}"),
     "RECFG of an idle channel is BAD_STATE"),
    ("command_cg", "opcode_state_outcome", ("{abort,trk,sync,recfg,stop,latch,unknown}", "*",
                                            "search"),
     "ABORTED, CAPTURE_ERROR and BAD_SEARCH answer only an ACQ"),
    ("command_cg", "opcode_state_outcome", ("abort", "idle", "{field,state}"),
     "ABORT has no checks and is always acknowledged OK"),
    ("command_cg", "opcode_state_outcome", ("latch", "idle", "{field,state}"),
     "LATCH has no checks and is always acknowledged OK"),
    ("command_cg", "opcode_state_outcome", ("unknown", "idle", "{ok,state}"),
     "an unknown opcode is always BAD_OPCODE"),
    ("command_cg", "opcode_state_outcome", ("stop", "idle", "ok"),
     "STOP of an idle channel is BAD_STATE"),
    ("command_cg", "opcode_state_outcome", ("stop", "{tracking,syncing}", "{field,state}"),
     "STOP checks only the channel range, which an out-of-range channel fails as idle, and idle"),
    ("command_cg", "opcode_state_outcome", ("sync", "idle", "ok"),
     "SYNC of an idle channel is BAD_STATE"),
    ("truncation_cg", "kind_truncated", ("{restart,wipe}", "auto_1"),
     "SYNC needs tcoh of one period and RECFG cannot change tcoh while syncing, so the restart "
     "and the wipe end a one-period interval"),
    ("sync_cg", "length_k_outcome", ("illegal", "*", "{accepted,result,wiped}"),
     "a SYNC with a length outside 2 to 1,800 is BAD_CODE"),
    ("sync_cg", "length_k_outcome", ("*", "illegal", "{accepted,result,wiped}"),
     "a SYNC with K of 0 is BAD_CODE"),
    ("search_cg", "mode_fold_spc", ("sideband", "*", "{spc[0],spc[1]}"),
     "sideband mode needs spc 4 (bin spc[2]), so an ACQ at spc 1 or 2 is BAD_SEARCH and is "
     "not sampled"),
]


def expand(pattern):
    """Globs of a pattern with one {a,b} alternative list at most."""
    if "{" not in pattern:
        return [pattern]
    head, _, rest = pattern.partition("{")
    choices, _, tail = rest.partition("}")
    return [head + choice + tail for choice in choices.split(",")]


def one_match(value, glob):
    """Bin names carry brackets (k[0]), so only * is a wildcard."""
    return fnmatch.fnmatchcase(value, glob.replace("[", "[[]")) if "*" in glob else value == glob


def matches(patterns, components):
    if len(patterns) != len(components):
        return False
    return all(any(one_match(value, glob) for glob in expand(pattern))
               for pattern, value in zip(patterns, components))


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
                name = fields.get("bin", name)
                components = tuple(fields["Cb"].split(",")) if "Cb" in fields else (name,)
                key = (group, point, name)
                counts[key] = counts.get(key, 0) + count
                COMPONENTS[key] = components
    return counts


COMPONENTS = {}


def exclusion_of(group, point, name):
    """Index of the first rule that excludes a bin, or None."""
    for index, (rule_group, rule_point, patterns, _) in enumerate(EXCLUDED):
        if (rule_group, rule_point) == (group, point) and \
                matches(patterns, COMPONENTS[(group, point, name)]):
            return index
    return None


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
    total_excluded = 0
    excluded_hit = []
    rule_uses = [0] * len(EXCLUDED)
    for (group, point), bins in points.items():
        hit = [f"{name}={count}" for name, count in bins if count > 0]
        missed = []
        excluded = 0
        for name, count in bins:
            rule = exclusion_of(group, point, name)
            if rule is not None:
                rule_uses[rule] += 1
                excluded += 1
                if count > 0:
                    excluded_hit.append(f"{group}.{point}.{name}")
            elif count == 0:
                missed.append(name)
        total_bins += len(bins)
        total_hit += len(hit)
        total_excluded += excluded
        print(f"cover {group}.{point}: {len(hit)} of {len(bins)} bins hit, {excluded} excluded")
        print(f"  hit: {', '.join(hit) if hit else '-'}")
        print(f"  missed: {', '.join(missed) if missed else '-'}")

    # Bins never hit are listed, and only missing data fails the run
    present = {group for group, _ in points}
    absent = [group for group in args.require if group not in present]
    print(f"cover points: {total_hit} of {total_bins} bins hit in {len(points)} points "
          f"of {len(present)} groups")
    print(f"cover points: {total_excluded} bins excluded as unable to occur, "
          f"{total_hit} of {total_bins - total_excluded} other bins hit")
    status = 0
    for index, uses in enumerate(rule_uses):
        if uses == 0 and EXCLUDED[index][0] in present:
            print(f"cover_points: exclusion matches no bin: {EXCLUDED[index][:3]}")
            status = 1
    for name in excluded_hit:
        print(f"cover_points: excluded bin was hit: {name}")
        status = 1
    if absent:
        print("cover_points: no data for " + ", ".join(absent))
        return 1
    return status


if __name__ == "__main__":
    sys.exit(main())

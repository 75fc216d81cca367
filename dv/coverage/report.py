#!/usr/bin/env python3
"""Line, branch, cover-point and covergroup report from a merged Verilator coverage file."""
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0

# Test plan cover points: report name and the end of the cover's hierarchical name
COVER_POINTS = {
    "cover_evict_crossing_snoop": "c_evict_crossing_snoop",
    "cover_bi_victim_inflight": "u_cover_bi_inflight.c_hit",
    "cover_zero_with_widen": "c_zero_with_widen",
    "cover_atomic_to_modified": "c_atomic_to_modified",
    "cover_double_error_broadcast": "c_double_error_broadcast",
}

# Covergroups of the test plan, each of which must be in the data
COVERGROUPS = (
    "cg_request",
    "cg_atomic_state",
    "cg_outcome",
    "cg_ecc",
    "cg_snoop_answer",
    "cg_snoop_crossing",
    "cg_retry",
    "cg_ack_wait",
    "cg_atomic",
    "cg_victim",
    "cg_tracker",
    "cg_chain",
    "cg_behind_bi",
    "cg_early_release",
    "cg_floor",
    "cg_memory",
    "cg_io_burst",
    "cg_io_strobe",
    "cg_io_response",
    "cg_io_full",
    "cg_walk",
    "cg_auto_ways",
    "cg_inject",
    "cg_register",
)


def file_list(paths):
    files = set()
    for path in paths:
        words = Path(path).read_text().split()
        for option, word in zip([""] + words, words):
            if option == "-f":
                files |= file_list([word])
            elif word.endswith(".sv"):
                files.add(word)
    return files


def function_lines(source, name):
    lines = Path(source).read_text().splitlines()
    pattern = re.compile(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(")
    for first, text in enumerate(lines, 1):
        if pattern.search(text):
            for last in range(first, len(lines) + 1):
                if "endfunction" in lines[last - 1]:
                    return first, last
    return None


def exclusions(path):
    """Rows of file, lines (first-last, or function NAME) and reason, and of
    covergroup bins that cannot be reached (bin, name pattern, reason)."""
    ranges = []
    bins = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            sys.exit(f"error: {path}:{number} needs file, lines and a reason")
        if fields[0] == "bin":
            bins.append((number, fields[1]))
            continue
        if fields[1].startswith("function "):
            found = function_lines(fields[0], fields[1].split()[1])
            if not found:
                sys.exit(f"error: {path}:{number} names a function that {fields[0]} lacks")
            ranges.append((fields[0], *found))
            continue
        first, _, last = fields[1].partition("-")
        ranges.append((fields[0], int(first), int(last or first)))
    return ranges, bins


def main(data, exclusion_file, *file_lists):
    rtl = file_list(file_lists)
    excluded, unreachable = exclusions(exclusion_file)
    points = defaultdict(int)
    user = defaultdict(int)
    groups = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in Path(data).read_text().splitlines():
        match = pattern.match(line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        count = int(match.group(2))
        if fields.get("t") == "user":
            user[fields.get("h", "")] += count
        elif fields.get("t") == "covergroup":
            if fields.get("bin_type") in ("ignore", "illegal"):
                continue
            if not fields.get("h"):
                sys.exit(f"error: covergroup bin without a name in {data}: {line!r}")
            groups[fields["h"]] += count
        elif fields.get("t") in ("line", "branch") and fields.get("f") in rtl:
            key = (fields["t"], fields["f"], int(fields["l"]), fields.get("n"), fields.get("o"))
            points[key] += count

    misses = []
    print("RTL coverage over the files of " + ", ".join(file_lists))
    for kind in ("line", "branch"):
        total = hit = dropped = 0
        per_file = defaultdict(lambda: [0, 0])
        for (point_kind, name, line, _, _), count in points.items():
            if point_kind != kind:
                continue
            if any(name == f and first <= line <= last for f, first, last in excluded):
                dropped += 1
                continue
            total += 1
            hit += count > 0
            per_file[name][0] += 1
            per_file[name][1] += count > 0
        if total == 0:
            sys.exit(f"error: no {kind} coverage points for the RTL in {data}")
        percent = 100.0 * hit / total
        print(f"{kind}: {percent:.1f}% ({hit} of {total} points, {dropped} excluded)")
        for name in sorted(per_file):
            count, covered = per_file[name]
            if covered < count:
                print(f"  {name}: {100.0 * covered / count:.1f}% ({count - covered} missed)")
        if percent < TARGET:
            misses.append(f"coverage_{kind}: {percent:.1f}% is under {TARGET:.0f}%")

    print("cover points:")
    for name, label in COVER_POINTS.items():
        counts = [count for scope, count in user.items() if scope.endswith("." + label)]
        if not counts:
            sys.exit(f"error: cover point {name} ({label}) is not in {data}")
        print(f"  {name}: {sum(counts)} hits")
        if sum(counts) == 0:
            misses.append(f"{name}: not hit")

    print("covergroups:")
    used = set()
    total_bins = total_hit = total_dropped = 0
    for group in COVERGROUPS:
        names = sorted(name for name in groups if name.split(".", 1)[0] == group)
        if not names:
            sys.exit(f"error: covergroup {group} is not in {data}")
        total = hit = dropped = 0
        for name in names:
            rows = [number for number, pattern in unreachable if fnmatch.fnmatchcase(name, pattern)]
            if rows:
                used.update(rows)
                dropped += 1
                continue
            total += 1
            hit += groups[name] > 0
            if groups[name] == 0:
                misses.append(f"{name}: not hit")
        print(f"  {group}: {hit} of {total} bins hit, {dropped} unreachable")
        total_bins += total
        total_hit += hit
        total_dropped += dropped
    stale = [number for number, _ in unreachable if number not in used]
    if stale:
        sys.exit(f"error: {exclusion_file} lines {stale} match no covergroup bin")
    print(f"bins: {total_hit} of {total_bins} hit, {total_dropped} unreachable")

    for miss in misses:
        print(f"MISS {miss}")
    print(f"coverage: {len(misses)} misses")
    return 1 if misses else 0


if __name__ == "__main__":
    if len(sys.argv) < 4:
        sys.exit("usage: report.py merged.dat exclusions.tsv file.f...")
    sys.exit(main(*sys.argv[1:]))

#!/usr/bin/env python3
"""Line and branch figures of the RTL and the cover points hit, from a merged coverage file."""

import argparse
import fnmatch
import sys
from collections import defaultdict

TARGET = 90.0


def parse_points(path):
    """Yield the fields and count of every point in a coverage data file."""
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            if not line.startswith("C '"):
                raise ValueError(f"{path}:{number}: unparsed line")
            end = line.rfind("' ")
            if end < 3:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in line[3:end].split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            try:
                count = int(line[end + 2:])
            except ValueError as exc:
                raise ValueError(f"{path}:{number}: bad count") from exc
            yield fields, count


def expand_lines(spec, first):
    """Line numbers of a span such as '12,15-17', or the point's own line."""
    if not spec:
        return [first]
    lines = []
    for part in spec.split(","):
        low, _, high = part.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    """Exclusions as (file pattern, first line, last line, reason)."""
    rules = []
    with open(path, encoding="utf-8") as rules_file:
        for number, line in enumerate(rules_file, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if len(parts) < 3 or len(parts[2]) < 10:
                raise ValueError(f"{path}:{number}: an exclusion needs a file, lines and a reason")
            pattern, span, _reason = parts
            if span == "all":
                rules.append((pattern, 0, 1 << 30))
            else:
                low, _, high = span.partition("-")
                rules.append((pattern, int(low), int(high or low)))
    return rules


def excluded(rules, path, line):
    return any(fnmatch.fnmatch(path, pattern) and low <= line <= high for pattern, low, high in rules)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-file", default="dv/top/tb_cover.svh")
    parser.add_argument("--report", required=True)
    args = parser.parse_args()

    rules = read_exclusions(args.exclusions)

    # Gather the points of the RTL and of the cover groups
    line_counts = defaultdict(lambda: defaultdict(list))
    branches = defaultdict(lambda: [0, 0])
    bins = {}
    excluded_points = 0
    for fields, count in parse_points(args.data):
        path = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "covergroup" and path.endswith(args.cover_file):
            bins[fields.get("h", "")] = bins.get(fields.get("h", ""), 0) + count
            continue
        if not path.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        first = int(fields.get("l", "0"))
        span = [line for line in expand_lines(fields.get("S", ""), first) if not excluded(rules, path, line)]
        if not span:
            excluded_points += 1
            continue
        # Lines come from the blocks and from the arms of every branch
        for line in span:
            line_counts[(path, line)][fields.get("h", "")].append(count)
        if kind == "branch":
            # A branch point is one arm of an if or case, told apart by its column and arm
            key = (path, first, fields.get("n", ""), fields.get("o", ""))
            entry = branches[key]
            entry[0] = 1
            entry[1] += count

    if not line_counts or not branches:
        print("coverage: no line or branch points of rtl/ in the data")
        return 1

    # Count a line as hit when, in some instance, every block that holds it ran
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _line), by_module in line_counts.items():
        per_file[path][1] += 1
        if any(min(counts) > 0 for counts in by_module.values()):
            per_file[path][0] += 1
    for (path, *_rest), (_one, count) in branches.items():
        per_file[path][3] += 1
        if count > 0:
            per_file[path][2] += 1

    lines_hit = sum(v[0] for v in per_file.values())
    lines_total = sum(v[1] for v in per_file.values())
    branches_hit = sum(v[2] for v in per_file.values())
    branches_total = sum(v[3] for v in per_file.values())
    line_figure = percent(lines_hit, lines_total)
    branch_figure = percent(branches_hit, branches_total)

    # Write the table per file, lowest line figure first
    with open(args.report, "w", encoding="utf-8") as report:
        report.write(f"{'file':60} {'lines':>15} {'branches':>15}\n")
        for path, (lh, lt, bh, bt) in sorted(per_file.items(), key=lambda kv: percent(kv[1][0], kv[1][1])):
            report.write(f"{path:60} {lh:6}/{lt:<6} {percent(lh, lt):5.1f}% {bh:6}/{bt:<6} {percent(bh, bt):5.1f}%\n")
        report.write(f"{'total':60} {lines_hit:6}/{lines_total:<6} {line_figure:5.1f}% "
                     f"{branches_hit:6}/{branches_total:<6} {branch_figure:5.1f}%\n")
        report.write(f"\npoints excluded: {excluded_points}\n\ncover points\n")
        for name in sorted(bins):
            report.write(f"{'hit ' if bins[name] else 'MISS'} {name} {bins[name]}\n")

    # Print the cover points by group, and the bins never hit
    groups = defaultdict(lambda: [0, 0])
    for name, count in bins.items():
        group = ".".join(name.split(".")[:2])
        groups[group][1] += 1
        if count:
            groups[group][0] += 1
    if not bins:
        print("coverage: no cover points of the test plan in the data")
        return 1
    for group, (hit, total) in sorted(groups.items()):
        print(f"coverage: cover {group}: {hit} of {total} bins hit")
    missed = sorted(name for name, count in bins.items() if count == 0)
    for name in missed:
        print(f"coverage: cover bin not hit: {name}")

    print(f"coverage: cover points {len(bins) - len(missed)} of {len(bins)} bins hit")
    print(f"coverage: lines {lines_hit} of {lines_total} ({line_figure:.1f}%), "
          f"branches {branches_hit} of {branches_total} ({branch_figure:.1f}%), "
          f"{excluded_points} points excluded, table in {args.report}")
    verdict = "pass" if line_figure >= TARGET and branch_figure >= TARGET else "miss"
    print(f"coverage: {verdict} against {TARGET:.0f}% of lines and branches "
          f"(lines {line_figure:.1f}%, branches {branch_figure:.1f}%)")
    return 0 if verdict == "pass" else 3


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as error:
        print(f"coverage: {error}")
        sys.exit(1)

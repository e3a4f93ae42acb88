#!/usr/bin/env python3
# =============================================================================
# cov_report.py : RTL line and branch coverage per unit
# =============================================================================
import argparse
import collections
import glob
import re
import sys

TARGET = 90.0


# -----------------------------------------------------------------------------
# Coverage points
# -----------------------------------------------------------------------------
def read_points(path):
    """Points of rtl/ files, merged over instances and tests."""
    points = collections.defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.startswith("C "):
                continue
            match = pattern.match(line)
            if not match:
                sys.exit(f"FAILED: unparsed coverage line in {path}: {line[:80]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            source = fields.get("f", "")
            if not source.startswith("rtl/"):
                continue
            kind = fields.get("t", "")
            if kind not in ("line", "branch"):
                sys.exit(f"FAILED: coverage type {kind!r} in {path}, only line and branch are expected")
            key = (source, int(fields["l"]), int(fields.get("n", "0")), kind, fields.get("o", ""))
            points[key] += int(match.group(2))
    return points


# -----------------------------------------------------------------------------
# Exclusions: file, line or range or *, then the reason
# -----------------------------------------------------------------------------
def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3:
                sys.exit(f"FAILED: {path}:{number} needs a file, a line range and a reason")
            source, span, reason = parts
            if span == "*":
                first, last = 0, 1 << 30
            elif re.fullmatch(r"\d+(-\d+)?", span):
                bounds = [int(x) for x in span.split("-")]
                first, last = bounds[0], bounds[-1]
            else:
                sys.exit(f"FAILED: {path}:{number} has no line range: {span}")
            rules.append({"file": source, "first": first, "last": last, "reason": reason,
                          "where": f"{path}:{number}", "used": 0})
    return rules


def excluded(rules, key):
    for rule in rules:
        if key[0] == rule["file"] and rule["first"] <= key[1] <= rule["last"]:
            rule["used"] += 1
            return True
    return False


def unit_of(source):
    return source.split("/")[1]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("exclusions")
    parser.add_argument("uncovered")
    args = parser.parse_args()

    points = read_points(args.merged)
    if not points:
        sys.exit("FAILED: no RTL coverage points in " + args.merged)
    rules = read_exclusions(args.exclusions)

    table = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    missed = []
    for key, count in sorted(points.items()):
        row = table[unit_of(key[0])]
        if excluded(rules, key):
            row["excluded"] += 1
            continue
        row[key[3]][1] += 1
        if count:
            row[key[3]][0] += 1
        else:
            missed.append(key)

    print(f"{'unit':<12} {'lines':>15} {'branches':>15} {'both':>8} {'excluded':>9}")
    total = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    below = []
    for unit in sorted(table):
        row = table[unit]
        hit = row["line"][0] + row["branch"][0]
        count = row["line"][1] + row["branch"][1]
        both = percent(hit, count)
        print(f"{unit:<12} {row['line'][0]:>6}/{row['line'][1]:<6} {percent(*row['line']):5.1f}%"
              f"  {row['branch'][0]:>6}/{row['branch'][1]:<6} {percent(*row['branch']):5.1f}%"
              f" {both:6.1f}% {row['excluded']:>9}")
        for kind in ("line", "branch"):
            total[kind][0] += row[kind][0]
            total[kind][1] += row[kind][1]
        total["excluded"] += row["excluded"]
        if both < TARGET:
            below.append(unit)
    hit = total["line"][0] + total["branch"][0]
    count = total["line"][1] + total["branch"][1]
    print(f"{'overall':<12} {total['line'][0]:>6}/{total['line'][1]:<6} {percent(*total['line']):5.1f}%"
          f"  {total['branch'][0]:>6}/{total['branch'][1]:<6} {percent(*total['branch']):5.1f}%"
          f" {percent(hit, count):6.1f}% {total['excluded']:>9}")

    with open(args.uncovered, "w") as handle:
        for source, line, column, kind, comment in missed:
            handle.write(f"{source}:{line}:{column} {kind} {comment}\n")
    print(f"{len(missed)} points never reached, listed in {args.uncovered}")

    # Files that carry continuous assignments only, or that no build reads
    sources = {key[0] for key in points}
    bare = [name for name in sorted(glob.glob("rtl/*/*.v")) if name not in sources]
    if bare:
        print("files without a coverage point: " + " ".join(bare))

    status = 0
    for rule in rules:
        if not rule["used"]:
            print(f"FAILED: exclusion {rule['where']} matches no coverage point")
            status = 1
    if below:
        print(f"units below {TARGET:.0f}%: {' '.join(below)}")
    for kind in ("line", "branch"):
        figure = percent(*total[kind])
        if figure < TARGET:
            print(f"TARGET MISSED: {kind} coverage {figure:.1f}% below {TARGET:.0f}%")
            status = 1
    if status == 0:
        print(f"PASSED: line and branch coverage at or above {TARGET:.0f}%")
    return status


if __name__ == "__main__":
    sys.exit(main())

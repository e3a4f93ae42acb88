#!/usr/bin/env python3
# =============================================================================
# cov_report.py : RTL line, branch and toggle coverage per module
# =============================================================================
import argparse
import collections
import os
import re
import sys

TARGET = 90.0
KINDS = ("line", "branch", "toggle")


# -----------------------------------------------------------------------------
# Modules of the file lists
# -----------------------------------------------------------------------------
def read_list(path, files, seen):
    if path in seen:
        return
    seen.add(path)
    if not os.path.isfile(path):
        sys.exit(f"FAILED: file list {path} not found")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("//")[0].strip()
            if not text:
                continue
            words = text.split()
            if words[0] == "-f" and len(words) == 2:
                read_list(words[1], files, seen)
            elif len(words) == 1 and words[0].endswith(".v"):
                if words[0] not in files:
                    files.append(words[0])
            else:
                sys.exit(f"FAILED: unparsed line {path}:{number}: {text}")


def read_modules(lists):
    files = []
    seen = set()
    for path in lists:
        read_list(path, files, seen)
    modules = {}
    for source in files:
        if not os.path.isfile(source):
            sys.exit(f"FAILED: {source} of the file lists not found")
        with open(source, encoding="latin-1") as handle:
            names = re.findall(r"^\s*module\s+(\w+)", handle.read(), re.M)
        if len(names) != 1:
            sys.exit(f"FAILED: {source} holds {len(names)} modules, one is expected")
        modules[source] = names[0]
    return modules


# -----------------------------------------------------------------------------
# Coverage points, merged over instances and tests
# -----------------------------------------------------------------------------
def read_points(path):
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
            source = os.path.normpath(fields.get("f", ""))
            if not source.startswith("rtl/"):
                continue
            kind = fields.get("t", "")
            if kind not in KINDS:
                sys.exit(f"FAILED: coverage type {kind!r} in {path}, only {', '.join(KINDS)} are expected")
            key = (source, int(fields["l"]), int(fields.get("n", "0")), kind, fields.get("o", ""))
            points[key] += int(match.group(2))
    return points


# -----------------------------------------------------------------------------
# Exclusions: file, line or range or *, the text of the line in quotes
# (optional), then the reason
# -----------------------------------------------------------------------------
def read_exclusions(path, modules):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            where = f"{path}:{number}"
            if len(parts) < 3:
                sys.exit(f"FAILED: {where} needs a file, a line range and a reason")
            source, span, reason = parts
            if source not in modules:
                sys.exit(f"FAILED: {where} names {source}, which no RTL file list holds")
            if span == "*":
                first, last = 0, 1 << 30
            elif re.fullmatch(r"\d+(-\d+)?", span):
                bounds = [int(x) for x in span.split("-")]
                first, last = bounds[0], bounds[-1]
            else:
                sys.exit(f"FAILED: {where} has no line range: {span}")
            # A quoted fragment must still stand on the first line of the range
            quoted = re.match(r'"([^"]+)"\s+(.+)', reason)
            if quoted and span != "*":
                with open(source, encoding="latin-1") as text_file:
                    lines = text_file.read().split("\n")
                if first > len(lines) or quoted.group(1) not in lines[first - 1]:
                    sys.exit(f"FAILED: {where}: line {first} of {source} no longer holds \"{quoted.group(1)}\"")
                reason = quoted.group(2)
            rules.append({"file": source, "first": first, "last": last, "whole": span == "*",
                          "reason": reason, "where": where, "used": 0})
    return rules


def excluded(rules, key):
    for rule in rules:
        if key[0] == rule["file"] and rule["first"] <= key[1] <= rule["last"]:
            rule["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cell(pair):
    if not pair[1]:
        return f"{'-':>15}"
    return f"{pair[0]:>6}/{pair[1]:<6}{percent(*pair):5.1f}%"


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("exclusions")
    parser.add_argument("uncovered")
    parser.add_argument("lists", nargs="+")
    args = parser.parse_args()

    modules = read_modules(args.lists)
    points = read_points(args.merged)
    if not points:
        sys.exit("FAILED: no RTL coverage points in " + args.merged)

    # An include file with statements of its own gets a row of its own
    for source in sorted({key[0] for key in points}):
        if source.endswith(".vh") and os.path.isfile(source):
            modules[source] = os.path.basename(source)
    rules = read_exclusions(args.exclusions, modules)
    status = 0

    stray = sorted({key[0] for key in points} - set(modules))
    for source in stray:
        print(f"FAILED: {source} carries coverage points but no RTL file list holds it")
        status = 1

    # Toggle points count only in files without a line or branch point
    procedural = {key[0] for key in points if key[3] != "toggle"}
    table = {source: {"line": [0, 0], "branch": [0, 0], "toggle": [0, 0], "excluded": 0}
             for source in modules}
    missed = []
    for key, count in sorted(points.items()):
        if key[0] not in table:
            continue
        if key[3] == "toggle" and key[0] in procedural:
            continue
        row = table[key[0]]
        if excluded(rules, key):
            row["excluded"] += 1
            continue
        row[key[3]][1] += 1
        if count:
            row[key[3]][0] += 1
        else:
            missed.append(key)

    print(f"{'module':<24} {'lines':>15} {'branches':>15} {'toggles':>15} {'excluded':>9}")
    total = {kind: [0, 0] for kind in KINDS}
    total["excluded"] = 0
    below = []
    for source in sorted(modules, key=lambda name: (name.split("/")[1], modules[name])):
        row = table[source]
        print(f"{modules[source]:<24} {cell(row['line'])} {cell(row['branch'])} {cell(row['toggle'])}"
              f" {row['excluded']:>9}")
        for kind in KINDS:
            total[kind][0] += row[kind][0]
            total[kind][1] += row[kind][1]
            if row[kind][1] and percent(*row[kind]) < TARGET:
                below.append(f"{modules[source]} ({kind})")
        total["excluded"] += row["excluded"]
    print(f"{'overall':<24} {cell(total['line'])} {cell(total['branch'])} {cell(total['toggle'])}"
          f" {total['excluded']:>9}")

    with open(args.uncovered, "w") as handle:
        for source, line, column, kind, comment in missed:
            handle.write(f"{source}:{line}:{column} {kind} {comment}\n")
    print(f"{len(missed)} points never reached, listed in {args.uncovered}")

    # A module without any point needs a stated reason
    for source in sorted(modules):
        row = table[source]
        if any(row[kind][1] for kind in KINDS) or row["excluded"]:
            continue
        reason = [rule for rule in rules if rule["file"] == source and rule["whole"]]
        if reason:
            reason[0]["used"] += 1
            print(f"no coverage point in {modules[source]} ({source}): {reason[0]['reason']}")
        else:
            print(f"FAILED: {modules[source]} ({source}) has no coverage point and no exclusion")
            status = 1

    for rule in rules:
        if not rule["used"]:
            print(f"FAILED: exclusion {rule['where']} matches no coverage point")
            status = 1
    if below:
        print(f"modules below {TARGET:.0f}%: {', '.join(below)}")
    for kind in KINDS:
        figure = percent(*total[kind])
        if figure < TARGET:
            print(f"TARGET MISSED: {kind} coverage {figure:.1f}% below {TARGET:.0f}%")
            status = 1
    if status == 0:
        print(f"PASSED: line, branch and toggle coverage at or above {TARGET:.0f}%, "
              f"{len(modules)} modules of the file lists")
    return status


if __name__ == "__main__":
    sys.exit(main())

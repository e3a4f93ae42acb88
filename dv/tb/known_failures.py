#!/usr/bin/env python3
# =============================================================================
# known_failures.py : verdict of a failed run against the known failures
# =============================================================================
import os
import re
import sys

# A run line: run, exit status, /allowed failure line/, reason. A cover line:
# cover:POINT, reason.
RUN_LINE = re.compile(r"^(\S+)\s+(\d+)\s+/((?:[^/\\]|\\.)+)/\s+(\S.*)$")
COVER_LINE = re.compile(r"^cover:(\S+)\s+(\S.*)$")

# Lines that tell of a failure, in the testbench logs and from the runners
FAILURE = re.compile(r"^(ERROR|FAIL|FAILED|TARGET MISSED|COVER MISSED|TIMEOUT|BUILD FAILED)\b|%Error|"
                     r"Assertion failed|first assertion failure|Aborting|Segmentation fault|core dumped")
TOP_END = re.compile(r"^(PASS|FAIL) qm_top \S+: (\d+) errors$")


class ListError(Exception):
    pass


def read_list(path):
    """Run and cover entries of the list. A line of neither form is an error."""
    runs, covers = {}, {}
    if not os.path.isfile(path):
        raise ListError(f"no known-failure list {path}")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            cover = COVER_LINE.match(line)
            run = RUN_LINE.match(line)
            if cover:
                covers[cover.group(1)] = cover.group(2)
            elif run:
                try:
                    allowed = re.compile(run.group(3).replace("\\/", "/"))
                except re.error as error:
                    raise ListError(f"{path}:{number}: bad pattern: {error}")
                runs[run.group(1)] = (int(run.group(2)), allowed, run.group(4))
            else:
                raise ListError(f"{path}:{number}: neither 'RUN STATUS /LINE/ REASON' nor 'cover:POINT REASON'")
    return runs, covers


def entry_for(runs, label):
    """A line names the test (first word of the label) or the run (label joined by +)."""
    return runs.get(label.replace(" ", "+")) or runs.get(label.split(" ")[0])


def read_lines(paths):
    lines = []
    for path in paths:
        if os.path.isfile(path):
            with open(path, errors="replace") as handle:
                lines += [line.rstrip("\n") for line in handle]
    return lines


def judge(entry, lines, status, name=None):
    """Known when the run failed exactly as the entry allows. The exit status
    must be the listed one, and every failure line but the closing one must
    match the allowed pattern. A top-level run closes with no errors, and a
    unit test or check (given its name) with its FAILED line."""
    check_end = re.compile(rf"^FAILED: {re.escape(name)}( seed \d+)?$") if name else None
    failures = [line for line in lines if FAILURE.search(line)]
    closing = []
    for line in failures:
        end = TOP_END.match(line)
        if not name and end and end.group(1) == "FAIL" and end.group(2) == "0":
            closing.append(line)
        elif name and check_end.match(line):
            closing.append(line)
    others = [line for line in failures if line not in closing]
    if entry is None:
        return False, others[0] if others else None
    want, allowed, _ = entry
    foreign = [line for line in others if not allowed.search(line)]
    if foreign:
        return False, foreign[0]
    if status != want:
        return False, f"exit status {status}, listed {want}"
    if not any(allowed.search(line) for line in others):
        return False, "no line of the listed failure"
    if not closing:
        return False, "no closing line"
    return True, next(line for line in others if allowed.search(line))


def verdict_run(list_path, label, log, status, limit):
    """pass, known or fail of one top-level run, then the line shown for it."""
    lines = read_lines([log])
    if status == 0:
        ends = [line for line in lines if TOP_END.match(line)]
        return "pass", ends[-1] if ends else ""
    runs, _ = read_list(list_path)
    entry = entry_for(runs, label)
    known, why = judge(entry, lines, status)
    if known:
        return "known", f"{why} ({entry[2]})"
    if status == 124:
        return "fail", f"timeout after {limit} s" if limit else "timeout"
    if why is None:
        ends = [line for line in lines if TOP_END.match(line)]
        why = ends[-1] if ends else f"exit status {status}"
    return "fail", why


def verdict_check(list_path, name, result, status, unit_dir):
    """pass, known or fail of one unit test or check of make test. The result
    holds the tail of a failed unit seed, so the whole log of that seed is
    read as well."""
    if status == 0:
        return "pass", ""
    runs, _ = read_list(list_path)
    entry = runs.get(name)
    lines = read_lines([result])
    if unit_dir:
        for line in lines:
            seed = re.match(rf"^FAILED: {re.escape(name)} seed (\d+)$", line)
            if seed:
                lines += read_lines([os.path.join(unit_dir, f"run_{seed.group(1)}.log")])
                break
    known, why = judge(entry, lines, status, name)
    if known:
        return "known", f"{why} ({entry[2]})"
    return "fail", why or f"exit status {status}"


def main(argv):
    try:
        if len(argv) >= 6 and argv[1] == "run":
            result, why = verdict_run(argv[2], argv[3], argv[4], int(argv[5]), argv[6] if len(argv) > 6 else "")
        elif len(argv) in (6, 7) and argv[1] == "check":
            result, why = verdict_check(argv[2], argv[3], argv[5], int(argv[4]), argv[6] if len(argv) > 6 else "")
        elif len(argv) == 3 and argv[1] == "list":
            read_list(argv[2])
            return 0
        else:
            print("usage: known_failures.py run LIST LABEL LOG STATUS [LIMIT] | check LIST NAME STATUS RESULT [UNIT_DIR] | "
                  "list LIST", file=sys.stderr)
            return 2
    except (ListError, ValueError) as error:
        print(f"fail\tFAILED: {error}")
        return 1
    print(f"{result}\t{why}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))

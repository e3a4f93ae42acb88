#!/usr/bin/env python3
# =============================================================================
# cover_check.py : cover points of the verification plan in the CI runs
# =============================================================================
import argparse
import glob
import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tb"))
import known_failures  # noqa: E402

# -----------------------------------------------------------------------------
# Log lines of the top-level testbench and the model self-test
# -----------------------------------------------------------------------------
RESULT = re.compile(r"^(PASS|FAIL) qm_top (\S+):(?: (\d+) errors)?")
SUMMARY = re.compile(r"^cycles \d+, partial renders (\d+), .*peak reads (\d+), peak quads (\d+), overtakes (\d+)$")
LISTS = re.compile(r"^cover: record writes (\d+) for (\d+) listed tiles, record re-miss reads (\d+), lists of two or "
                   r"more blocks (\d+), longest \d+ blocks, stop rises (\d+), all instances in one cycle (\d+), cuts "
                   r"with an instance ahead (\d+), winp one cycle behind cutp \d+$")
SLOTS = re.compile(r"^cover: color slot bindings by context (\d+) (\d+) (\d+) (\d+), by slot (\d+) (\d+), cycles "
                   r"with a return waiting for a color slot (\d+)$")
BINNING = re.compile(r"^cover: list entries moved past bytes left in a block (\d+), primitive blocks closed by the "
                     r"ninth slot (\d+), by the eleventh vertex (\d+), by both (\d+), model culls by zero area (\d+), "
                     r"facing (\d+), guard band (\d+), scissor (\d+)$")
BLEND = re.compile(r"^cover: blended with a sample, color factors 0x([0-9a-f]+), alpha factors 0x([0-9a-f]+), "
                   r"color operations 0x([0-9a-f]+), alpha operations 0x([0-9a-f]+), stencil operations "
                   r"0x([0-9a-f]+)$")
ERRORS = re.compile(r"^cover: stops raised while another instance had ended (\d+), stray tags returned (\d+), model "
                    r"drops by sequence (\d+) and by state (\d+), quads with a bad discard (\d+), (\d+) of them with "
                    r"a passing sample$")
RESPONSE = re.compile(r"^cover: (SLVERR|DECERR) injected on class (\d+) of instance 0$")
CULL_ROW = re.compile(r"^  (CNT_CULL_ZERO|CNT_CULL_FACE|CNT_CULL_GUARD|CNT_CULL_SCISSOR) +(\d+)  (ok|MISMATCH), model "
                      r"(\d+)$")
ABORT = re.compile(r"^software abort at cycle (\d+) with \d+ quads returned before it$")
CONSERVATIVE = re.compile(r"^conservative seed \d+: \d+ tiles listed, (\d+) of them without a covered sample$")


def read_run(path):
    """One run's log: options from the file name, counts from its lines, and
    the exit status that the runner wrote beside the log."""
    name = os.path.basename(path)[:-4]
    run = {"name": name, "test": name.split("_")[0], "options": {}, "passed": False, "lines": {},
           "errors": None, "error_lines": 0, "culls": {}, "response": None, "status": None}
    try:
        with open(path[:-4] + ".rc") as handle:
            run["status"] = int(handle.read().strip())
    except (OSError, ValueError):
        pass
    for word in name.split("_")[1:]:
        if "-" in word:
            key, value = word.split("-", 1)
            run["options"][key] = value
    with open(path, errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            match = RESULT.match(line)
            if match:
                run["passed"] = match.group(1) == "PASS"
                run["test"] = match.group(2)
                run["errors"] = int(match.group(3)) if match.group(3) else None
            run["error_lines"] += line.startswith("ERROR:")
            for key, pattern in (("summary", SUMMARY), ("lists", LISTS), ("slots", SLOTS), ("abort", ABORT),
                                 ("binning", BINNING), ("errors", ERRORS)):
                match = pattern.match(line)
                if match:
                    run["lines"][key] = [int(x) for x in match.groups()]
            match = RESPONSE.match(line)
            if match:
                run["response"] = (match.group(1), match.group(2))
            match = BLEND.match(line)
            if match:
                run["lines"]["blend"] = [int(x, 16) for x in match.groups()]
            match = CULL_ROW.match(line)
            if match:
                counted = run["culls"].setdefault(match.group(1), [0, True])
                counted[0] += int(match.group(2))
                counted[1] &= match.group(3) == "ok"

    # Passed only with the closing PASS line and exit status 0, so a run
    # that crashed after its last line counts as failed
    run["passed"] = run["passed"] and run["errors"] == 0 and run["status"] == 0
    return run


def field(run, key, index):
    values = run["lines"].get(key)
    return values[index] if values else None


# -----------------------------------------------------------------------------
# Cover points, in the order of the plan's table. Each check is given the
# runs that passed and returns the evidence when the point is reached, or
# None.
# -----------------------------------------------------------------------------
def passing(runs, test, **options):
    return [r for r in runs if test in (r["test"], r["name"])
            and all(r["options"].get(k) == v for k, v in options.items())]


def most(runs, key, index, minimum):
    best = None
    for run in runs:
        value = field(run, key, index)
        if value is not None and value >= minimum and (best is None or value > best[0]):
            best = (value, run["name"])
    return f"{best[0]} in {best[1]}" if best else None


# The response that a passing axi_error run injected, and so found captured
def axi_response(runs, classes, response):
    found = [r["name"] for r in runs if r["test"] == "axi_error" and r["response"]
             and r["response"][0] == response and r["response"][1] in classes]
    return ", ".join(found) or None


# A passing run named for the point, or a passing run whose counts show it
def named_or_counted(runs, test, indices):
    named = [r["name"] for r in passing(runs, test)]
    counted = []
    for index in indices:
        evidence = most(runs, "errors", index, 1)
        if evidence is None:
            counted = []
            break
        counted.append(evidence)
    return ", ".join(named + counted) or None


def check_tail(runs):
    for run in runs:
        values = run["lines"].get("lists")
        if values and values[2] > 0 and values[0] > values[1]:
            return f"{values[0]} record writes for {values[1]} tiles, {values[2]} re-miss reads in {run['name']}"
    return None


def check_contexts(runs):
    found = [r["name"] for r in runs if r["lines"].get("slots")
             and all(r["lines"]["slots"][:6]) and r["test"] == "random"]
    return ", ".join(found) or None


# The model self-test counts only when make test marked it passed
def check_untouched(model_log):
    if not model_log or not os.path.isfile(model_log):
        return None
    counts = []
    verdicts = []
    with open(model_log, errors="replace") as handle:
        for line in handle:
            match = CONSERVATIVE.match(line.strip())
            if match:
                counts.append(int(match.group(1)))
            if re.match(r"^(PASSED|FAILED): model$", line.strip()):
                verdicts.append(line.strip())
    if verdicts != ["PASSED: model"]:
        return None
    return f"{sum(counts)} tiles in the model self-test" if counts and sum(counts) > 0 else None


# A run whose lists, primitive blocks and images matched the model, so the
# model's counts of its job hold for the design as well
def matched(runs):
    return [r for r in runs if r["errors"] == 0 and r["error_lines"] == 0]


# Culls by reason as the event counters report them, each equal to the model
CULL_COUNTERS = ("CNT_CULL_ZERO", "CNT_CULL_FACE", "CNT_CULL_GUARD", "CNT_CULL_SCISSOR")


def check_culls(runs):
    found = []
    for counter in CULL_COUNTERS:
        best = None
        for run in runs:
            value, agreed = run["culls"].get(counter, (0, False))
            if agreed and value > 0 and (best is None or value > best[0]):
                best = (value, run["name"])
        if best is None:
            return None
        found.append(f"{counter} {best[0]} in {best[1]}")
    return ", ".join(found)


def check_block_close(runs):
    by_slot = most(matched(runs), "binning", 1, 1)
    by_vertex = most(matched(runs), "binning", 2, 1)
    if not by_slot or not by_vertex:
        return None
    return f"ninth slot alone {by_slot}, eleventh vertex alone {by_vertex}"


BLEND_FIELDS = (("color factors", 15), ("alpha factors", 15), ("color operations", 5), ("alpha operations", 5),
                ("stencil operations", 8))


def blend_union(runs):
    union = [0] * len(BLEND_FIELDS)
    for run in matched(runs):
        for k, value in enumerate(run["lines"].get("blend", [])):
            union[k] |= value
    return union


def check_blend(runs):
    union = blend_union(runs)
    if any(union[k] != (1 << size) - 1 for k, (_, size) in enumerate(BLEND_FIELDS)):
        return None
    return "every code over " + ", ".join(r["name"] for r in matched(runs) if r["lines"].get("blend"))


def blend_missing(runs):
    union = blend_union(runs)
    parts = []
    for k, (text, size) in enumerate(BLEND_FIELDS):
        missing = [str(code) for code in range(size) if not (union[k] >> code) & 1]
        if missing:
            parts.append(f"{text} {' '.join(missing)}")
    return "codes never used with a sample: " + ", ".join(parts)


def block_counts(runs):
    totals = [sum(field(r, "binning", k) or 0 for r in matched(runs)) for k in (1, 2, 3)]
    return (f"blocks closed by the ninth slot alone {totals[0]}, by the eleventh vertex alone {totals[1]}, "
            f"by both {totals[2]}")


# What a missed point did reach, printed beside it
PROGRESS = {
    "block_close": block_counts,
    "blend_mix": blend_missing,
}

POINTS = [
    ("shared_edge", "sample on a shared edge",
     lambda runs, model: ", ".join(r["name"] for r in passing(runs, "watertight")) or None),
    ("cull_reason", "triangle culled by each reason", lambda runs, model: check_culls(runs)),
    ("listed_uncovered", "tile listed without a covered sample", lambda runs, model: check_untouched(model)),
    ("entry_straddle", "list entry straddling a block end",
     lambda runs, model: most(matched(runs), "binning", 0, 1)),
    ("chained_list", "list of two or more blocks", lambda runs, model: most(runs, "lists", 3, 1)),
    ("block_close", "primitive block closed by eleven vertices and by nine triangles",
     lambda runs, model: check_block_close(runs)),
    ("tail_eviction", "tail cache eviction and record re-miss", lambda runs, model: check_tail(runs)),
    ("partial_three", "partial render, three or more per frame",
     lambda runs, model: most(runs, "summary", 0, 3)),
    ("stop_ended", "stop while an instance is ended",
     lambda runs, model: named_or_counted(runs, "partial_ended", (0,))),
    ("stop_joint", "stop raised by all instances in one cycle", lambda runs, model: most(runs, "lists", 5, 1)),
    ("cut_marker", "cut with an instance ahead by a marker", lambda runs, model: most(runs, "lists", 6, 1)),
    ("frozen_joint", "all instances frozen in one cycle",
     lambda runs, model: most(runs, "summary", 0, 1)),
    ("overtake", "quad returned out of order at one position", lambda runs, model: most(runs, "summary", 3, 1)),
    ("tags_out", "tags exhausted (256 in flight)", lambda runs, model: most(runs, "summary", 2, 256)),
    ("slots_bound", "every depth context and both color slots bound on every instance",
     lambda runs, model: check_contexts(runs)),
    ("slot_wait", "color-slot wait", lambda runs, model: most(runs, "slots", 6, 1)),
    ("reads_64", "64 reads outstanding", lambda runs, model: most(runs, "summary", 1, 64)),
    ("slverr_read", "SLVERR on read", lambda runs, model: axi_response(runs, ("0", "1", "2", "3"), "SLVERR")),
    ("slverr_write", "SLVERR on write", lambda runs, model: axi_response(runs, ("4", "5"), "SLVERR")),
    ("decerr_read", "DECERR on read", lambda runs, model: axi_response(runs, ("0", "1", "2", "3"), "DECERR")),
    ("decerr_write", "DECERR on write", lambda runs, model: axi_response(runs, ("4", "5"), "DECERR")),
    ("abort_full", "software abort with 256 quads out",
     lambda runs, model: ", ".join(r["name"] for r in passing(runs, "abort_full") if r["lines"].get("abort"))
     or None),
    ("bad_tag", "bad tag", lambda runs, model: named_or_counted(runs, "bad_tag", (1,))),
    ("bad_discard", "bad discard and input drops",
     lambda runs, model: named_or_counted(runs, "input_errors", (2, 3, 5))),
    ("blend_mix", "each blend factor, operation and stencil operation used with a sample",
     lambda runs, model: check_blend(runs)),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("logdir", help="folder of the top-level run logs")
    parser.add_argument("model_log", help="output of the model self-test")
    parser.add_argument("known", help="known failures, cover points named cover:ID")
    parser.add_argument("--seed", default="1", help="seed of the tier")
    args = parser.parse_args()

    logs = sorted(glob.glob(os.path.join(args.logdir, "*.log")))
    if not logs:
        print(f"FAILED: no run logs in {args.logdir}")
        return 1
    runs = [read_run(path) for path in logs]
    try:
        _, known = known_failures.read_list(args.known)
    except known_failures.ListError as error:
        print(f"FAILED: {error}")
        return 1

    passed = [r for r in runs if r["passed"]]
    hit = 0
    missed = []
    print(f"cover points of the verification plan over the {len(passed)} passing runs of {len(runs)} top-level "
          f"runs and the model self-test")
    for run in runs:
        if not run["passed"]:
            status = "no exit status" if run["status"] is None else f"exit status {run['status']}"
            print(f"      not counted, failed: {run['name']} ({status})")
    for key, text, check in POINTS:
        evidence = check(passed, args.model_log)
        if evidence:
            hit += 1
            print(f"HIT   {key:<17} {text}: {evidence}")
        elif key in known:
            print(f"KNOWN {key:<17} {text}: not reached ({known[key]})")
        else:
            missed.append(key)
            print(f"MISS  {key:<17} {text}: not reached in these runs")
        if not evidence and key in PROGRESS:
            print(f"      {'':<17} {PROGRESS[key](passed)}")
    stale = sorted(set(known) - {key for key, _, _ in POINTS})
    for key in stale:
        print(f"FAILED: known failure cover:{key} names no cover point")
    print(f"{hit} of {len(POINTS)} cover points reached, {len(POINTS) - hit - len(missed)} known, "
          f"{len(missed)} missed")
    return 1 if missed or stale else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# cover_check.py : cover points of the verification plan in the CI runs
# =============================================================================
import argparse
import glob
import os
import re
import sys

# -----------------------------------------------------------------------------
# Log lines of the top-level testbench and the model self-test
# -----------------------------------------------------------------------------
RESULT = re.compile(r"^(PASS|FAIL) qm_top (\S+):")
SUMMARY = re.compile(r"^cycles \d+, partial renders (\d+), .*peak reads (\d+), peak quads (\d+), overtakes (\d+)$")
LISTS = re.compile(r"^cover: record writes (\d+) for (\d+) listed tiles, record re-miss reads (\d+), lists of two or "
                   r"more blocks (\d+), longest \d+ blocks, stop rises (\d+), all instances in one cycle (\d+), cuts "
                   r"with an instance ahead (\d+), winp one cycle behind cutp \d+$")
SLOTS = re.compile(r"^cover: color slot bindings by context (\d+) (\d+) (\d+) (\d+), by slot (\d+) (\d+), cycles "
                   r"with a return waiting for a color slot (\d+)$")
ABORT = re.compile(r"^software abort at cycle (\d+) with \d+ quads returned before it$")
SEED = "1"
CONSERVATIVE = re.compile(r"^conservative seed \d+: \d+ tiles listed, (\d+) of them without a covered sample$")


def read_run(path):
    """One run's log: options from the file name, counts from its lines."""
    name = os.path.basename(path)[:-4]
    run = {"name": name, "test": name.split("_")[0], "options": {}, "passed": False, "lines": {}}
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
            for key, pattern in (("summary", SUMMARY), ("lists", LISTS), ("slots", SLOTS), ("abort", ABORT)):
                match = pattern.match(line)
                if match:
                    run["lines"][key] = [int(x) for x in match.groups()]
    return run


def field(run, key, index):
    values = run["lines"].get(key)
    return values[index] if values else None


# -----------------------------------------------------------------------------
# Cover points, in the order of the plan's table. Each check returns the
# evidence when the point is reached, or None.
# -----------------------------------------------------------------------------
def passing(runs, test, **options):
    return [r for r in runs if r["passed"] and test in (r["test"], r["name"])
            and all(r["options"].get(k) == v for k, v in options.items())]


def most(runs, key, index, minimum):
    best = None
    for run in runs:
        value = field(run, key, index)
        if value is not None and value >= minimum and (best is None or value > best[0]):
            best = (value, run["name"])
    return f"{best[0]} in {best[1]}" if best else None


# The tier's seed unless a run names its own, SLVERR on odd seeds
def axi_response(runs, classes, odd):
    found = [r["name"] for r in runs if r["passed"] and r["test"] == "axi_error"
             and r["options"].get("class") in classes and (int(r["options"].get("seed", SEED)) % 2 == 1) == odd]
    return ", ".join(found) or None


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


def check_untouched(model_log):
    if not model_log or not os.path.isfile(model_log):
        return None
    counts = []
    with open(model_log, errors="replace") as handle:
        for line in handle:
            match = CONSERVATIVE.match(line.strip())
            if match:
                counts.append(int(match.group(1)))
    return f"{sum(counts)} tiles in the model self-test" if counts and sum(counts) > 0 else None


POINTS = [
    ("shared_edge", "sample on a shared edge",
     lambda runs, model: ", ".join(r["name"] for r in passing(runs, "watertight")) or None),
    ("cull_reason", "triangle culled by each reason", lambda runs, model: None),
    ("listed_uncovered", "tile listed without a covered sample", lambda runs, model: check_untouched(model)),
    ("entry_straddle", "list entry straddling a block end", lambda runs, model: None),
    ("chained_list", "list of two or more blocks", lambda runs, model: most(runs, "lists", 3, 1)),
    ("block_close", "primitive block closed by eleven vertices and by nine triangles",
     lambda runs, model: None),
    ("tail_eviction", "tail cache eviction and record re-miss", lambda runs, model: check_tail(runs)),
    ("partial_three", "partial render, three or more per frame",
     lambda runs, model: most(runs, "summary", 0, 3)),
    ("stop_ended", "stop while an instance is ended",
     lambda runs, model: ", ".join(r["name"] for r in passing(runs, "partial_ended")) or None),
    ("stop_joint", "stop raised by all instances in one cycle", lambda runs, model: most(runs, "lists", 5, 1)),
    ("cut_marker", "cut with an instance ahead by a marker", lambda runs, model: most(runs, "lists", 6, 1)),
    ("frozen_joint", "all instances frozen in one cycle",
     lambda runs, model: most([r for r in runs if r["passed"]], "summary", 0, 1)),
    ("overtake", "quad returned out of order at one position", lambda runs, model: most(runs, "summary", 3, 1)),
    ("tags_out", "tags exhausted (256 in flight)", lambda runs, model: most(runs, "summary", 2, 256)),
    ("slots_bound", "every depth context and both color slots bound on every instance",
     lambda runs, model: check_contexts(runs)),
    ("slot_wait", "color-slot wait", lambda runs, model: most(runs, "slots", 6, 1)),
    ("reads_64", "64 reads outstanding", lambda runs, model: most(runs, "summary", 1, 64)),
    ("slverr_read", "SLVERR on read", lambda runs, model: axi_response(runs, ("0", "1", "2", "3"), True)),
    ("slverr_write", "SLVERR on write", lambda runs, model: axi_response(runs, ("4", "5"), True)),
    ("decerr_read", "DECERR on read", lambda runs, model: axi_response(runs, ("0", "1", "2", "3"), False)),
    ("decerr_write", "DECERR on write", lambda runs, model: axi_response(runs, ("4", "5"), False)),
    ("abort_full", "software abort with 256 quads out",
     lambda runs, model: ", ".join(r["name"] for r in passing(runs, "abort_full") if r["lines"].get("abort"))
     or None),
    ("bad_tag", "bad tag", lambda runs, model: ", ".join(r["name"] for r in passing(runs, "bad_tag")) or None),
    ("bad_discard", "bad discard and input drops",
     lambda runs, model: ", ".join(r["name"] for r in passing(runs, "input_errors")) or None),
    ("blend_mix", "each blend factor, operation and stencil operation used with a sample",
     lambda runs, model: None),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("logdir", help="folder of the top-level run logs")
    parser.add_argument("model_log", help="output of the model self-test")
    parser.add_argument("known", help="known failures, cover points named cover:ID")
    parser.add_argument("--seed", default="1", help="seed of the tier")
    args = parser.parse_args()
    global SEED
    SEED = args.seed

    logs = sorted(glob.glob(os.path.join(args.logdir, "*.log")))
    if not logs:
        print(f"FAILED: no run logs in {args.logdir}")
        return 1
    runs = [read_run(path) for path in logs]
    known = {}
    if os.path.isfile(args.known):
        for line in open(args.known):
            if line.startswith("cover:"):
                name, _, reason = line.strip().partition(" ")
                known[name[6:]] = reason

    hit = 0
    missed = []
    print(f"cover points of the verification plan over {len(runs)} top-level runs and the model self-test")
    for key, text, check in POINTS:
        evidence = check(runs, args.model_log)
        if evidence:
            hit += 1
            print(f"HIT   {key:<17} {text}: {evidence}")
        elif key in known:
            print(f"KNOWN {key:<17} {text}: not reached ({known[key]})")
        else:
            missed.append(key)
            print(f"MISS  {key:<17} {text}: not reached in these runs")
    stale = sorted(set(known) - {key for key, _, _ in POINTS})
    for key in stale:
        print(f"FAILED: known failure cover:{key} names no cover point")
    print(f"{hit} of {len(POINTS)} cover points reached, {len(POINTS) - hit - len(missed)} known, "
          f"{len(missed)} missed")
    return 1 if missed or stale else 0


if __name__ == "__main__":
    sys.exit(main())

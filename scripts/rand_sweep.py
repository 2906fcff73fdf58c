#!/usr/bin/env python3
import argparse
import collections
import itertools
import json
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import parse_known  # noqa: E402

TEST = "rand_block"

# FEATURES OF A SCENARIO
# The names and bins of the covergroup in dv/coverage/rand_cover.svh, in its order.
ON_OFF = ("off", "on")
FEATURES = {
    "scan": ON_OFF,
    "lbist": ON_OFF,
    "ctrl0": ON_OFF,
    "ctrl1": ON_OFF,
    "ctrl2": ON_OFF,
    "pause": ON_OFF,
    "diag": ("none", "pins", "memory"),
    "sched": ON_OFF,
    "bus": ("serial", "parallel"),
    "master": ("tap", "sequencer", "takeover"),
    "reset": ("none", "sys", "trst"),
}
# Bins that the scenario draw never gives: the TAP takes over only after a
# pattern set has come back, and never in a scenario with a reset.
EXCLUDED = {
    ("scan", "master", "off", "takeover"),
    ("master", "reset", "takeover", "sys"),
    ("master", "reset", "takeover", "trst"),
}
ALL_UNITS = {"scan": "on", "lbist": "on", "ctrl0": "on", "ctrl1": "on", "ctrl2": "on",
             "pause": "on", "sched": "on"}
def write_list(path, first, seeds, simulator):
    """One entry a seed, with the options that every entry of the test in its list
    shares. Options that fix part of the scenario differ between the entries, so
    the sweep leaves them to the seed. The seed also seeds the draws, so that a
    failing seed keeps its scenario as a list entry with the same +RAND_SEED."""
    shared = None
    with open(os.path.join(ROOT, "dv", "tests", "rand.list")) as handle:
        for raw in handle:
            words = raw.split("#", 1)[0].split()
            if words and words[0] == TEST:
                options = [word for word in words[2:] if not re.fullmatch(r"[a-z]+", word)]
                shared = options if shared is None else [word for word in shared if word in options]
    if shared is None:
        sys.exit(f"rand-sweep: no entry of {TEST} in dv/tests/rand.list")
    with open(path, "w") as handle:
        for seed in range(first, first + seeds):
            handle.write(" ".join([TEST, str(seed), simulator, f"+RAND_SEED={seed}"] + shared)
                         + "\n")


RUN_LINE = re.compile(r"^(\S+)\s+" + TEST + r" seed (\d+) \S+\s+([\d.]+) s")


def read_features(log, errors, seed):
    """Returns the scenarios of one seed's log, each a dictionary of feature values."""
    scenarios = []
    with open(log, errors="replace") as handle:
        for line in handle:
            if not line.startswith("FEATURES"):
                continue
            values = dict(word.split("=", 1) for word in line.split()[1:] if "=" in word)
            if set(values) != set(FEATURES) or any(
                    values[name] not in bins for name, bins in FEATURES.items()):
                errors.append(f"seed {seed}: unparsed line: {line.strip()}")
                continue
            scenarios.append(values)
    return scenarios


def first_error(log):
    """The first error line of a failing run, without paths and time, with the
    assertion's name where the next line gives its scope."""
    if not os.path.exists(log):
        return ""
    with open(log, errors="replace") as handle:
        lines = [line.strip() for line in handle]
    for index, line in enumerate(lines):
        if re.match(r"(\[\d+\] )?(ERROR|%Error|Error|TEST FAILED)", line):
            text = re.sub(r"/\S*/", "", line)
            text = re.sub(r"^ERROR: \S+ \[\d+\] ", "", text)
            text = re.sub(r"^\[\d+\] %Error: \S+ Assertion failed in \S+ (\[\d+\] )?", "", text)
            scope = re.search(r"Scope: (\S+)", lines[index + 1]) if index + 1 < len(lines) else None
            if scope and "Assert" in line:
                text += " " + scope.group(1).split(".")[-1]
            return text[:160]
    return ""


def main():
    parser = argparse.ArgumentParser(description="Sums up a seed sweep of the random test.")
    parser.add_argument("out", help="output folder of the sweep's run")
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "tests", "known_failures.list"))
    parser.add_argument("--write-list", nargs=3, metavar=("FIRST", "SEEDS", "SIMULATOR"),
                        help="write the sweep's list into the output folder and stop")
    args = parser.parse_args()
    if args.write_list:
        first, seeds, simulator = args.write_list
        os.makedirs(args.out, exist_ok=True)
        write_list(os.path.join(args.out, "sweep.list"), int(first), int(seeds), simulator)
        return 0

    errors = []
    results_path = os.path.join(args.out, "results.json")
    if not os.path.exists(results_path):
        print(f"rand-sweep: no results in {results_path}")
        return 1
    with open(results_path) as handle:
        results = json.load(handle)
    errors += [entry["error"] for entry in results if "error" in entry]
    runs = [entry for entry in results if entry.get("name") == TEST]

    # Seconds of each run, from the runner's lines
    seconds = {}
    log_path = os.path.join(args.out, "run.log")
    if os.path.exists(log_path):
        with open(log_path, errors="replace") as handle:
            for line in handle:
                match = RUN_LINE.match(line)
                if match and match.group(1) not in ("BUILD-ERROR", "NOT-RUN"):
                    seconds[int(match.group(2))] = float(match.group(3))

    # Crosses of every pair of features, in seeds of the passing runs
    passed = [entry for entry in runs if entry["result"] == "PASS"]
    failed = [entry for entry in runs if entry["result"] != "PASS"]
    pairs = list(itertools.combinations(FEATURES, 2))
    hits = collections.Counter()
    together = 0
    for entry in passed:
        scenarios = read_features(os.path.join(entry["folder"], "test.log"), errors, entry["seed"])
        if not scenarios:
            errors.append(f"seed {entry['seed']} passed with no FEATURES line")
        seen = set()
        for values in scenarios:
            for first, second in pairs:
                seen.add((first, second, values[first], values[second]))
        hits.update(seen)
        if any(all(values[name] == value for name, value in ALL_UNITS.items())
               and values["diag"] != "none" for values in scenarios):
            together += 1

    # REPORT
    if passed:
        print(f"Seeds hitting each cross, of {len(passed)} passing:")
        bins = 0
        never = 0
        for first, second in pairs:
            cells = []
            for a, b in itertools.product(FEATURES[first], FEATURES[second]):
                count = hits[(first, second, a, b)]
                if (first, second, a, b) in EXCLUDED:
                    cells.append(f"{a}/{b} -")
                    continue
                cells.append(f"{a}/{b} {count}")
                bins += 1
                never += not count
            print(f"  {first + '_' + second:<14} " + ", ".join(cells))
        print(f"  {'all_units':<14} {together}")
        print(f"{bins - never} of {bins} bins hit ({len(EXCLUDED)} excluded by the draw, marked -)")
        print()

    known = parse_known(args.known)
    for entry in sorted(failed, key=lambda entry: entry["seed"]):
        seed = entry["seed"]
        reason = known.get((TEST, seed), known.get(TEST))
        note = "new" if reason is None else f"known: {reason}"
        print(f"FAILED seed {seed} {entry['result']} ({entry['reason']}), {note}")
        error = first_error(os.path.join(entry["folder"], "test.log"))
        if error:
            print(f"  {error}")
    for error in errors:
        print(f"ERROR {error}")
    if seconds:
        print(f"{sum(seconds.values()) / len(seconds):.1f} s a seed, "
              f"longest {max(seconds.values()):.1f} s (seed {max(seconds, key=seconds.get)})")
    print(f"rand-sweep: {len(passed)} passed, {len(failed)} failed of {len(runs)} seeds")
    if failed:
        print("failing seeds: " + " ".join(str(entry["seed"]) for entry in
                                          sorted(failed, key=lambda entry: entry["seed"])))
    return 1 if failed or errors or not runs else 0


if __name__ == "__main__":
    sys.exit(main())

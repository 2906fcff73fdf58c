#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# STAGES
# Each stage runs its own jobs on a share of the cores. The shares follow the processor
# time of each stage, about 53 minutes for coverage, 40 for the tests, 27 for the
# planted bugs and 17 for the proofs, so that the long stages end at about the same time.
# The proofs keep two jobs because their longest proof sets their wall-clock time. The
# shares add up to more than one machine, so that a stage that ends early leaves few cores
# idle. Coverage starts first, so that it takes the lock of the Verilator build that it
# shares with the tests and builds it with its own jobs.
SHARES = {
    "coverage": 0.5,
    "test": 0.375,
    "mutants": 0.25,
    "formal": 0.25,
    "lint": 0.25,
    "elab": 0.125,
}
ORDER = ["coverage", "test", "mutants", "formal", "lint", "elab"]


class Stage:
    def __init__(self, name, jobs, log):
        self.name = name
        self.jobs = jobs
        self.log = log
        self.code = None
        self.wall = 0.0
        self.cpu = 0.0


def command(stage):
    jobs = str(stage.jobs)
    if stage.name in ("lint", "elab"):
        return ["make", "-j", jobs, stage.name]
    return ["make", stage.name, f"JOBS={jobs}"]


def run(stage, lock):
    environment = dict(os.environ, FORMAL_JOBS=str(stage.jobs))
    start = time.monotonic()
    with open(stage.log, "w") as log:
        process = subprocess.Popen(command(stage), cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=environment)
        # wait4 gives the processor time of the stage with every process it waited for.
        _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    stage.code = process.returncode
    stage.wall = time.monotonic() - start
    stage.cpu = usage.ru_utime + usage.ru_stime
    with lock:
        with open(stage.log, errors="replace") as handle:
            sys.stdout.write(f"==== {stage.name}\n" + handle.read())
        print(f"==== {stage.name}: {'passed' if stage.code == 0 else 'FAILED'} in "
              f"{minutes(stage.wall)} wall, {minutes(stage.cpu)} processor time", flush=True)


def minutes(seconds):
    return f"{int(seconds // 60)}:{int(seconds % 60):02d}"


def main():
    parser = argparse.ArgumentParser(description="Runs the CI stages side by side and times each.")
    parser.add_argument("stages", nargs="+", choices=ORDER)
    # The cores this process may run on, which a container or taskset can make fewer than
    # the machine's.
    parser.add_argument("--cores", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--logs", default=os.path.join(ROOT, "build", "ci"))
    args = parser.parse_args()
    os.makedirs(args.logs, exist_ok=True)

    stages = [Stage(name, max(1, round(args.cores * SHARES[name])),
                    os.path.join(args.logs, f"{name}.log"))
              for name in ORDER if name in args.stages]
    print(f"stages on {args.cores} cores: "
          + ", ".join(f"{stage.name} {stage.jobs} jobs" for stage in stages), flush=True)
    lock = threading.Lock()
    start = time.monotonic()
    threads = [threading.Thread(target=run, args=(stage, lock)) for stage in stages]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    wall = time.monotonic() - start

    # SUMMARY
    print(f"{'stage':<10} {'result':<8} {'wall':>8} {'processor':>10}")
    for stage in stages:
        print(f"{stage.name:<10} {'passed' if stage.code == 0 else 'FAILED':<8} "
              f"{minutes(stage.wall):>8} {minutes(stage.cpu):>10}")
    print(f"{'all':<10} {'':<8} {minutes(wall):>8} {minutes(sum(s.cpu for s in stages)):>10}")
    return 0 if all(stage.code == 0 for stage in stages) else 1


if __name__ == "__main__":
    sys.exit(main())

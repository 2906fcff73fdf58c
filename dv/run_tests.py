#!/usr/bin/env python3
import argparse
import collections
import fcntl
import glob
import hashlib
import json
import os
import queue
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TB_TOP = "shk_tb"
PASS_LINE = "TEST PASSED"
FAIL_LINE = "TEST FAILED"
DEFAULT_TIMEOUT = 600
BUILD_TIMEOUT = 3600
COVERAGE_OPTIONS = ["--coverage-line", "--coverage-user"]
COVERAGE_FILE = "coverage.dat"
COMPILE_BYTES = 2**30  # memory to allow for one compile job of a Verilator build


class Test:
    def __init__(self, source, name, seed, simulator):
        self.source = source
        self.name = name
        self.seed = seed
        self.simulator = simulator
        self.build_options = []
        self.plusargs = []
        self.timeout = None
        self.random_init = False
        self.default_table = False
        self.result = None
        self.reason = ""
        self.seconds = 0.0
        self.folder = ""
        self.known = None
        self.top = TB_TOP

    def label(self):
        return f"{self.name} seed {self.seed} {self.simulator}"


def main_simulator():
    name = os.environ.get("SIM_NAME", "")
    check = os.environ.get("SIM_CHECK", "")
    run = os.environ.get("SIM_RUN", "")
    if not (name and check and run):
        sys.exit("run_tests: SIM_NAME, SIM_CHECK and SIM_RUN are not set; run it through make")
    return name, shlex.split(check), shlex.split(run), shlex.split(os.environ.get("SIM_RANDOM_INIT", ""))


def dpi_library_option():
    """The main simulator's option that loads a compiled C model, {lib} standing for its path."""
    return shlex.split(os.environ.get("SIM_DPI_LIB", ""))


# TEST LISTS
def parse_list(path, simulator_name, errors):
    tests = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            where = f"{os.path.relpath(path, ROOT)}:{number}"
            words = line.split()
            if len(words) < 2 or not re.fullmatch(r"\d+", words[1]):
                errors.append(f"{where}: expected 'name seed [simulator] [options]'")
                continue
            test = Test(where, words[0], int(words[1]), simulator_name)
            for word in words[2:]:
                if word in (simulator_name, "sim"):
                    test.simulator = simulator_name
                elif word == "verilator":
                    test.simulator = "verilator"
                elif word == "table=default":
                    test.default_table = True
                    test.build_options.append("+define+DEFAULT_TABLE")
                elif word == "table=small":
                    pass
                elif word == "init=random":
                    test.random_init = True
                elif re.fullmatch(r"top=\w+", word):
                    test.top = word.split("=")[1]
                    file_list = testbench_list(test.top)
                    if not os.path.exists(file_list):
                        errors.append(f"{where}: no file list {os.path.relpath(file_list, ROOT)}")
                        test = None
                        break
                elif re.fullmatch(r"timeout=\d+", word):
                    test.timeout = int(word.split("=")[1])
                elif re.fullmatch(r"-G\w+=\S+", word) or word.startswith("+define+"):
                    test.build_options.append(word)
                elif word.startswith("+"):
                    test.plusargs.append(word)
                else:
                    errors.append(f"{where}: unknown option '{word}'")
                    test = None
                    break
            if test:
                tests.append(test)
    return tests


# An entry "name # reason" marks every seed of a test, and "name seed # reason"
# that seed alone.
def parse_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for raw in handle:
                text, _, reason = raw.partition("#")
                words = text.split()
                if len(words) > 1 and words[1].isdigit():
                    known[(words[0], int(words[1]))] = reason.strip()
                elif words:
                    known[words[0]] = reason.strip()
    return known


# PROCESSES
# Each command runs in a process group of its own, so that a time-out ends the
# simulator with its children, and a stopped run leaves nothing behind.
running = set()


def stop_all(signal_number, _frame):
    for pid in list(running):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    print(f"run_tests: stopped by signal {signal_number}", flush=True)
    os._exit(128 + signal_number)


class Usage:
    """Exit code, wall-clock and processor time of one command."""
    def __init__(self):
        self.code = None
        self.wall = 0.0
        self.cpu = 0.0
        self.peak = 0


def run_logged(command, log_path, cwd, timeout, usage=None):
    """Returns the exit code, or None after a time-out."""
    usage = usage if usage is not None else Usage()
    with open(log_path, "w") as log:
        log.write("$ " + shlex.join(command) + "\n")
        log.flush()
        start = time.monotonic()
        process = subprocess.Popen(
            command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL, start_new_session=True)
        running.add(process.pid)
        expired = threading.Event()

        def expire():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, expire)
        timer.start()
        try:
            # wait4 gives the processor time and peak memory of the command with its children.
            _, status, resources = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
            running.discard(process.pid)
        process.returncode = os.waitstatus_to_exitcode(status)
        usage.wall = time.monotonic() - start
        usage.cpu = resources.ru_utime + resources.ru_stime
        usage.peak = resources.ru_maxrss * 1024
        usage.code = None if expired.is_set() else process.returncode
        return usage.code


# Each testbench top has its file list beside the main one, named after it.
def testbench_list(top):
    return os.path.join(ROOT, "dv", f"{top}.f")


def sources(args, top):
    if args.gate:
        return ["-F", args.gate, "-F", gate_testbench_path(args.out, top)]
    files = ["-F", os.path.join(args.rtl, "shk.f"), "-F", testbench_list(top)]
    return files


# NETLIST RUNS
# A netlist run takes a file list of the netlist and its cell models in place of
# the RTL. The checkers bind to RTL internals, so the testbench list is copied
# without them, and GATE_NETLIST is defined for testbench code that reaches into
# the design.
GATE_DEFINE = "+define+GATE_NETLIST"


def gate_testbench_path(out, top):
    return os.path.join(out, "_build", f"{top}.gate.f")


def write_gate_testbench_list(out, top):
    source = testbench_list(top)
    folder = os.path.dirname(source)
    target = gate_testbench_path(out, top)
    lines = []
    with open(source) as handle:
        for raw in handle:
            line = raw.strip()
            if not line or line.startswith(("#", "//")) or "checkers/" in line:
                continue
            if line.startswith("+incdir+"):
                line = "+incdir+" + os.path.join(folder, line[len("+incdir+"):])
            elif line.startswith(("-F ", "-f ")):
                line = line[:3] + os.path.join(folder, line[3:].strip())
            elif not line.startswith(("-", "+")):
                line = os.path.join(folder, line)
            lines.append(line)
    os.makedirs(os.path.dirname(target), exist_ok=True)
    with open(target, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def with_top(command, top):
    return [top if index and command[index - 1] == "--top" else word
            for index, word in enumerate(command)]


# The cover points bind into the units of the block under either testbench.
COVER_SOURCE = os.path.join(ROOT, "dv", "coverage", "shk_cover.sv")


# The testbench itself counts no lines or branches. Its inlined tasks would
# otherwise add a counter to every copy of every line, in every build.
TESTBENCH_COVERAGE_OFF = os.path.join(ROOT, "dv", "coverage", "testbench_off.vlt")


# Every Verilator build counts coverage, so that the Verilator entries of a test run
# and a coverage run share their builds.
def add_coverage_options(test):
    test.build_options += COVERAGE_OPTIONS + [TESTBENCH_COVERAGE_OFF, COVER_SOURCE]


# A Verilator build of the main testbench with parameters runs only a few tests. Each
# test group (dv/tests/GROUP_tests.svh, its tests named GROUP_*) that none of them
# belongs to is left out with SKIP_GROUP_TESTS, since every group's tests are
# inlined into one large function. The build with the default parameters keeps every
# group, so that the test and coverage runs share it.
def skip_unused_groups(tests):
    groups = sorted(os.path.basename(path)[:-len("_tests.svh")]
                    for path in glob.glob(os.path.join(ROOT, "dv", "tests", "*_tests.svh")))
    users = {}
    for test in tests:
        if test.simulator == "verilator" and test.top == TB_TOP:
            users.setdefault(build_key(test), []).append(test)
    for key, members in users.items():
        if not any(option.startswith("-G") for option in key[2]):
            continue
        used = {test.name.split("_", 1)[0] for test in members}
        if not used <= set(groups):
            continue
        skipped = [f"+define+SKIP_{group.upper()}_TESTS" for group in groups if group not in used]
        for test in members:
            test.build_options += skipped


# In coverage mode every entry runs on a Verilator build with coverage, and entries
# that differ only in their simulator or start state run once.
def coverage_tests(tests):
    chosen = {}
    for test in tests:
        test.simulator = "verilator"
        key = (test.name, test.seed, test.top, tuple(sorted(test.build_options)),
               tuple(test.plusargs))
        chosen.setdefault(key, test)
    return list(chosen.values())


def model_files():
    return sorted(glob.glob(os.path.join(ROOT, "dv", "model", "*.c")))


# BUILDS
class Build:
    def __init__(self, simulator, top, options, folder):
        self.simulator = simulator
        self.top = top
        self.options = options
        self.folder = folder
        self.ok = False
        self.reason = ""
        self.cores = 1
        self.entries = 0
        self.usage = Usage()
        self.reused = False


# SHARED VERILATOR BUILDS
# A Verilator build is kept in a folder named after its options and the RTL folder, and
# is used again while every source file is unchanged. The test and coverage runs of CI
# run side by side, so a build is made under a lock, and a run that finds the lock taken
# waits for the build and then uses it.
SOURCE_SUFFIXES = (".sv", ".svh", ".v", ".vh", ".f", ".vlt", ".c", ".h")


def source_digest(rtl):
    digest = hashlib.sha1()
    folders = [rtl, os.path.join(ROOT, "dv"), os.path.join(ROOT, "include")]
    for folder in folders:
        for base, names, files in sorted(os.walk(folder)):
            names.sort()
            for name in sorted(files):
                if name.endswith(SOURCE_SUFFIXES):
                    path = os.path.join(base, name)
                    digest.update(path.encode() + b"\0")
                    with open(path, "rb") as handle:
                        digest.update(handle.read())
    return digest.hexdigest()


def shared_build(build, args, model_archive, waiting):
    stamp = os.path.join(build.folder, "sources.sha1")
    os.makedirs(build.folder, exist_ok=True)
    start = time.monotonic()
    with open(build.folder + ".lock", "w") as lock:
        try:
            fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
        except BlockingIOError:
            # Another run is making this build, so its cores go back to the runs meanwhile.
            waiting()
            fcntl.flock(lock, fcntl.LOCK_EX)
        if (os.path.exists(stamp) and open(stamp).read() == args.sources
                and os.path.exists(os.path.join(build.folder, "V" + build.top))):
            build.ok = True
            build.reused = True
            build.usage.wall = time.monotonic() - start
            return build
        if os.path.exists(stamp):
            os.remove(stamp)
        build_one(build, args, None, model_archive)
        if build.ok:
            with open(stamp, "w") as handle:
                handle.write(args.sources)
    return build


def build_key(test):
    return (test.simulator, test.top, tuple(sorted(test.build_options)))


def compile_model_library(folder, option):
    """Compiles the C model once into a shared library for the main simulator."""
    os.makedirs(folder, exist_ok=True)
    library = os.path.join(folder, "libshk_model")
    command = ["gcc", "-std=gnu11", "-O1", "-shared", "-fPIC", "-I", os.path.join(ROOT, "dv", "model"),
               "-o", library + ".so"] + model_files()
    if run_logged(command, library + ".log", folder, BUILD_TIMEOUT) != 0:
        return None, f"C model did not compile, see {library}.log"
    return [word.replace("{lib}", library) for word in option], ""


def compile_model(folder, jobs):
    """Compiles the C model as C for Verilator, which would build .c files as C++."""
    objects = []
    include = subprocess.run(
        ["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True, text=True, check=True
    ).stdout.strip()
    os.makedirs(folder, exist_ok=True)
    for source in model_files():
        target = os.path.join(folder, os.path.basename(source)[:-2] + ".o")
        command = ["gcc", "-std=gnu11", "-O2", "-fPIC", f"-I{include}/include/vltstd",
                   "-I", os.path.join(ROOT, "dv", "model"), "-c", source, "-o", target]
        if run_logged(command, target + ".log", folder, BUILD_TIMEOUT) != 0:
            return None, f"C model did not compile, see {target}.log"
        objects.append(target)
    if not objects:
        return [], ""
    archive = os.path.join(folder, "libshk_model.a")
    if os.path.exists(archive):
        os.remove(archive)
    subprocess.run(["ar", "rcs", archive] + objects, check=True)
    return [archive], ""


def do_build(build, args, check_command, model_archive, waiting):
    if build.simulator == "verilator":
        return shared_build(build, args, model_archive, waiting)
    if args.model is None:
        build.reason = "C model did not compile"
        return build
    return build_one(build, args, check_command, model_archive)


# OPTIMIZATION
# The level follows from the build's top and options alone, because the test and coverage
# runs share their builds. -O1 took the build with the default parameters from 148 s to
# 239 s of processor time and ran its tests 3.3 to 3.8 times faster, which pays back over
# its many entries. The engine testbench and the builds with parameters run a few short
# entries, and -O1 would cost them more build time than their runs win back (a minute
# more to build the engine testbench, 20 s less to run its 18 entries). OPT_SLOW, the
# code that runs once at the start, stays at -O0.
# At -O0 the compiler spends much of its time on what every file includes, so those
# builds join their C++ into two units, which took a build from 129 s to 106 s of
# processor time, at up to 0.8 GiB a job. At -O1 the units made no difference.
FAST_BUILD = ("OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1", "0")
QUICK_BUILD = ("OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0", "2")


def optimization(top, options):
    """Returns the make flags and the number of compile units (0 for one per file)."""
    if top == TB_TOP and not any(option.startswith("-G") for option in options):
        return FAST_BUILD
    return QUICK_BUILD


def build_one(build, args, check_command, model_archive):
    os.makedirs(build.folder, exist_ok=True)
    log = os.path.join(build.folder, "build.log")
    if build.simulator == "verilator":
        if model_archive is None:
            build.reason = "C model did not compile"
            return build
        command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
                   "-Wno-style", "--x-initial", "unique", "--x-assign", "unique",
                   "--timescale", "1ns/1ps", "-j", str(build.cores),
                   "--output-groups", optimization(build.top, build.options)[1],
                   # The testbench's tasks and functions are kept out of line (no_inline_task),
                   # and they read the testbench's signals, which Verilator reports as IMPURE.
                   "-Wno-IMPURE",
                   "--top-module", build.top,
                   "-Mdir", build.folder, "-o", "V" + build.top,
                   "-MAKEFLAGS", optimization(build.top, build.options)[0]]
        command += sources(args, build.top) + model_archive + list(build.options)
    else:
        command = (with_top(check_command, build.top) + sources(args, build.top)
                   + args.model + list(build.options))
    code = run_logged(command, log, build.folder, BUILD_TIMEOUT, build.usage)
    build.ok = code == 0
    if code is None:
        build.reason = f"build timed out, see {os.path.relpath(log, ROOT)}"
    elif code != 0:
        build.reason = f"build failed, see {os.path.relpath(log, ROOT)}"
    return build


# RUNS
def judge(test, code, log):
    if code is None:
        return "TIMEOUT", f"no end within {test.timeout} s"
    with open(log, errors="replace") as handle:
        lines = [line.strip() for line in handle]
    passed = PASS_LINE in lines
    failed = any(FAIL_LINE in line for line in lines)
    if code == 0 and passed and not failed:
        return "PASS", ""
    if code != 0:
        return "FAIL", f"exit code {code}"
    if failed:
        return "FAIL", f"printed {FAIL_LINE}"
    return "FAIL", f"no '{PASS_LINE}' line"


def do_run(test, build, args, run_command, random_init):
    os.makedirs(test.folder, exist_ok=True)
    log = os.path.join(test.folder, "test.log")
    if not build.ok:
        with open(log, "w") as handle:
            handle.write(build.reason + "\n")
        test.result, test.reason = "BUILD-ERROR", build.reason
        return test
    plusargs = [f"+TEST={test.name}"] + test.plusargs
    if test.simulator == "verilator":
        command = [os.path.join(build.folder, "V" + build.top), f"+verilator+seed+{test.seed}",
                   "+verilator+rand+reset+2"] + plusargs
        command.append(f"+verilator+coverage+file+{COVERAGE_FILE}")
    else:
        command = [word.replace("{seed}", str(test.seed))
                   for word in with_top(run_command, build.top)]
        command += sources(args, build.top) + args.model + list(build.options) + plusargs
        if test.random_init:
            command += [word.replace("{seed}", str(test.seed)) for word in random_init]
    usage = Usage()
    code = run_logged(command, log, test.folder, test.timeout, usage)
    test.seconds = usage.wall
    test.result, test.reason = judge(test, code, log)
    return test


# SCHEDULING
# Builds and runs share the cores of -j. A build takes as many cores as it has compile
# jobs and a run takes one. Builds go first, the one with the most entries first, at most
# --builds at a time, and each build's runs are queued the moment it is done. A build
# starts on the first free core while runs may still hold its other cores, because
# Verilator's own step is single-threaded, and no run starts until cores are free again.
def schedule(order, tests, builds, args, build_work, run_work):
    members = {id(build): [] for build in order}
    for test in tests:
        members[id(builds[build_key(test)])].append(test)
    waiting = sorted(order, key=lambda build: -build.entries)
    ready = collections.deque()
    events = queue.Queue()
    limit = args.builds or len(waiting) or 1
    free = args.jobs
    building = 0
    active = 0
    stopped = False
    idle = set()

    def start(kind, item, work):
        def body():
            try:
                events.put((kind, item, work()))
            except BaseException as error:
                events.put(("crash", item, error))
        threading.Thread(target=body, daemon=True).start()

    while waiting or ready or active:
        while waiting and building < limit and free >= 1 and not stopped:
            build = waiting.pop(0)
            free -= build.cores
            building += 1
            active += 1
            start("build", build, lambda build=build: build_work(
                build, lambda build=build: events.put(("idle", build, None))))
        while ready and free >= 1 and not stopped:
            test = ready.popleft()
            free -= 1
            active += 1
            start("run", test, lambda test=test: run_work(test, builds[build_key(test)]))
        if not active:
            break
        kind, item, result = events.get()
        if kind == "crash":
            for pid in list(running):
                try:
                    os.killpg(pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            raise result
        if kind == "idle":
            # The build waits for another run that makes it, and holds no cores meanwhile.
            # Should that run fail, this one builds it without cores of its own.
            idle.add(id(item))
            free += item.cores
            building -= 1
            continue
        active -= 1
        if kind == "build":
            if id(item) not in idle:
                free += item.cores
                building -= 1
            show_build(item)
            ready.extend(members[id(item)])
            continue
        free += 1
        show_run(item)
        if args.stop_after_fail and item.result == "FAIL":
            stopped = True

    # A run stopped after its first failure leaves the other entries unrun.
    for test in tests:
        if test.result is None:
            test.result, test.reason = "NOT-RUN", "not run after the first failure"
            show_run(test)


def build_label(build):
    shown = [option for option in build.options
             if option.startswith("-G") or (option.startswith("+define+")
                                            and not option.startswith("+define+SKIP_"))]
    return " ".join([build.simulator, build.top] + shown)


def show_build(build):
    if build.reused:
        shown, detail = "REUSED", ""
    elif build.ok:
        shown = "BUILT"
        detail = (f" ({build.usage.cpu:.0f} s processor, "
                  f"{build.usage.peak / 2**30:.1f} GiB peak)")
    else:
        shown, detail = "BUILD-ERROR", f" ({build.reason})"
    label = f"{build_label(build)}, {build.entries} {'entry' if build.entries == 1 else 'entries'}"
    print(f"{shown:<11} {label:<48} {build.usage.wall:7.1f} s{detail}", flush=True)


def show_run(test):
    shown = test.result
    if test.known is not None:
        shown = "XPASS" if test.result == "PASS" else "XFAIL"
    detail = f" ({test.reason})" if test.reason else ""
    print(f"{shown:<11} {test.label():<48} {test.seconds:7.1f} s{detail}", flush=True)


# Other work on the machine, such as the other CI stages, holds memory too, so the
# compile jobs are bounded by the memory still available when the run starts.
def free_memory():
    total = os.sysconf("SC_PAGE_SIZE") * os.sysconf("SC_PHYS_PAGES")
    try:
        with open("/proc/meminfo") as handle:
            for line in handle:
                if line.startswith("MemAvailable:"):
                    return min(total, int(line.split()[1]) * 1024)
    except OSError:
        pass
    return total


def folder_name(test, taken):
    base = re.sub(r"[^\w.-]", "_", f"{test.name}.{test.seed}")
    name = base
    index = 1
    while name in taken:
        index += 1
        name = f"{base}.{index}"
    taken.add(name)
    return name


def main():
    parser = argparse.ArgumentParser(description="Runs the testbench on the test lists.")
    parser.add_argument("lists", nargs="*", help="test lists (default dv/tests/*.list)")
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"), help="folder holding shk.f")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=DEFAULT_TIMEOUT, help="seconds a test")
    parser.add_argument("--only", action="append", default=[], help="run only this test")
    parser.add_argument("--table", choices=["small", "default", "all"], default="small",
                        help="run the tests on this memory table")
    parser.add_argument("--simulator", choices=["any", "main", "verilator"], default="any",
                        help="run only the tests on this simulator")
    parser.add_argument("--builds", type=int, default=0,
                        help="builds at a time (default all at once)")
    parser.add_argument("--stop-after-fail", action="store_true",
                        help="start no further entry once one has failed")
    parser.add_argument("--coverage", action="store_true",
                        help="run every test on Verilator with line, branch and user coverage")
    parser.add_argument("--gate", help="file list of a netlist, run in place of the RTL")
    parser.add_argument("--verilator-builds", default=os.path.join(ROOT, "build", "verilator"),
                        help="folder of the Verilator builds, shared between runs")
    args = parser.parse_args()
    args.rtl = os.path.abspath(args.rtl)
    args.out = os.path.abspath(args.out)
    args.verilator_builds = os.path.abspath(args.verilator_builds)
    if args.gate:
        args.gate = os.path.abspath(args.gate)
        if args.coverage:
            sys.exit("run_tests: a netlist run counts no coverage")

    signal.signal(signal.SIGTERM, stop_all)
    signal.signal(signal.SIGINT, stop_all)
    simulator_name, check_command, run_command, random_init = main_simulator()
    known_path = os.path.join(ROOT, "dv", "tests", "known_failures.list")
    lists = args.lists or sorted(
        path for path in glob.glob(os.path.join(ROOT, "dv", "tests", "*.list"))
        if os.path.abspath(path) != known_path)
    known = parse_known(known_path)

    errors = []
    tests = []
    for path in lists:
        tests += parse_list(path, simulator_name, errors)
    if args.only:
        tests = [test for test in tests if test.name in args.only]
        missing = set(args.only) - {test.name for test in tests}
        errors += [f"no test named {name}" for name in sorted(missing)]
    if args.simulator != "any":
        wanted = simulator_name if args.simulator == "main" else "verilator"
        tests = [test for test in tests if test.simulator == wanted]
    if args.table != "all":
        tests = [test for test in tests if test.default_table == (args.table == "default")]
    if args.coverage:
        tests = coverage_tests(tests)
    for test in tests:
        if test.simulator == "verilator":
            add_coverage_options(test)
    skip_unused_groups(tests)
    if args.gate:
        for test in tests:
            if test.simulator != simulator_name or test.top != TB_TOP or test.random_init:
                errors.append(f"{test.source}: a netlist runs only the main testbench on "
                              f"{simulator_name}, from unknown values")
        tests = [test for test in tests if test.simulator == simulator_name
                 and test.top == TB_TOP and not test.random_init]
        for test in tests:
            test.build_options.append(GATE_DEFINE)

    os.makedirs(args.out, exist_ok=True)
    if args.gate:
        write_gate_testbench_list(args.out, TB_TOP)
    taken = set()
    for test in tests:
        test.folder = os.path.join(args.out, folder_name(test, taken))
        test.timeout = test.timeout or args.timeout
        test.known = known.get((test.name, test.seed), known.get(test.name))

    # Build once per simulator and option set, then run every test on its build.
    builds = {}
    for test in tests:
        key = build_key(test)
        if key not in builds:
            if key[0] == "verilator":
                digest = hashlib.sha1(repr((key, args.rtl, optimization(key[1], key[2]))).encode()).hexdigest()[:12]
                folder = os.path.join(args.verilator_builds, f"{key[1]}.{digest}")
            else:
                digest = hashlib.sha1(repr(key).encode()).hexdigest()[:8]
                folder = os.path.join(args.out, "_build", f"{key[0]}.{digest}")
            builds[key] = Build(key[0], key[1], key[2], folder)
    model_archive = []
    if any(build.simulator == "verilator" for build in builds.values()):
        args.sources = source_digest(args.rtl)
        model_archive, reason = compile_model(os.path.join(args.out, "_build", "model"), args.jobs)
        if model_archive is None:
            print(f"run_tests: {reason}", flush=True)
    args.model = model_files()
    dpi_option = dpi_library_option()
    if dpi_option and any(build.simulator != "verilator" for build in builds.values()):
        args.model, reason = compile_model_library(
            os.path.join(args.out, "_build", "model_library"), dpi_option)
        if args.model is None:
            print(f"run_tests: {reason}", flush=True)
    # The largest compile job took 0.8 GiB, Verilator itself less. The builds that run side
    # by side share the cores of -j, and the memory still available bounds their compile jobs.
    verilator_builds = sum(build.simulator == "verilator" for build in builds.values())
    side_by_side = min(args.builds or verilator_builds, verilator_builds) or 1
    memory_jobs = max(1, int(free_memory() // (COMPILE_BYTES * side_by_side)))
    compile_jobs = max(1, min(-(-args.jobs // side_by_side), memory_jobs))
    for test in tests:
        builds[build_key(test)].entries += 1
    for build in builds.values():
        if build.simulator == "verilator":
            build.cores = compile_jobs
    schedule(list(builds.values()), tests, builds, args,
             lambda build, waiting: do_build(build, args, check_command, model_archive, waiting),
             lambda test, build: do_run(test, build, args, run_command, random_init))

    # SUMMARY
    for error in errors:
        print(f"ERROR       {error}")
    passed = [test for test in tests if test.result == "PASS"]
    failed = [test for test in tests if test.result != "PASS"]
    unexpected = [test for test in failed if test.known is None]
    known_failed = [test for test in failed if test.known is not None]
    known_passed = [test for test in passed if test.known is not None]
    print("known failures: " + (", ".join(sorted({t.name for t in known_failed})) or "none"))
    if known_passed:
        print("listed as known failures but passed: "
              + ", ".join(sorted({t.name for t in known_passed})))
    if not tests:
        print("no test ran")
    with open(os.path.join(args.out, "results.json"), "w") as handle:
        json.dump([{"name": t.name, "seed": t.seed, "simulator": t.simulator,
                    "result": t.result, "reason": t.reason, "known": t.known is not None,
                    "folder": t.folder} for t in tests] + [{"error": e} for e in errors],
                  handle, indent=1)
    summary = f"{len(passed)} passed, {len(failed) + len(errors)} failed"
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write(summary + "\n")
    print(summary)
    return 1 if (unexpected or errors or not tests) else 0


if __name__ == "__main__":
    sys.exit(main())

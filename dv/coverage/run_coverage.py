#!/usr/bin/env python3
"""Line, branch and cover point coverage of rtl/ from the top-level and unit testbenches of the
port and of the time synchronization core, under Verilator. The core's figure over rtl/tsync/ is
tallied from its own runs, apart from the port's. Each block must reach 90% of lines and branches
with coverage data for every file that has code, and a failed run, a shortfall or missing data of
either block makes the exit status 1.

With --tests-only the same runs are only judged."""

import argparse
import importlib.util
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TARGET = 90.0

# Points of the v_line and v_branch pages that are one arm of a decision
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def cores():
    return len(os.sched_getaffinity(0))


# C++ optimization. Most unit testbenches inline their tasks into megabytes of
# C++ and run their seeds in seconds, so their models stay at -O0. The units
# listed here run long seeds, which took up to nine times longer at -O0, and
# are compiled at -O1 like the top level. Code that runs once (Slow) is
# compiled at -O0. The run-time library is compiled at -O2, once in the
# top-level build, and every unit build links those objects.
OPT_TOP = "-O1"
OPT_UNIT = "-O0"
OPT_SLOW = "-O0"
OPT_GLOBAL = "-O2"
UNITS_AT_O1 = {"eq_mgr", "frer_gen", "gcl_sched", "gcl_walker", "ing_buf", "mm_tx", "stream_gate"}

# The time synchronization core's testbenches keep their tasks as calls and
# are compiled at -O1. Inlined, tb_tsync was still verilating after 90 CPU s
# where it takes 7 s with calls. At -O2 its build took half again as long and
# two tests ran only 2% and 9% faster, which about pays for the build and no
# more. Its runs spend their time in the design and its sampled assertion
# values, not in the testbench.
OPT_CORE = "-O1"


def verilator_command(top, filelists, obj, jobs, keep_calls, timescale="1ns/1ps", defines=()):
    command = ["verilator", "--cc", "--exe", "--timing", "--assert",
               "--coverage-line", "--coverage-user"] + list(defines)
    # The top-level testbench keeps its tasks and functions as calls. Inlined,
    # its tests made one coroutine of 600,000 lines that took over an hour to
    # verilate and compile. Only its tasks touch module variables (IMPURE),
    # and every test passes with them as calls. The unit testbenches inline
    # as usual: unit-tx_sel fails with calls, and two others write into the
    # design from a task, which a call cannot do.
    if keep_calls:
        command += ["-fno-inline-funcs", "-Wno-IMPURE"]
    # Small C++ files compile in parallel. X is random at startup and in X
    # assignments, seeded per run.
    command += ["-j", str(jobs), "--output-split", "20000", "--output-split-cfuncs", "2000",
                "--x-assign", "unique", "--x-initial", "unique",
                "--timescale", timescale, "-Wno-fatal", "-Wno-lint", "-Wno-style",
                "--top-module", top, "--prefix", "Vsim", "-Mdir", str(obj), "-o", "sim",
                str(HERE / "verilator.vlt"), str(HERE / "sim_main.cpp")]
    for filelist in filelists:
        command += ["-f", str(filelist)]
    return command


def runtime_classes(obj):
    """Run-time library files that a verilated model needs, from its class list."""
    names, taking = [], False
    for line in (obj / "Vsim_classes.mk").read_text().splitlines():
        if line.startswith("VM_GLOBAL_"):
            taking = True
        elif taking and line.strip().rstrip("\\").strip():
            names.append(line.strip().rstrip("\\").strip())
        else:
            taking = False
    return names


def make_command(obj, jobs, runtime, opt_fast):
    """The C++ build of a verilated model. Run-time objects found in runtime
    (name to object file) are linked from there instead of compiled again."""
    command = ["make", "-C", str(obj), "-f", "Vsim.mk", "-j", str(jobs),
               f"OPT_FAST={opt_fast}", f"OPT_SLOW={OPT_SLOW}", f"OPT_GLOBAL={OPT_GLOBAL}"]
    if runtime:
        needed = runtime_classes(obj)
        command += ["VM_GLOBAL_FAST=" + " ".join(name for name in needed if name not in runtime),
                    "VM_GLOBAL_SLOW=",
                    "VM_USER_LDFLAGS=" + " ".join(str(runtime[name]) for name in needed
                                                  if name in runtime)]
    return command


def stale(binary, filelists):
    """Whether a file list, or a source that the last build read, is newer than the binary."""
    sources = [ROOT / name for name in filelists]
    for filelist in filelists:
        sources += [ROOT / entry for entry in (ROOT / filelist).read_text().split()
                    if not entry.startswith("+")]
    depends = binary.parent / "Vsim__ver.d"
    if depends.exists():
        sources += [ROOT / name for name in depends.read_text().partition(":")[2].split()]
    built = binary.stat().st_mtime
    return any(path.exists() and path.stat().st_mtime > built for path in sources)


def compile_testbench(name, top, filelists, folder, jobs, reuse, opt_fast, keep_calls=False,
                      runtime=None, timescale="1ns/1ps", defines=()):
    """Verilate and compile one testbench, return (binary or None, seconds)."""
    folder.mkdir(parents=True, exist_ok=True)
    obj = folder / "obj"
    binary = obj / "sim"
    command = verilator_command(top, filelists, obj, jobs, keep_calls, timescale, defines)
    stamp = obj / "command.txt"
    if reuse and binary.exists() and stamp.exists() and not stale(binary, filelists):
        build = make_command(obj, jobs, runtime, opt_fast)
        if stamp.read_text() == shlex.join(command) + "\n" + shlex.join(build) + "\n":
            return binary, 0.0
    # Files of an earlier build would only mislead
    shutil.rmtree(obj, ignore_errors=True)
    start = time.monotonic()
    with open(folder / "build.log", "w") as log:
        returncode, cpu = run_measured(command, log, None)
        build = []
        if returncode == 0:
            build = make_command(obj, jobs, runtime, opt_fast)
            log.write(shlex.join(build) + "\n")
            log.flush()
            returncode, more = run_measured(build, log, None)
            cpu += more
    seconds = time.monotonic() - start
    charge(cpu)
    ok = returncode == 0 and binary.exists()
    if ok:
        stamp.write_text(shlex.join(command) + "\n" + shlex.join(build) + "\n")
    print(f"{'built' if ok else 'BUILD FAILED'} {name} in {seconds:.0f} s on {jobs} jobs,"
          f" {cpu:.0f} CPU s ({folder / 'build.log'})", flush=True)
    return (binary if ok else None), seconds


def shared_runtime(obj):
    """Run-time objects of a finished build, by name, for the other builds to link."""
    if not (obj / "sim").exists():
        return {}
    return {name: obj / f"{name}.o" for name in runtime_classes(obj)
            if (obj / f"{name}.o").exists()}


# CPU seconds of every build and run, children included, by block. A pool
# thread names the block it works for before it starts.
CPU_SECONDS = {"port": 0.0, "tsync": 0.0}
CPU_LOCK = threading.Lock()
BLOCK = threading.local()


def charge(seconds):
    with CPU_LOCK:
        CPU_SECONDS[getattr(BLOCK, "name", "port")] += seconds


def run_measured(command, log, timeout):
    """Run a command from the repository root, return (exit status or None on a time-out,
    CPU seconds of it and its children)."""
    process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    expired = threading.Event()

    def expire():
        expired.set()
        process.kill()

    timer = threading.Timer(timeout, expire) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), cpu


RANDOM_INIT = False


def simulate(binary, arguments, seed, folder, timeout):
    """Run one simulation, return (status, seconds). Its counters go to folder/coverage.dat."""
    (folder / "coverage.dat").unlink(missing_ok=True)
    command = [str(binary)] + arguments + [
        f"+verilator+seed+{seed}", f"+verilator+rand+reset+{2 if RANDOM_INIT else 0}",
        # Keep going after $error, as the simulator of the normal tests does
        "+verilator+error+limit+1000000",
        f"+verilator+coverage+file+{folder / 'coverage.dat'}"]
    (folder / "command.txt").write_text(shlex.join(command) + "\n")
    start = time.monotonic()
    with open(folder / "sim.log", "w") as log:
        returncode, cpu = run_measured(command, log, timeout)
    seconds = time.monotonic() - start
    charge(cpu)
    (folder / "cpu_seconds.txt").write_text(f"{cpu:.1f}\n")
    if returncode is None:
        return "TIMEOUT", seconds
    if returncode < 0:
        return "CRASH", seconds
    passed = returncode == 0 and re.search(r"^TEST PASSED", (folder / "sim.log").read_text(
        errors="replace"), re.M)
    return ("PASS" if passed else "FAIL"), seconds


def read_known_verilator():
    """Runs that fail under Verilator alone, with their causes, from known_verilator.tsv.
    A run is a top-level test's name or "unit NAME seed N"."""
    known = {}
    path = HERE / "known_verilator.tsv"
    if path.exists():
        for line in path.read_text().splitlines():
            if not line.strip() or line.startswith("#"):
                continue
            name, _, reason = line.partition("\t")
            known[name.strip()] = reason.strip() or "known failure under Verilator"
    return known


def read_lists(paths, known_verilator, prefix=""):
    """Tests as (name, seed, plusargs, known reason) from the top-level lists. The
    runs of the time synchronization core are named in known_verilator.tsv with
    the prefix of their testbench, such as "tsync NAME"."""
    tests = []
    for path in paths:
        for line in path.read_text().splitlines():
            body, _, comment = line.partition("#")
            fields = body.split()
            if not fields:
                continue
            known = re.match(r"\s*KNOWN:\s*(.*)", comment)
            reason = known.group(1) if known else known_verilator.get(prefix + fields[0], "")
            tests.append((fields[0], int(fields[1]), fields[2:], reason))
    return tests


# The frame library is built in this process, one test at a time. As a script
# of its own per test, most of its CPU time went into importing scapy.
FRAMES = {}
FRAMES_LOCK = threading.Lock()


def write_frames(seed, prefix):
    """Write a test's frame library, return None or the reason it failed."""
    with FRAMES_LOCK:
        started = time.thread_time()
        try:
            if not FRAMES:
                spec = importlib.util.spec_from_file_location(
                    "gen_frames", ROOT / "dv" / "scripts" / "gen_frames.py")
                module = importlib.util.module_from_spec(spec)
                spec.loader.exec_module(module)
                FRAMES["module"] = module
            FRAMES["module"].write_library(seed, prefix)
            return None
        except Exception as problem:
            return f"{type(problem).__name__}: {problem}"
        finally:
            charge(time.thread_time() - started)


def run_top(binary, test, build, timeout):
    name, seed, plusargs, known = test
    folder = build / "top" / name
    folder.mkdir(parents=True, exist_ok=True)
    problem = write_frames(seed, str(folder / "frames"))
    (folder / "frames.log").write_text(f"{problem}\n" if problem else "")
    if problem:
        return dict(name=name, status="FAIL", cause="frames", seconds=0.0, known=known,
                    folder=folder)

    arguments = [f"+TEST={name}", f"+FRAMES={folder / 'frames'}", f"+LOGDIR={folder}"] + plusargs
    status, seconds = simulate(binary, arguments, seed, folder, timeout)
    cause = "" if status == "PASS" else "simulation"
    if status == "PASS":
        with open(folder / "capture.log", "w") as log:
            returncode, cpu = run_measured([sys.executable, "dv/scripts/check_capture.py", "--dir",
                                            str(folder)], log, None)
        charge(cpu)
        if returncode != 0:
            status, cause = "FAIL", "capture check"
    (folder / "seconds.txt").write_text(f"{seconds:.1f}\n")
    return dict(name=name, status=status, cause=cause, seconds=seconds, known=known, folder=folder)


def read_known(unit):
    """Known failing seeds of a unit testbench with their reasons, from dv/unit/NAME/known."""
    known = {}
    path = ROOT / "dv" / "unit" / unit / "known"
    if path.exists():
        for line in path.read_text().splitlines():
            seed, _, reason = line.strip().partition(" ")
            if seed:
                known[int(seed)] = reason.strip() or "known failure"
    return known


def run_unit(binary, unit, seed, build, timeout, known_verilator):
    folder = build / "unit" / unit / f"seed{seed}"
    folder.mkdir(parents=True, exist_ok=True)
    status, seconds = simulate(binary, [], seed, folder, timeout)
    name = f"unit {unit} seed {seed}"
    known = read_known(unit).get(seed, "") or known_verilator.get(name, "")
    return dict(name=name, status=status, cause="" if status == "PASS" else "simulation",
                seconds=seconds, known=known, folder=folder, block=getattr(BLOCK, "name", "port"))


# Time synchronization core

CORE_FOLDER = "rtl/tsync/"
CORE_TIMESCALE = "1ns/1fs"


def in_core(name):
    return name.startswith(CORE_FOLDER)


def split_defines(plusargs):
    """A list line's arguments as (build defines, run-time plusargs)."""
    defines = tuple(sorted(item for item in plusargs if item.startswith("+define+")))
    return defines, [item for item in plusargs if not item.startswith("+define+")]


def model_name(defines):
    """Folder of the tb_tsync build for a set of defines, "base" without any."""
    if not defines:
        return "base"
    return "_".join(re.sub(r"\W", "_", item[len("+define+"):]) for item in defines)


def run_core(binary, test, build, timeout):
    name, seed, plusargs, known = test
    folder = build / "tsync" / name
    folder.mkdir(parents=True, exist_ok=True)
    arguments = [f"+TEST={name}"] + split_defines(plusargs)[1]
    status, seconds = simulate(binary, arguments, seed, folder, timeout)
    (folder / "seconds.txt").write_text(f"{seconds:.1f}\n")
    return dict(name=f"tsync {name}", status=status, cause="" if status == "PASS" else "simulation",
                seconds=seconds, known=known, folder=folder, block="tsync")


def run_core_ports(binary, test, build, timeout):
    """A test of the core joined to two ports, then the check of the PTP
    capture that each test writes, which passes only on a capture."""
    name, seed, plusargs, known = test
    folder = build / "tsync_ports" / name
    folder.mkdir(parents=True, exist_ok=True)
    for stale_file in ("capture.pcap", "capture_expected.tsv"):
        (folder / stale_file).unlink(missing_ok=True)
    arguments = [f"+TEST={name}", f"+CAPTURE_DIR={folder}"] + plusargs
    status, seconds = simulate(binary, arguments, seed, folder, timeout)
    cause = "" if status == "PASS" else "simulation"
    with open(folder / "capture.log", "w") as log:
        returncode, cpu = run_measured([sys.executable, "dv/scripts/check_ptp_capture.py",
                                        str(folder / "capture.pcap"),
                                        str(folder / "capture_expected.tsv")], log, None)
    charge(cpu)
    if status == "PASS" and returncode != 0:
        status, cause = "FAIL", "capture check"
    (folder / "seconds.txt").write_text(f"{seconds:.1f}\n")
    return dict(name=f"tsync_ports {name}", status=status, cause=cause, seconds=seconds,
                known=known, folder=folder, block="tsync")


def report_run(result):
    print(f"{result['status']:7} {result['name']} {result['seconds']:.1f} s", flush=True)


def parse_dat(path):
    """Points of a Verilator coverage file as (keys, count)."""
    points = []
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        keys = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                keys[key] = value
        points.append((keys, int(match.group(2))))
    return points


def span(keys):
    """Source lines of one point, from its S field or else its own line."""
    lines = set()
    for part in filter(None, keys.get("S", "").split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {int(keys["l"])}


def read_exclusions(path):
    """Rows of the exclusion file as (file, first, last, kind, reason)."""
    rows, errors = [], []
    if not path.exists():
        return rows, errors
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#") or line.startswith("file\t"):
            continue
        fields = line.split("\t")
        if len(fields) != 4 or not fields[3].strip():
            errors.append(f"{path.name}:{number}: needs file, lines, kind and a reason")
            continue
        name, lines, kind, reason = fields
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines.strip())
        if kind not in ("line", "branch") or not match or not (ROOT / name).exists():
            errors.append(f"{path.name}:{number}: bad file, line range or kind")
            continue
        first = int(match.group(1))
        rows.append((name, first, int(match.group(2) or first), kind, reason))
    return rows, errors


def in_rtl(name):
    return name.startswith("rtl/") and not name.startswith("rtl/macros/")


# Verilator 5.052 counts no hit for a branch whose statement is a return: the
# return leaves the function before the counter (a function with "if (s) return
# a;" reads 0 hits for that arm however often it is taken). Such points are
# left out of both blocks' figures and counted apart, since no run can show them.
RETURN_ARM = re.compile(r"^[^;]*?\breturn\b")
_sources = {}


def returns_at(name, line):
    """Whether the statement that starts at a point's line is a return."""
    if name not in _sources:
        text = (ROOT / name).read_text(errors="replace")
        _sources[name] = [re.sub(r"//.*", "", row) for row in text.splitlines()]
    rows = _sources[name]
    return bool(RETURN_ARM.match(" ".join(rows[line - 1:line + 2])))


def tally(points, exclusions, keep=in_rtl):
    """Per file: line counts, branch arms and user cover points, with exclusions applied."""
    files = {}
    used = set()

    def excluded(name, line, kind):
        for index, row in enumerate(exclusions):
            if row[0] == name and row[3] == kind and row[1] <= line <= row[2]:
                used.add(index)
                return True
        return False

    for keys, count in points:
        name = keys.get("f", "")
        page = keys.get("page", "")
        if not keep(name):
            continue
        entry = files.setdefault(name, dict(lines={}, branches={}, excluded=0, returns=0))
        if page.startswith("v_line") or page.startswith("v_branch"):
            if returns_at(name, int(keys["l"])):
                entry["returns"] += 1
                continue
            for line in span(keys):
                if excluded(name, line, "line"):
                    entry["excluded"] += 1
                    continue
                entry["lines"][line] = max(entry["lines"].get(line, 0), count)
            if keys.get("o") in BRANCH_KINDS:
                line = int(keys["l"])
                if excluded(name, line, "branch"):
                    entry["excluded"] += 1
                    continue
                # The same arm in the top level and in a unit testbench is one arm
                arm = (line, keys["o"], keys.get("S", ""))
                entry["branches"][arm] = entry["branches"].get(arm, 0) + count
    unused = [row for index, row in enumerate(exclusions) if index not in used]
    return files, unused


def user_points(points):
    """Hits of every covergroup bin (labelled cg_...) and cover property, summed over the runs."""
    covered = {}
    for keys, count in points:
        page = keys.get("page", "")
        if page.startswith("v_covergroup"):
            label = keys.get("h") or f"{keys.get('f')}:{keys.get('l')}"
        elif page.startswith("v_user"):
            # A cover property bound into a unit testbench and into the top
            # level has two hierarchies but one source line
            label = f"{keys.get('f')}:{keys.get('l')} {keys.get('h', '').split('.')[-1]}"
        else:
            continue
        covered[label] = covered.get(label, 0) + count
    return covered


def ranges(numbers):
    numbers = sorted(numbers)
    out, start = [], None
    for index, number in enumerate(numbers):
        if start is None:
            start = number
        if index + 1 == len(numbers) or numbers[index + 1] != number + 1:
            out.append(str(start) if start == number else f"{start}-{number}")
            start = None
    return out


def has_code(name):
    """Whether a file holds anything that Verilator gives a line or branch point."""
    source = re.sub(r"//.*", "", (ROOT / name).read_text(errors="replace"))
    return bool(re.search(r"\b(always\w*|initial|function|task)\b", source)
                or re.search(r"\bassign\b[^;]*\?", source))


def least_covered(files):
    """Files as (name, line %, branch %), the lower of the two figures first."""
    rows = []
    for name, entry in files.items():
        lines = entry["lines"].values()
        arms = entry["branches"].values()
        rows.append((name, percent(sum(1 for count in lines if count), len(lines)),
                     percent(sum(1 for count in arms if count), len(arms))))
    return sorted(rows, key=lambda row: (min(row[1], row[2]), row[1] + row[2]))


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def totals(files):
    lines = [count for entry in files.values() for count in entry["lines"].values()]
    arms = [count for entry in files.values() for count in entry["branches"].values()]
    return (percent(sum(1 for count in lines if count), len(lines)),
            percent(sum(1 for count in arms if count), len(arms)))


def summarize(files, build, rtl_files, suffix=""):
    """Write the per-file table and the unreached points, return the two totals."""
    rows = []
    for name, entry in files.items():
        lines_hit = sum(1 for count in entry["lines"].values() if count)
        arms_hit = sum(1 for count in entry["branches"].values() if count)
        rows.append((name, lines_hit, len(entry["lines"]), arms_hit, len(entry["branches"]),
                     entry["excluded"]))
    rows.sort()

    def line_of(name, hit, lines, arms_hit, arms, excluded):
        return (f"{name:44} {hit:6}/{lines:<6} {percent(hit, lines):6.1f}%"
                f" {arms_hit:6}/{arms:<6} {percent(arms_hit, arms):6.1f}% {excluded:5}")

    header = f"{'file':44} {'lines':>13} {'':>7} {'branches':>13} {'':>7} {'excl':>5}"
    text = [header]
    folders = {}
    for row in rows:
        text.append(line_of(*row))
        folder = str(Path(row[0]).parent)
        totals = folders.setdefault(folder, [0, 0, 0, 0, 0])
        for index in range(5):
            totals[index] += row[index + 1]
    text.append("")
    for folder, totals in sorted(folders.items()):
        text.append(line_of(folder + "/", *totals))
    total = [sum(row[index] for row in rows) for index in range(1, 6)]
    text.append(line_of("total", *total))
    returns = sum(entry.get("returns", 0) for entry in files.values())
    if returns:
        text.append(f"{returns} points whose statement is a return left out, which Verilator does not count")
    missing = []
    for name in sorted(set(rtl_files) - set(files)):
        if has_code(name):
            missing.append(name)
            text.append(f"{name:44} no coverage data: in no passing run")
        else:
            text.append(f"{name:44} no procedural code to count")
    (build / f"summary{suffix}.txt").write_text("\n".join(text) + "\n")
    print("\n".join(text))

    # Least covered first, by the lower of the two figures
    worst = sorted(rows, key=lambda row: min(percent(row[1], row[2]), percent(row[3], row[4])))
    text = []
    for name, *_ in worst:
        entry = files[name]
        source = (ROOT / name).read_text(errors="replace").splitlines()
        lines = [line for line, count in entry["lines"].items() if not count]
        arms = sorted(arm for arm, count in entry["branches"].items() if not count)
        if not lines and not arms:
            continue
        text.append(f"== {name}")
        for part in ranges(lines):
            first = int(part.split("-")[0])
            text.append(f"  line {part:12} {source[first - 1].strip()[:90]}")
        for line, kind, _ in arms:
            text.append(f"  arm  {line:<5} {kind:9} {source[line - 1].strip()[:80]}")
    (build / f"unreached{suffix}.txt").write_text("\n".join(text) + "\n")
    return percent(total[0], total[1]), percent(total[2], total[3]), missing


def merge(results, build, name, block=None):
    """Merge the counters of the passing runs of a block, or of all blocks, into
    build/name and the counters of every run beside it. Return whether any
    failing run was left out."""
    runs = [r for r in results if block is None or r.get("block", "port") == block]
    passing = [r["folder"] / "coverage.dat" for r in runs
               if r["status"] == "PASS" and (r["folder"] / "coverage.dat").exists()]
    every = [r["folder"] / "coverage.dat" for r in runs
             if r["folder"] and (r["folder"] / "coverage.dat").exists()]
    for target, inputs in ((name, passing), (name.replace(".dat", "_all.dat"), every)):
        (build / target).unlink(missing_ok=True)
        if inputs:
            subprocess.run(["verilator_coverage", "--write", str(build / target)]
                           + [str(path) for path in inputs], cwd=ROOT, check=True,
                           stdout=subprocess.DEVNULL)
    return bool(passing), every != passing


def rtl_of(filelist, keep):
    return [name for name in (line.strip() for line in (ROOT / filelist).read_text()
                              .splitlines()) if keep(name)]


def merge_and_report(results, build, rtl_f, ts_rtl_f, exclusions, errors):
    """Merge the counters of the runs and print the summary, return the exit status."""
    # Merge. Only passing runs count, and a failing one is merged apart for
    # comparison. The report holds both blocks, and each block is tallied
    # from its own runs, so a port run through the shared files never counts
    # for the core, nor the other way round.
    passing, _ = merge(results, build, "coverage.dat")
    if not passing:
        print("FAIL no passing run wrote coverage")
        return 1
    port_passing, port_failing = merge(results, build, "coverage_port.dat", "port")
    core_passing, core_failing = merge(results, build, "coverage_tsync.dat", "tsync")
    subprocess.run(["verilator_coverage", "--write-info", str(build / "coverage.info"),
                    str(build / "coverage.dat")], cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"),
                    "--annotate-min", "1", str(build / "coverage.dat")], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    problems = list(errors)
    if not port_passing:
        problems.append("no passing run of the port wrote coverage")

    # Port
    points = parse_dat(build / "coverage_port.dat") if port_passing else []
    files, port_unused = tally(points, exclusions)
    line_total, branch_total, missing = summarize(files, build, rtl_of(rtl_f, in_rtl))

    if port_failing:
        line_all, branch_all = totals(tally(parse_dat(build / "coverage_port_all.dat"),
                                            exclusions)[0])
        print(f"with the failing runs too: lines {line_all:.1f}%, branches {branch_all:.1f}%")

    # Cover points: the covergroup bins are judged, the cover properties of
    # the formal harnesses that some testbenches bind are only shown
    covers = user_points(points)
    print()
    for label, count in sorted(covers.items()):
        print(f"{'cover' if label.startswith('cg_') else 'property'} {label:60} {count:9}")
    covers = {label: count for label, count in covers.items() if label.startswith("cg_")}
    missed = sorted(label for label, count in covers.items() if not count)
    print(f"cover points: {len(covers) - len(missed)} of {len(covers)} covergroup bins hit")

    # Least covered files
    print()
    print("ten least covered files (lines, branches):")
    for name, line_figure, branch_figure in least_covered(files)[:10]:
        print(f"  {name:44} {line_figure:6.1f}% {branch_figure:6.1f}%")
    print()

    # Time synchronization core, from its own runs and over rtl/tsync/ only
    print("time synchronization core, rtl/tsync/:")
    core_points = parse_dat(build / "coverage_tsync.dat") if core_passing else []
    core_files, core_unused = tally(core_points, exclusions, in_core)
    core_line, core_branch, core_missing = summarize(core_files, build, rtl_of(ts_rtl_f, in_core),
                                                     "_tsync")
    if core_failing:
        line_all, branch_all = totals(tally(parse_dat(build / "coverage_tsync_all.dat"),
                                            exclusions, in_core)[0])
        print(f"with the failing runs too: lines {line_all:.1f}%, branches {branch_all:.1f}%")
    print()
    print("ten least covered files of the core (lines, branches):")
    for name, line_figure, branch_figure in least_covered(core_files)[:10]:
        print(f"  {name:44} {line_figure:6.1f}% {branch_figure:6.1f}%")
    print()
    core_problems = []
    if not core_passing:
        core_problems.append("no passing run of the core wrote coverage")
    core_problems += [f"{name}: no coverage data" for name in core_missing]
    if core_line < TARGET:
        core_problems.append(f"line coverage {core_line:.1f}% is below {TARGET:.0f}%")
    if core_branch < TARGET:
        core_problems.append(f"branch coverage {core_branch:.1f}% is below {TARGET:.0f}%")

    # Verdict of both blocks
    unused = [row for row in port_unused if row in core_unused]
    problems += [f"exclusion matches no point: {row[0]} {row[1]}-{row[2]} {row[3]}"
                 for row in unused]
    problems += [f"{r['name']}" + ("" if r["status"] == "FAIL" else f" ({r['status']})")
                 for r in results if r["status"] != "PASS" and not r["known"]]
    problems += [f"{name}: no coverage data" for name in missing]
    if not covers:
        problems.append("no cover point in the coverage data")
    problems += [f"cover point without a hit: {label}" for label in missed]
    if line_total < TARGET:
        problems.append(f"line coverage {line_total:.1f}% is below {TARGET:.0f}%")
    if branch_total < TARGET:
        problems.append(f"branch coverage {branch_total:.1f}% is below {TARGET:.0f}%")
    known = sum(1 for r in results if r["status"] != "PASS" and r["known"])
    passed = sum(1 for r in results if r["status"] == "PASS")
    print(f"{passed} passed, {len(results) - passed - known} failed, {known} known failures")
    print(f"line coverage {line_total:.1f}%, branch coverage {branch_total:.1f}%"
          f" (summary in {build / 'summary.txt'})")
    print(f"time synchronization core: line coverage {core_line:.1f}%, branch coverage"
          f" {core_branch:.1f}%, target {TARGET:.0f}% (summary in {build / 'summary_tsync.txt'})")
    for problem in problems:
        print(f"FAIL {problem}")
    for problem in core_problems:
        print(f"FAIL time synchronization core: {problem}")
    return 1 if problems or core_problems else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "cov")
    parser.add_argument("--rtl-f", default="rtl/omp_tsn_port.f")
    parser.add_argument("--macro-f", default="rtl/macros.f")
    parser.add_argument("--tb-f", default="dv/tb/tb_files.f")
    parser.add_argument("--ts-rtl-f", default="rtl/omp_tsync.f")
    parser.add_argument("--ts-tb-f", default="dv/tsync/tb_files.f")
    parser.add_argument("--ts-ports-f", default="dv/tsync/tb_ports_files.f")
    parser.add_argument("--jobs", type=int, default=cores(), help="parallel jobs, nproc by default")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per simulation")
    parser.add_argument("--reuse", action="store_true",
                        help="keep binaries that are newer than their sources")
    parser.add_argument("--tests-only", action="store_true",
                        help="only judge the runs, without the coverage figures")
    parser.add_argument("--random-init", action="store_true",
                        help="start every flop and memory at a random value instead of zero")
    parser.add_argument("--only", default="",
                        help="run only the tests and units whose names match this expression,"
                        " the core's as \"tsync NAME\" and \"tsync_ports NAME\"")
    args = parser.parse_args()
    global RANDOM_INIT
    RANDOM_INIT = args.random_init
    started = time.monotonic()
    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    only = re.compile(args.only) if args.only else None

    exclusions, errors = read_exclusions(HERE / "exclusions.tsv")
    for error in errors:
        print(error)
    known_verilator = read_known_verilator()

    # Every top-level test from the one binary, the longest first, and beside
    # them every unit testbench, built on one job and then run seed by seed
    tests = read_lists(sorted((ROOT / "dv" / "tests").glob("list_*.txt")), known_verilator)
    if only:
        tests = [test for test in tests if only.search(test[0])]
    top_binary, top_seconds = None, 0.0
    if tests:
        top_binary, top_seconds = compile_testbench("top", "tb_top", [args.rtl_f, args.macro_f,
                                                                      args.tb_f], build / "top",
                                                    args.jobs, args.reuse, OPT_TOP,
                                                    keep_calls=True)
    tests.sort(key=lambda test: -last_seconds(build / "top" / test[0]))
    # A unit of the time synchronization core names the make variable of its
    # file list in dv/unit/NAME/rtl
    unit_rtl = {"RTL_F": [args.rtl_f, args.macro_f], "TS_RTL_F": [args.ts_rtl_f]}
    units = {}
    for path in sorted((ROOT / "dv" / "unit").iterdir()):
        variable = (path / "rtl").read_text().strip() if (path / "rtl").exists() else "RTL_F"
        if path.is_dir() and (not only or only.search(f"unit {path.name}")):
            units[path.name] = variable

    # The core's tests, one tb_tsync build per set of defines in the lists
    core_tests = read_lists(sorted((ROOT / "dv" / "tests" / "tsync").glob("list_*.txt")),
                            known_verilator, "tsync ")
    ports_tests = read_lists([ROOT / "dv" / "tests" / "tsync_ports" / "list_ports.txt"],
                             known_verilator, "tsync_ports ")
    if only:
        core_tests = [test for test in core_tests if only.search(f"tsync {test[0]}")]
        ports_tests = [test for test in ports_tests if only.search(f"tsync_ports {test[0]}")]
    core_tests.sort(key=lambda test: -last_seconds(build / "tsync" / test[0]))
    models = {}
    for test in core_tests:
        models.setdefault(split_defines(test[2])[0], []).append(test)

    runtime = shared_runtime(build / "top" / "obj")

    def unit_runs(unit):
        variable = units[unit]
        opt = "-O1" if unit in UNITS_AT_O1 else OPT_UNIT
        binary = compile_testbench(f"unit {unit}", f"tb_{unit}",
                                   unit_rtl[variable] + [f"dv/unit/{unit}/files.f"],
                                   build / "unit" / unit, 1, args.reuse, opt, runtime=runtime)[0]
        seeds_file = ROOT / "dv" / "unit" / unit / "seeds"
        seeds = seeds_file.read_text().split() if seeds_file.exists() else ["1"]
        if not binary:
            return [dict(name=f"unit {unit} seed {seed}", status="FAIL", cause="build",
                         seconds=0.0, known="", folder=None, block=BLOCK.name) for seed in seeds]
        return [run_unit(binary, unit, int(seed), build, args.timeout, known_verilator)
                for seed in seeds]

    def in_block(block, function, *arguments):
        BLOCK.name = block
        return function(*arguments)

    def submit(block, function, *arguments):
        return pool.submit(in_block, block, function, *arguments)

    def core_model(label, defines, group, filelists, top, runner):
        """Build one model of the core's testbenches on one job, then queue its tests."""
        name = model_name(defines) if label == "tsync" else label
        binary = compile_testbench(f"{top} {name}", top, filelists,
                                   build / "tsync_models" / name, 1, args.reuse, OPT_CORE,
                                   keep_calls=True, runtime=runtime, timescale=CORE_TIMESCALE,
                                   defines=defines)[0]
        if not binary:
            return [dict(name=f"{label} {test[0]}", status="FAIL", cause="build", seconds=0.0,
                         known=test[3], folder=None, block="tsync") for test in group]
        return [submit("tsync", runner, binary, test, build, args.timeout) for test in group]

    results = []
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Tests that took over two minutes last time go ahead of the builds
        # of the core and of the units, and the core's tests follow their build
        long_tests = [test for test in tests if last_seconds(build / "top" / test[0]) > 120]
        top_jobs = [submit("port", run_top, top_binary, test, build, args.timeout)
                    for test in long_tests if top_binary]
        core_jobs = [submit("tsync", core_model, "tsync", defines, group,
                            [args.ts_rtl_f, args.ts_tb_f], "tb_tsync", run_core)
                     for defines, group in sorted(models.items())]
        if ports_tests:
            core_jobs.append(submit("tsync", core_model, "tsync_ports", (), ports_tests,
                                    [args.rtl_f, args.macro_f, args.ts_rtl_f, args.ts_ports_f],
                                    "tb_tsync_ports", run_core_ports))
        unit_jobs = [submit("port" if units[unit] == "RTL_F" else "tsync", unit_runs, unit)
                     for unit in units]
        top_jobs += [submit("port", run_top, top_binary, test, build, args.timeout)
                     for test in tests if top_binary and test not in long_tests]
        results += [dict(name=test[0], status="FAIL", cause="build", seconds=0.0, known=test[3],
                         folder=None) for test in tests if not top_binary]
        for job in top_jobs:
            results.append(job.result())
            report_run(results[-1])
        for job in unit_jobs:
            for result in job.result():
                results.append(result)
                report_run(result)
        for job in core_jobs:
            for run in job.result():
                results.append(run if isinstance(run, dict) else run.result())
                report_run(results[-1])
    run_seconds = time.monotonic() - start

    report = [f"{r['status']:7} {r['seconds']:8.1f} s  {r['name']}"
              + (f"  ({r['cause']})" if r["cause"] else "")
              + (f"  KNOWN: {r['known']}" if r["known"] and r["status"] != "PASS" else "")
              for r in results]
    timing = (f"{args.jobs} jobs: top build {top_seconds:.0f} s, unit builds and all runs"
              f" {run_seconds:.0f} s, simulation {sum(r['seconds'] for r in results):.0f} s in all,"
              f" {sum(CPU_SECONDS.values()) / 60:.0f} CPU minutes for builds and runs"
              f" ({CPU_SECONDS['port'] / 60:.1f} for the port,"
              f" {CPU_SECONDS['tsync'] / 60:.1f} for the time synchronization core)")
    report.append(timing)
    (build / "runs.txt").write_text("\n".join(report) + "\n")
    print(timing)

    for r in results:
        if r["status"] != "PASS":
            print(f"{'KNOWN' if r['known'] else 'FAIL'} {r['name']} ({r['status']},"
                  f" {r['folder'] or r['cause']})" + (f": {r['known']}" if r["known"] else ""))
    if args.tests_only or only:
        known = sum(1 for r in results if r["status"] != "PASS" and r["known"])
        passed = sum(1 for r in results if r["status"] == "PASS")
        failed = len(results) - passed - known
        print(f"{known} known failures")
        print(f"{passed} passed, {failed} failed in {time.monotonic() - started:.0f} s")
        sys.exit(1 if failed else 0)
    status = merge_and_report(results, build, args.rtl_f, args.ts_rtl_f, exclusions, errors)
    print(f"coverage run took {time.monotonic() - started:.0f} s")
    sys.exit(status)


def last_seconds(folder):
    """Simulation time of a test's previous run, to start the long ones first."""
    try:
        return float((folder / "seconds.txt").read_text())
    except (OSError, ValueError):
        return 0.0


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Run every SymbiYosys task under dv/formal, and with --planted the planted bugs."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import resource
import shutil
import signal
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
PLANTED = HERE / "planted_bugs.tsv"
LIMIT_SECONDS = 900
POLL_SECONDS = 5
WALL_FACTOR = 5

# One setup per property, each with a proof task (bmc or prove) and a cover
REQUIRED = ["reassembly/reassembly.sby", "tx_gate.sby", "tx_wait.sby", "frer/frer.sby",
            "tsync/arith.sby", "tsync/service.sby", "tsync/clock.sby", "tsync/msg.sby",
            "tsync/reset.sby", "tsync/reset_edge.sby"]


def sby_text(args):
    return subprocess.run(["sby"] + args, capture_output=True, text=True,
                          check=True).stdout


def option(cfg, name):
    body = cfg.split("[options]", 1)[-1].split("\n[", 1)[0]
    for line in body.splitlines():
        words = line.split()
        if len(words) >= 2 and words[0] == name:
            return words[1]
    return None


def without_option(cfg, name):
    lines = []
    section = None
    for line in cfg.splitlines(keepends=True):
        if line.startswith("["):
            section = line.strip()
        if section != "[options]" or line.split()[:1] != [name]:
            lines.append(line)
    return "".join(lines)


def session_members(session):
    """Return (pid, CPU seconds) of every live process of the session."""
    members = []
    for stat in pathlib.Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except (OSError, IndexError):
            continue
        if int(fields[3]) == session:
            ticks = sum(int(field) for field in fields[11:15])
            members.append((int(stat.parent.name), ticks / os.sysconf("SC_CLK_TCK")))
    return members


def reap(proc, seconds=None):
    """Wait for sby to end, return its tree's CPU seconds or None if it still runs."""
    end = time.monotonic() + (seconds or 0)
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG if seconds else 0)
        if pid:
            proc.returncode = os.waitstatus_to_exitcode(status)
            return usage.ru_utime + usage.ru_stime
        if time.monotonic() > end:
            return None
        time.sleep(0.2)


def watch(proc, limit):
    """Wait for sby, return its CPU seconds and the limit that stopped it or None."""
    start = time.monotonic()
    used = 0.0
    while True:
        cpu = reap(proc, POLL_SECONDS)
        if cpu is not None:
            return max(cpu, used), None
        used = sum(seconds for _, seconds in session_members(proc.pid))
        if used > limit:
            stopped = f"limit {limit} CPU s"
        elif time.monotonic() - start > WALL_FACTOR * limit:
            stopped = f"wall limit {WALL_FACTOR * limit} s"
        else:
            continue

        # sby stops its engines on SIGTERM. They run in process groups of
        # their own, so whatever is left is killed by session, not by group.
        proc.terminate()
        cpu = reap(proc, 30)
        for pid, _ in session_members(proc.pid):
            try:
                os.kill(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        if cpu is None:
            cpu = reap(proc)
        return max(cpu, used), stopped


def run_dir(sby, cfg, root):
    # A setup names its files relative to its own folder or to the root
    body = cfg.split("[files]", 1)[-1].split("\n[", 1)[0]
    files = [line.split()[-1] for line in body.splitlines()
             if line.strip() and not line.lstrip().startswith("#")]
    for base in (sby.parent, root):
        if files and all((base / f).is_file() for f in files):
            return base
    return None


def run_task(key, root, workdir):
    """Run one task, return (key, verdict, depth, seconds, CPU seconds, note)."""
    path, task = key.split(":")
    sby = root / "dv" / "formal" / path
    start = time.monotonic()
    try:
        cfg = sby_text(["--dumpcfg", str(sby), task])
    except (OSError, subprocess.CalledProcessError):
        return key, "ERROR", "-", 0.0, 0.0, "setup unreadable"
    mode = option(cfg, "mode")
    limit = int(option(cfg, "timeout") or LIMIT_SECONDS)
    cwd = run_dir(sby, cfg, root)
    if cwd is None:
        return key, "ERROR", "-", 0.0, 0.0, "source files missing"

    # abc can hang when TMPDIR is a long path
    env = dict(os.environ, TMPDIR="/tmp")
    workdir.parent.mkdir(parents=True, exist_ok=True)
    logfile = pathlib.Path(f"{workdir}.log")

    # sby would count the timeout option in wall seconds, so we drop it and
    # count CPU seconds ourselves. The setup comes on stdin, and sby reads its
    # [files] relative to cwd.
    with logfile.open("w") as log:
        proc = subprocess.Popen(
            ["sby", "-f", "-d", str(workdir)], cwd=cwd, env=env, stdin=subprocess.PIPE,
            stdout=log, stderr=subprocess.STDOUT, text=True, start_new_session=True)
    proc.stdin.write(without_option(cfg, "timeout"))
    proc.stdin.close()
    cpu, stopped = watch(proc, limit)
    seconds = time.monotonic() - start
    log = logfile.read_text()
    if stopped:
        log += f"\nDONE (TIMEOUT, stopped by the runner at its {stopped})\n"
        logfile.write_text(log)

    done = re.findall(r"DONE \((\w+)", log)
    verdict = done[-1] if done else "ERROR"
    fails = re.findall(r"failed assertion (\S+) .*?step (\d+)", log)
    reached = [int(s) for s in re.findall(r"[Rr]eached cover statement .*?step (\d+)", log)]
    note = ""
    if mode == "prove":
        depth = "unbounded"
    elif mode == "cover":
        depth = f"cover {max(reached)}" if reached else "cover -"
    else:
        depth = f"bmc {option(cfg, 'depth')}"
    if fails:
        note = f"{fails[0][0]} fails at step {fails[0][1]}"
    elif stopped:
        note = stopped
    elif verdict not in ("PASS", "FAIL"):
        note = f"see {workdir}.log"
    return key, verdict, depth, seconds, cpu, note


def planted_rows():
    lines = [line for line in PLANTED.read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    header = lines[0].split("\t")
    if header != ["id", "proof", "file", "old", "new", "note"]:
        raise SystemExit(f"{PLANTED.name}: unexpected header {header}")
    rows = []
    for line in lines[1:]:
        fields = line.split("\t")
        if len(fields) != len(header):
            raise SystemExit(f"{PLANTED.name}: unparsed line: {line}")
        rows.append(dict(zip(header, fields)))
    return rows


def plant(row, copy):
    """Copy the RTL and the proofs, apply one bug, return an error or None."""
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    shutil.copytree(HERE, copy / "dv" / "formal",
                    ignore=shutil.ignore_patterns("__pycache__"))
    target = copy / row["file"]
    if not target.is_file():
        return f"no file {row['file']}"
    lines = target.read_text().split("\n")
    hits = [n for n, line in enumerate(lines) if line.strip() == row["old"].strip()]
    if len(hits) != 1:
        return f"old text found on {len(hits)} lines"
    indent = lines[hits[0]][:len(lines[hits[0]]) - len(lines[hits[0]].lstrip())]
    lines[hits[0]] = indent + row["new"].strip()
    target.write_text("\n".join(lines))
    return None


def make_jobs():
    flags = re.search(r"(?:^|\s)-j(\d*)", os.environ.get("MAKEFLAGS", ""))
    if flags and flags.group(1):
        return int(flags.group(1))
    return os.cpu_count() or 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--jobs", type=int, default=0)
    parser.add_argument("--planted", action="store_true",
                        help="also require every planted bug to fail its proof")
    parser.add_argument("only", nargs="*",
                        help="tasks as path:task, and with --planted only their planted bugs")
    opts = parser.parse_args()
    build = pathlib.Path(opts.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    jobs = opts.jobs or make_jobs()
    wall = time.monotonic()

    found = []
    failed = []
    for sby in sorted(HERE.rglob("*.sby")):
        if build not in sby.parents:
            path = sby.relative_to(HERE).as_posix()
            try:
                found += [f"{path}:{t}" for t in sby_text(["--dumptasks", str(sby)]).split()]
            except (OSError, subprocess.CalledProcessError):
                failed.append(f"{path}: task list unreadable")
    for path in REQUIRED:
        tasks = [key.split(":")[1] for key in found if key.split(":")[0] == path]
        if "cover" not in tasks or not {"bmc", "prove"} & set(tasks):
            failed.append(f"{path}: proof or cover task missing")
    work = [(key, ROOT, build / key.replace("/", "_").replace(".sby:", "_"), "PASS")
            for key in found if not opts.only or key in opts.only]

    if opts.planted:
        for row in planted_rows():
            if opts.only and row["proof"] not in opts.only:
                continue
            copy = build / "planted" / row["id"]
            error = plant(row, copy)
            if row["proof"] not in found:
                error = f"no proof {row['proof']}"
            if error:
                failed.append(f"planted {row['id']}: {error}")
                continue
            work.append((row["proof"], copy, copy / "run", "FAIL"))

    print("task\tstatus\tdepth\twall\tCPU\tnote", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = {pool.submit(run_task, key, root, workdir): (root, want)
                for key, root, workdir, want in work}
        for run in concurrent.futures.as_completed(runs):
            root, want = runs[run]
            key, verdict, depth, seconds, cpu, note = run.result()
            name = key if root == ROOT else f"planted {root.name} on {key}"
            status = verdict
            if want == "FAIL":
                status = "caught" if verdict == "FAIL" else f"{verdict}, not caught"
            print(f"{name}\t{status}\t{depth}\t{seconds:.0f} s\t{cpu:.0f} s\t{note}",
                  flush=True)
            if verdict != want:
                failed.append(f"{name}: {verdict}")

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"wall {(time.monotonic() - wall) / 60:.1f} min, "
          f"{(usage.ru_utime + usage.ru_stime) / 60:.1f} core-min, {jobs} jobs")
    for line in failed:
        print(f"FAILED {line}")
    print("formal passed" if not failed and work else "formal failed")
    return 1 if failed or not work else 0


if __name__ == "__main__":
    sys.exit(main())

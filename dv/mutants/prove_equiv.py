#!/usr/bin/env python3
"""Prove surviving mutants equivalent to their original unit with eqy."""

import argparse
import os
import signal
import subprocess
import sys
from pathlib import Path

import run_mutants

HERE = Path(__file__).parent


def final_states(workdir):
    """Last strategy status of every partition, as eqy left them."""
    targets = workdir / "summary_targets.list"
    if not targets.exists():
        return []
    states = []
    for target in targets.read_text().split():
        status = workdir / target
        states.append(status.read_text().split()[0] if status.exists() else "MISSING")
    return states


def verdict(run, output, workdir):
    """equivalent, counterexample, or None when the proof did not decide."""
    if run.returncode == 0 and "Successfully proved designs equivalent" in output:
        return "equivalent"
    # A partition's counterexample can come from a cut point, so it is recorded
    # but proves nothing either way
    if "FAIL" in final_states(workdir):
        return "counterexample"
    return None


def record(mutant, result, hashes):
    records = {}
    if run_mutants.PROOFS.exists():
        records = {row["id"]: row for row in run_mutants.load(run_mutants.PROOFS)}
    records[mutant] = {"id": mutant, "verdict": result, **hashes}
    lines = ["\t".join(run_mutants.PROOF_KEYS)]
    for key in sorted(records):
        lines.append("\t".join(records[key][name] for name in run_mutants.PROOF_KEYS))
    run_mutants.PROOFS.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=2, help="partitions proved at a time")
    parser.add_argument("--timeout", type=int, default=7200, help="seconds per mutant")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    rows = {row["id"]: row for row in run_mutants.load(HERE / "mutants.tsv")}
    configs = sorted((HERE / "equiv").glob("*.eqy"))
    if args.ids:
        configs = [c for c in configs if c.stem in args.ids]
        missing = set(args.ids) - {c.stem for c in configs}
        if missing:
            sys.exit(f"no equivalence job for {' '.join(sorted(missing))}")
    failed = 0
    for config in configs:
        mutant = config.stem
        work = (args.build / mutant).resolve()
        problem = run_mutants.apply(rows[mutant], work)
        if problem:
            print(f"FAIL {mutant}: {problem}")
            failed += 1
            continue
        try:
            hashes = run_mutants.fingerprint(rows[mutant], work)
        except ValueError as error:
            print(f"FAIL {mutant}: {error}")
            failed += 1
            continue
        text = config.read_text().format(root=run_mutants.ROOT, mutant=work)
        job = work / f"{mutant}.eqy"
        job.write_text(text)
        # eqy runs make and the solvers below it, so a time-out ends the whole group
        run = subprocess.Popen(["eqy", "-f", "-j", str(args.jobs), "-d", str(work / "eqy"), str(job)],
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
        try:
            output, _ = run.communicate(timeout=args.timeout)
            result = verdict(run, output, work / "eqy")
        except subprocess.TimeoutExpired:
            os.killpg(run.pid, signal.SIGKILL)
            run.communicate()
            output, result = f"time-out after {args.timeout} s", None
        (work / "eqy.log").write_text(output)

        # Sources edited during the run leave the proof without a record
        if result and run_mutants.fingerprint(rows[mutant], work) != hashes:
            print(f"FAIL {mutant}: {result}, but the sources changed during the run, not recorded")
            failed += 1
            continue
        if result:
            record(mutant, result, hashes)
        if result == "equivalent":
            print(f"PASS {mutant}: proved equivalent, recorded")
        else:
            print(f"FAIL {mutant}: {result + ', recorded' if result else 'undecided, not recorded'}"
                  f" ({work / 'eqy.log'})")
            failed += 1
    print(f"{len(configs) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

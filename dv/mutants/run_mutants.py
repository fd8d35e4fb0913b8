#!/usr/bin/env python3
"""Apply each one-line fault of the mutant table to a copy and run its test."""

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).parent
ROOT = HERE.parent.parent
PROOFS = HERE / "proofs.tsv"
PROOF_KEYS = ("id", "verdict", "job", "mutated", "original")


def load(path):
    lines = path.read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line.strip()]


def apply(row, work):
    """Copy rtl/ and the file lists, then change the one line."""
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # A line that moved is still the same line when its text is unique
        matches = [n for n, text in enumerate(lines, start=1) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        number = matches[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    for name in ("omp_tsn_port.f", "macros.f", "omp_tsync.f"):
        listing = (ROOT / "rtl" / name).read_text().splitlines()
        (work / name).write_text("".join(str(work / entry) + "\n" for entry in listing if entry))
    return None


def block(row):
    """Top, file lists and make variables of the block that a row's file belongs to."""
    if row["file"].startswith("rtl/tsync/"):
        return "omp_tsync", ["omp_tsync.f"], ["TS_RTL_F"]
    return "omp_tsn_port", ["omp_tsn_port.f", "macros.f"], ["RTL_F", "MACRO_F"]


def digest(paths):
    """First 16 hex digits of the SHA-256 over the files, in the order given."""
    hasher = hashlib.sha256()
    for path in paths:
        hasher.update(path.read_bytes())
    return hasher.hexdigest()[:16]


def fingerprint(row, work):
    """Hashes of the proof job, the mutated file in work and the original files the job reads."""
    config = HERE / "equiv" / f"{row['id']}.eqy"
    text = config.read_text()
    if f"{{mutant}}/{row['file']}" not in text:
        raise ValueError(f"{config.name} does not read the mutated file {row['file']}")
    originals = sorted(set(re.findall(r"\{root\}/(\S+)", text)))
    return {"job": digest([config]), "mutated": digest([work / row["file"]]),
            "original": digest(ROOT / name for name in originals)}


def proof_problem(row, work, records):
    """None when a proof record says equivalent for exactly these files, else why not."""
    record = records.get(row["id"])
    if record is None:
        return "no proof record"
    if record.get("verdict") != "equivalent":
        return f"proof record says {record.get('verdict')}"
    try:
        current = fingerprint(row, work)
    except (OSError, ValueError) as error:
        return f"proof record cannot be checked: {error}"
    names = {"job": "equivalence job", "mutated": "mutated file", "original": "original files"}
    stale = [names[key] for key in current if record.get(key) != current[key]]
    if stale:
        return "proof record does not match the current " + " and ".join(stale)
    return None


def run(row, build, records):
    work = build / row["id"]
    problem = apply(row, work)
    if problem:
        return row, problem
    top, lists, variables = block(row)
    make = ["make", "-s", "-C", str(ROOT), row["test"], f"BUILD={work / 'build'}"]
    make += [f"{variable}={work / name}" for variable, name in zip(variables, lists)]
    lint = subprocess.run(["slang", "--top", top] + [arg for name in lists for arg in ("-f", str(work / name))],
                          capture_output=True, text=True)
    if lint.returncode != 0:
        return row, "does not build"
    result = subprocess.run(make, capture_output=True, text=True)
    (work / "test.log").write_text(result.stdout + result.stderr)
    killed = result.returncode != 0
    proof = proof_problem(row, work, records)

    # A test that kills a mutant proved equal means the proof or the test is wrong
    if killed and proof is None:
        return row, "killed, but its proof record says equivalent"
    if killed:
        return row, "killed"
    if proof is None:
        return row, "proved"
    return row, f"SURVIVED, {proof}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--all", action="store_true", help="every row, not only units in CI")
    parser.add_argument("--unit", action="append", default=[], help="only the rows of this unit")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("MUTANT_JOBS", "4")))
    args = parser.parse_args()

    rows = load(HERE / "mutants.tsv")
    waived = {row["id"]: row["reason"] for row in load(HERE / "waivers.tsv")}
    records = {row["id"]: row for row in load(PROOFS)} if PROOFS.exists() else {}
    ci_units = set((HERE / "ci_units.txt").read_text().split())
    if not args.all:
        rows = [row for row in rows if row["unit"] in ci_units]
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if not rows:
        sys.exit("no mutants selected")
    args.build.mkdir(parents=True, exist_ok=True)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run(row, args.build.resolve(), records), rows))

    failed = 0
    report = []
    for row, outcome in results:
        if outcome.startswith("SURVIVED") and row["id"] in waived:
            outcome = f"survived, waived: {waived[row['id']]}"
        elif outcome == "proved":
            outcome = "survived, proved equivalent (proof record matches the current files)"
        elif outcome != "killed":
            failed += 1
        report.append(f"{row['id']}\t{row['unit']}\t{row['test']}\t{outcome}")
    text = "\n".join(report) + "\n"
    (args.build / "report.tsv").write_text(text)
    print(text, end="")
    print(f"{len(results) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

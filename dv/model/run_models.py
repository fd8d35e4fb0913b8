#!/usr/bin/env python3
"""Check the Murphi models: generate, compile and run each variant."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).parent

# model file, variant name, constant overrides, optional rumur options
VARIANTS = [
    ("preemption.m", "lossy", {"Lossy": "true"}),
    ("preemption.m", "clean", {"Lossy": "false"}),
    ("frer.m", "history3", {}, ["--threads", "2"]),
    ("frer.m", "history2", {"HistLen": "2"}, ["--threads", "2"]),
    ("frer.m", "history4", {"HistLen": "4"}, ["--threads", "2"]),
    ("frer.m", "history4_mod16", {"SeqMod": "16", "HistLen": "4"}, ["--threads", "2"]),
    ("ts_pdelay.m", "one_responder", {}),
    ("ts_pdelay.m", "two_responders", {"NumResp": "2", "LinkDepth": "1", "AllowedLost": "0",
                                       "BadCorr": "false", "RespRoles": "false",
                                       "Progress": "false"}),
    ("ts_pdelay_job.m", "service1", {}),
    ("ts_pdelay_job.m", "service3", {"MinService": "3"}),
    ("ts_sync.m", "full", {}, ["--threads", "2"]),
    ("ts_sync.m", "timeout2", {"FuTimeout": "2"}, ["--threads", "2"]),
    ("ts_sync.m", "one_source", {"TwoSources": "false"}, ["--threads", "2"]),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    args = parser.parse_args()
    args.build.mkdir(parents=True, exist_ok=True)

    failed = 0
    for model, name, overrides, *options in VARIANTS:
        text = (HERE / model).read_text()
        for key, value in overrides.items():
            text, count = re.subn(rf"(\b{key}\s*:\s*)[^;]+;", rf"\g<1>{value};", text, count=1)
            if count != 1:
                sys.exit(f"{model}: constant {key} not found")
        stem = args.build / f"{Path(model).stem}_{name}"
        stem.with_suffix(".m").write_text(text)
        steps = [
            ["rumur", "--deadlock-detection", "stuck", *(options[0] if options else []),
             "--output", f"{stem}.c", f"{stem}.m"],
            ["cc", "-O2", "-mcx16", "-o", str(stem), f"{stem}.c", "-lpthread"],
        ]
        for step in steps:
            subprocess.run(step, check=True)
        try:
            run = subprocess.run([str(stem)], capture_output=True, text=True, timeout=300)
            output = run.stdout + run.stderr
        except subprocess.TimeoutExpired:
            output = "time-out after 300 s"
        Path(f"{stem}.log").write_text(output)
        states = re.search(r"(\d+) states, \d+ rules fired", output)
        ok = "No error found" in output and run.returncode == 0
        print(f"{'PASS' if ok else 'FAIL'} {model} {name}: "
              f"{states.group(1) if states else '?'} states")
        failed += not ok
    print(f"{len(VARIANTS) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

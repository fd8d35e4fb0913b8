#!/usr/bin/env python3
"""Check a gPTP capture's fields, as tshark dissects them, against a test's expectations."""

import argparse
import shutil
import subprocess
import sys


def read_expected(path):
    """Lines of "frame field value [tolerance]", frames numbered from 1."""
    frames = {}
    fields = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split("\t")
            if len(parts) not in (3, 4):
                raise ValueError(f"{path}:{number}: expected 3 or 4 columns, got {len(parts)}")
            frame = int(parts[0])
            tolerance = float(parts[3]) if len(parts) == 4 else 0.0
            frames.setdefault(frame, []).append((parts[1], parts[2], tolerance))
            if parts[1] not in fields:
                fields.append(parts[1])
    return frames, fields


def dissect(capture, fields):
    columns = ["frame.number", "frame.protocols"] + fields
    command = ["tshark", "-r", capture, "-T", "fields", "-E", "separator=/t", "-E", "occurrence=f"]
    for field in columns:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"tshark failed ({result.returncode}): {result.stderr.strip()}")
    rows = {}
    for line in result.stdout.splitlines():
        values = line.split("\t")
        if len(values) != len(columns):
            raise RuntimeError(f"unparsed tshark line: {line!r}")
        rows[int(values[0])] = dict(zip(columns, values))
    return rows


def number(text):
    try:
        return int(text, 0)
    except ValueError:
        return float(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("capture", help="pcap file written by the test")
    parser.add_argument("expected", help="expected fields written by the test")
    args = parser.parse_args()

    if shutil.which("tshark") is None:
        print("FAIL capture check: tshark not found")
        return 1

    try:
        expected, fields = read_expected(args.expected)
        rows = dissect(args.capture, fields)
    except (OSError, ValueError, RuntimeError) as error:
        print(f"FAIL capture check: {error}")
        return 1

    failures = []
    checks = 0
    if not rows:
        failures.append("the capture holds no frame")
    if sorted(rows) != sorted(expected):
        failures.append(f"{len(rows)} frames in the capture, {len(expected)} in the expected file")

    for frame in sorted(rows):
        row = rows[frame]
        if "ptp" not in row["frame.protocols"].split(":"):
            failures.append(f"frame {frame}: not dissected as PTP ({row['frame.protocols']})")
            continue
        for field, value, tolerance in expected.get(frame, []):
            seen = row[field]
            if seen == "":
                failures.append(f"frame {frame}: {field} missing, expected {value}")
                continue
            try:
                difference = abs(number(seen) - number(value))
            except ValueError:
                failures.append(f"frame {frame}: {field} reads {seen!r}, expected {value!r}")
                continue
            checks += 1
            if difference > tolerance:
                failures.append(f"frame {frame}: {field} is {seen}, expected {value}"
                                + (f" within {tolerance:g}" if tolerance else ""))

    if checks == 0:
        failures.append("no field was compared")
    for failure in failures[:40]:
        print(f"  {failure}")
    if len(failures) > 40:
        print(f"  ... {len(failures) - 40} more")
    verdict = "PASS" if not failures else "FAIL"
    print(f"{verdict} capture check: {len(rows)} frames, {checks} fields compared, "
          f"{len(failures)} mismatches")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())

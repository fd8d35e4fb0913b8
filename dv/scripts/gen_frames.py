#!/usr/bin/env python3
"""Build the test frame library for the top-level testbench."""

import argparse
import os
import random

from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

TAG_ETHERTYPE = 0x88B5
TAG_BYTES = 7  # EtherType, frame id, class
MAX_LEN = 1524


def random_mac(rng, unicast):
    first = rng.randrange(256) & 0xFE if unicast else rng.randrange(256) | 0x01
    first |= 0x02
    return ":".join(f"{b:02x}" for b in [first] + [rng.randrange(256) for _ in range(5)])


def build_template(rng, tagged, length):
    dst = random_mac(rng, unicast=rng.random() < 0.8)
    src = random_mac(rng, unicast=True)
    if tagged:
        header = Ether(dst=dst, src=src) / Dot1Q(prio=rng.randrange(8), vlan=rng.randrange(1, 4095),
                                                type=TAG_ETHERTYPE)
    else:
        header = Ether(dst=dst, src=src, type=TAG_ETHERTYPE)
    tag = bytes(TAG_BYTES - 2)  # id and class, written by the testbench
    payload = bytes(rng.randrange(256) for _ in range(length - len(header) - TAG_BYTES + 2))
    frame = bytes(header / Raw(tag + payload))
    assert len(frame) == length, (len(frame), length)
    return frame, len(header) - 2


def write_library(seed, out, templates=48):
    rng = random.Random(seed)
    frames = []
    for index in range(templates):
        tagged = index % 2 == 1
        # Most templates are full length and are cut to size; a few are short
        length = MAX_LEN if index < templates - 8 else rng.randrange(24, MAX_LEN)
        frames.append((build_template(rng, tagged, length), tagged))

    index_words = [len(frames), sum(len(f) for (f, _), _ in frames)]
    offset = 0
    with open(out + ".hex", "w") as data_file:
        for (frame, header_len), _ in frames:
            index_words += [offset, len(frame), header_len]
            offset += len(frame)
            data_file.write("\n".join(f"{b:02x}" for b in frame) + "\n")
    with open(out + "_index.hex", "w") as index_file:
        index_file.write("\n".join(f"{w:08x}" for w in index_words) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, action="append", required=True)
    parser.add_argument("--out", action="append", required=True,
                        help="path prefix of the two hex files, one for each --seed")
    parser.add_argument("--templates", type=int, default=48)
    args = parser.parse_args()
    if len(args.seed) != len(args.out):
        parser.error("give one --out for each --seed")
    for seed, out in zip(args.seed, args.out):
        os.makedirs(os.path.dirname(out) or ".", exist_ok=True)
        write_library(seed, out, args.templates)


if __name__ == "__main__":
    main()

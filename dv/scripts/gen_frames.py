#!/usr/bin/env python3
"""Build the testbench frame files in dv/tests/cases from fixed seed names."""

import argparse
import random
import zlib
from pathlib import Path

from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

SEEDS = ("smoke", "vlan_edits", "errored", "imix", "tput_64", "tput_65", "preempt")
ETHERTYPE = 0x88B5
DA = "02:00:00:00:00:01"
SA = "02:00:00:00:00:00"


def payload(rng, count):
    return bytes(rng.randrange(256) for _ in range(max(count, 0)))


def untagged(rng, length):
    """Frame body, FCS not included, for a frame of `length` octets."""
    head = Ether(dst=DA, src=SA, type=ETHERTYPE)
    body = bytes(head / Raw(payload(rng, max(length, 64) - 4 - len(head))))
    return body[: length - 4]


def tagged(rng, length, pcp, vid, dei=0):
    head = Ether(dst=DA, src=SA) / Dot1Q(prio=pcp, id=dei, vlan=vid, type=ETHERTYPE)
    return bytes(head / Raw(payload(rng, length - 4 - len(head))))


def with_fcs(body):
    return body + zlib.crc32(body).to_bytes(4, "little")


def frame(body, tuser=0, good=True):
    data = with_fcs(body)
    if not good:
        data = data[:-1] + bytes([data[-1] ^ 0xA5])
    return (data, tuser, int(good))


def gen_smoke(rng):
    sizes = list(range(64, 80)) + [127, 128, 255, 256, 511, 512, 1023, 1024, 1500, 1518]
    sizes += [2000, 4096, 9000, 9216]
    return [frame(untagged(rng, n)) for n in sizes]


def gen_vlan_edits(rng):
    frames = []
    for n in (64, 65, 66, 67, 68, 100, 600, 1518):
        frames.append(frame(untagged(rng, n)))
        frames.append(frame(tagged(rng, n, rng.randrange(8), 0, rng.randrange(2))))
        frames.append(frame(tagged(rng, n, rng.randrange(8), 10, rng.randrange(2))))
    return frames


def gen_errored(rng):
    frames = []
    for n in (64, 65, 200, 1518):
        frames.append(frame(untagged(rng, n), tuser=1))
        frames.append(frame(untagged(rng, n), good=False))
    # Runts with a good FCS, and frames that end on their first beat
    for n in (63, 60, 40, 17):
        frames.append(frame(untagged(rng, n)))
    for n in (16, 10, 5):
        frames.append(frame(untagged(rng, n)))
    for n in (9217, 9300):
        frames.append(frame(untagged(rng, n)))
    for n in (64, 300, 1000):
        frames.append(frame(untagged(rng, n)))
    return frames


def gen_imix(rng):
    sizes = [64] * 7 + [594] * 4 + [1518]
    rng.shuffle(sizes)
    return [frame(untagged(rng, n)) for n in sizes]


def gen_fixed(rng, length):
    return [frame(untagged(rng, length)) for _ in range(4)]


def gen_preempt(rng):
    frames = []
    for n in (1518, 1200, 1518, 800, 1518):
        frames.append(frame(untagged(rng, n)))
    for n in (64, 80, 128, 200):
        frames.append(frame(tagged(rng, n, 6, 0)))
    return frames


GENERATORS = {
    "smoke": gen_smoke,
    "vlan_edits": gen_vlan_edits,
    "errored": gen_errored,
    "imix": gen_imix,
    "tput_64": lambda rng: gen_fixed(rng, 64),
    "tput_65": lambda rng: gen_fixed(rng, 65),
    "preempt": gen_preempt,
}


def write(out_dir, seed):
    rng = random.Random(seed)
    lines = [f"# dv/scripts/gen_frames.py seed {seed}: length tuser fcs_good octets"]
    for data, tuser, good in GENERATORS[seed](rng):
        lines.append(f"{len(data)} {tuser} {good} " + " ".join(f"{b:02x}" for b in data))
    (out_dir / f"{seed}.txt").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("seeds", nargs="*", default=list(SEEDS))
    parser.add_argument("--out", default=str(Path(__file__).resolve().parents[1] / "tests" / "cases"))
    args = parser.parse_args()
    out_dir = Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    for seed in args.seeds:
        write(out_dir, seed)


if __name__ == "__main__":
    main()

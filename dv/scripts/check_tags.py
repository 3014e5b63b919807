#!/usr/bin/env python3
"""Dissect an egress pcap with tshark and compare its VLAN and R-tags with a list."""

import subprocess
import sys


def dissect(pcap):
    fields = ["vlan.id", "vlan.priority", "rtag.seqno", "ieee8021cb.seq"]
    cmd = ["tshark", "-r", pcap, "-T", "fields", "-E", "separator=;", "-o", "eth.fcs:FALSE"]
    for field in fields:
        cmd += ["-e", field]
    out = subprocess.run(cmd, capture_output=True, text=True, check=True).stdout
    rows = []
    for line in out.splitlines():
        vid, pcp, seq, seq2 = (line.split(";") + ["", "", "", ""])[:4]
        seq = seq or seq2
        rows.append((int(vid.split(",")[0]) if vid else -1,
                     int(pcp.split(",")[0]) if pcp else -1,
                     int(seq.split(",")[0], 0) if seq else -1))
    return rows


def main():
    if len(sys.argv) != 3:
        print("usage: check_tags.py EGRESS.pcap EXPECTED.tags")
        return 2
    pcap, tags = sys.argv[1], sys.argv[2]
    expected = []
    with open(tags) as handle:
        for line in handle:
            if line.strip():
                expected.append(tuple(int(x) for x in line.split()))
    try:
        seen = dissect(pcap)
    except (OSError, subprocess.CalledProcessError) as err:
        print(f"check_tags: tshark failed on {pcap}: {err}")
        return 1
    if not expected:
        print(f"check_tags: {tags} lists no frames")
        return 1
    bad = 0
    for index, (want, got) in enumerate(zip(expected, seen)):
        if want != got:
            bad += 1
            print(f"check_tags: {pcap} frame {index}: tshark (vid, pcp, seq) {got}, expected {want}")
    if len(seen) != len(expected):
        bad += 1
        print(f"check_tags: {pcap}: tshark found {len(seen)} frames, expected {len(expected)}")
    print(f"check_tags: {pcap}: {len(seen)} frames dissected, {bad} mismatches")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())

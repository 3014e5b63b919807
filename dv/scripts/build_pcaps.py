#!/usr/bin/env python3
"""Build the ingress pcaps of the top-level tests into dv/tests/cases."""

import struct
import sys
import zlib
from pathlib import Path

from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw
from scapy.utils import wrpcap

CASES = Path(__file__).resolve().parent.parent / "tests" / "cases"
BROADCAST = "ff:ff:ff:ff:ff:ff"
SOURCE = "02:00:00:00:10:00"


def wire(pkt, length, fcs_ok=True):
    """Pad a frame to length bytes with its FCS, from zlib's crc32."""
    body = bytes(pkt)
    tag = struct.pack(">I", len(body))
    body = body + tag
    body = body + bytes((i * 7) & 0xFF for i in range(max(0, length - 4 - len(body))))
    body = body[: length - 4]
    fcs = zlib.crc32(body)
    if not fcs_ok:
        fcs ^= 0x5A000000
    return Ether(body + struct.pack("<I", fcs))


def rtag(seq):
    return b"\xf1\xc1\x00\x00" + struct.pack(">H", seq)


def vlan_tags():
    frames = [
        wire(Ether(dst=BROADCAST, src=SOURCE, type=0x88B5), 64),
        wire(Ether(dst=BROADCAST, src=SOURCE) / Dot1Q(prio=3, vlan=10, type=0x88B5), 100),
        wire(Ether(dst=BROADCAST, src=SOURCE) / Dot1Q(prio=1, vlan=20, type=0x88B5), 90),
        wire(Ether(dst=BROADCAST, src=SOURCE) / Dot1Q(prio=6, vlan=0, type=0x88B5), 80),
        wire(Ether(dst=BROADCAST, src=SOURCE) / Dot1Q(prio=2, vlan=0xFFF, type=0x88B5), 70),
        wire(Ether(dst=BROADCAST, src=SOURCE) / Dot1Q(prio=2, vlan=30, type=0x88B5), 70),
        wire(Ether(dst="02:00:00:00:99:99", src=SOURCE, type=0x88B5), 200),
        wire(Ether(dst=BROADCAST, src=SOURCE) / Dot1Q(prio=4, vlan=20, type=0xF1C1) / Raw(rtag(4660)[2:] + b"\x88\xb5"), 120),
    ]
    return frames


def rx_errors():
    return [
        wire(Ether(dst=BROADCAST, src=SOURCE, type=0x88B5), 64),
        wire(Ether(dst=BROADCAST, src=SOURCE, type=0x88B5), 100, fcs_ok=False),
        wire(Ether(dst=BROADCAST, src=SOURCE, type=0x88B5), 60),
        wire(Ether(dst=BROADCAST, src=SOURCE, type=0x88B5), 2004),
        wire(Ether(dst=BROADCAST, src=SOURCE, type=0x88B5), 2000),
        wire(Ether(dst=BROADCAST, src=SOURCE, type=0x88B5), 1522),
    ]


def main():
    CASES.mkdir(parents=True, exist_ok=True)
    for name, frames in (("vlan_tags", vlan_tags()), ("rx_errors", rx_errors())):
        path = CASES / f"{name}.pcap"
        wrpcap(str(path), frames)
        print(f"build_pcaps: {path.name}: {len(frames)} frames")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Reset-group check of the APB bridge"""

import argparse
import json
import os
import shutil
import subprocess
import sys
import tempfile
from collections import defaultdict

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
FILE_LIST = os.path.join(ROOT, "dv", "unit", "apb_bridge", "files.f")
TOP = "gft_apb_bridge"
RESETS = ("rst_n", "presetn")

# Flops of these files are synchronizer stages, built to sample a signal that
# changes at any time
SYNC_WRAPPERS = ("rtl/mem/gft_sync.sv",)

# A register without a reset belongs to the group of the flag that tells its
# reader that it holds valid data
QUALIFIERS = {
    "req": "req_valid",
    "req_hold": "req_toggle",
    "rsp_hold": "ack_toggle",
}

GATES = {
    "$_BUF_": ("A",),
    "$_NOT_": ("A",),
    "$_AND_": ("A", "B"),
    "$_NAND_": ("A", "B"),
    "$_OR_": ("A", "B"),
    "$_NOR_": ("A", "B"),
    "$_XOR_": ("A", "B"),
    "$_XNOR_": ("A", "B"),
    "$_ANDNOT_": ("A", "B"),
    "$_ORNOT_": ("A", "B"),
    "$_MUX_": ("A", "B", "S"),
    "$_NMUX_": ("A", "B", "S"),
}


def fail(message):
    print(f"reset_groups: FAIL, {message}")
    sys.exit(1)


def flop_pins(kind):
    """Split a flop's input pins into clock, asynchronous and data pins"""
    if kind.startswith("$_DFF_") and len(kind) == 8:
        return "C", (), ("D",)
    if kind.startswith("$_DFF_") and len(kind) == 10:
        return "C", ("R",), ("D",)
    if kind.startswith("$_DFFE_") and len(kind) == 10:
        return "C", (), ("D", "E")
    if kind.startswith("$_DFFE_") and len(kind) == 12:
        return "C", ("R",), ("D", "E")
    if kind.startswith("$_ALDFF_"):
        return "C", ("L", "AD"), ("D",)
    if kind.startswith("$_ALDFFE_"):
        return "C", ("L", "AD"), ("D", "E")
    if kind.startswith("$_DFFSR_"):
        return "C", ("S", "R"), ("D",)
    if kind.startswith("$_DFFSRE_"):
        return "C", ("S", "R"), ("D", "E")
    if kind.startswith("$_SDFF_") or kind.startswith("$_SDFFCE_") or kind.startswith("$_SDFFE_"):
        return "C", (), ("D", "R") + (("E",) if "E" in kind[6:] else ())
    return None


def read_netlist(build):
    """Flatten the bridge to single-bit gates and flops with Yosys"""
    if shutil.which("yosys") is None:
        fail("yosys missing")
    sources = []
    with open(FILE_LIST) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#") and not line.startswith("dv/"):
                sources.append(os.path.join(ROOT, line))
    with tempfile.TemporaryDirectory() as work:
        netlist = os.path.join(work, "bridge.json")
        script = (f"read_slang -DSYNTHESIS -DGFT_BUILD={build} --top {TOP} {' '.join(sources)}; "
                  f"proc; flatten; opt_clean; simplemap; opt_clean; write_json {netlist}")
        result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True,
                                timeout=600, cwd=ROOT)
        if result.returncode != 0 or not os.path.exists(netlist):
            print(result.stdout + result.stderr)
            fail("yosys could not read the bridge")
        with open(netlist) as handle:
            return json.load(handle)["modules"][TOP]


def main():
    parser = argparse.ArgumentParser(description="Check that no flop is fed by a reset it does not share")
    parser.add_argument("--build", default="GftCfgDefault")
    args = parser.parse_args()

    print(f"reset_groups: reading {TOP} in {args.build}")
    module = read_netlist(args.build)

    # Name every bit
    names = {}
    for name, net in module["netnames"].items():
        if net.get("hide_name", 0):
            continue
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, int) and bit not in names:
                names[bit] = name if len(net["bits"]) == 1 else f"{name}[{index}]"
    ports = {}
    for name, port in module["ports"].items():
        for bit in port["bits"]:
            if isinstance(bit, int):
                ports[bit] = name

    # Find the driver of every bit
    gates = {}
    flops = {}
    for cell_name, cell in module["cells"].items():
        kind = cell["type"]
        pins = cell["connections"]
        if kind in GATES:
            gates[pins["Y"][0]] = [pins[pin][0] for pin in GATES[kind]]
            continue
        split = flop_pins(kind)
        if split is None:
            fail(f"cell {cell_name} of type {kind} not understood")
        clock, async_pins, data_pins = split
        source = cell.get("attributes", {}).get("src", "")
        flops[pins["Q"][0]] = {
            "clock": pins[clock][0],
            "async": [pins[pin][0] for pin in async_pins],
            "data": [pins[pin][0] for pin in data_pins],
            "sync": any(wrapper in source for wrapper in SYNC_WRAPPERS),
        }
    if not flops:
        fail("no flops found")
    print(f"reset_groups: {len(flops)} flops, {len(gates)} gates")

    def cone(start):
        """Flops and ports that reach the given bits through gates"""
        found_flops = set()
        found_ports = set()
        stack = list(start)
        seen = set()
        while stack:
            bit = stack.pop()
            if not isinstance(bit, int) or bit in seen:
                continue
            seen.add(bit)
            if bit in flops:
                found_flops.add(bit)
            elif bit in gates:
                stack.extend(gates[bit])
            elif bit in ports:
                found_ports.add(ports[bit])
            else:
                fail(f"bit {names.get(bit, bit)} has no driver")
        return found_flops, found_ports

    # Resets that can change a flop between edges of its own clock
    async_memo = {}

    def async_resets(bit, depth=0):
        if bit in async_memo:
            return async_memo[bit]
        if depth > 64:
            fail(f"reset loop through {names.get(bit, bit)}")
        flop = flops[bit]
        resets = set()
        sources, inputs = cone(flop["async"])
        resets.update(inputs)
        for source in sources:
            resets.update(async_resets(source, depth + 1))
            if flops[source]["clock"] != flop["clock"]:
                resets.add(f"flops of {names.get(flops[source]['clock'], 'another clock')}")
        async_memo[bit] = frozenset(resets)
        return async_memo[bit]

    # Find the group of every flop
    by_name = defaultdict(list)
    for bit in flops:
        by_name[names.get(bit, "").split("[")[0].split(".")[0]].append(bit)
    groups = {}
    for bit, flop in flops.items():
        base = names.get(bit, "").split("[")[0]
        if flop["async"]:
            groups[bit] = async_resets(bit)
        elif base.split(".")[0] in QUALIFIERS:
            qualifier = QUALIFIERS[base.split(".")[0]]
            if qualifier not in by_name:
                fail(f"qualifier {qualifier} of {base} not found")
            groups[bit] = async_resets(by_name[qualifier][0])
        elif flop["sync"]:
            groups[bit] = frozenset()
        else:
            fail(f"flop {names.get(bit, bit)} has no reset and no qualifier")

    summary = defaultdict(set)
    for bit, group in groups.items():
        summary[" and ".join(sorted(group)) or "none"].add(names.get(bit, str(bit)).split("[")[0])
    for group in sorted(summary):
        print(f"reset_groups: reset by {group}: {', '.join(sorted(summary[group]))}")

    # Every flop must be reset by each reset that can change its inputs between edges
    violations = defaultdict(set)
    for bit, flop in flops.items():
        if flop["sync"]:
            continue
        sources, _ = cone(flop["data"])
        for source in sources:
            extra = async_resets(source) - groups[bit]
            if extra:
                target = names.get(bit, str(bit)).split("[")[0]
                violations[target].add((names.get(source, str(source)).split("[")[0],
                                        " and ".join(sorted(extra))))
    for target in sorted(violations):
        for source, extra in sorted(violations[target]):
            print(f"reset_groups: {target} is fed by {source}, which {extra} clears between clock edges")
    if violations:
        print(f"reset_groups: FAIL, {len(violations)} registers cross reset groups")
        sys.exit(1)
    print("reset_groups: PASS, every flop shares the resets of the flops that feed it")


if __name__ == "__main__":
    main()

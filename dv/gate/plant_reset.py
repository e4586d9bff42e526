#!/usr/bin/env python3
# =============================================================================
# plant_reset.py : netlist copy with one flop reset removed
# =============================================================================
"""Writes a copy of a synthesized ASAP7 netlist in which one reset flop that
drives a control output has lost its reset. This is a deliberate test bug for
the gate-level reset check, applied to a copy and never to the product.

The flop is the one nearest the output, through logic only, whose next state
depends on its own output. A flop without that loop takes a known value on
the first clock edge in reset, so its missing reset cannot be seen at a port.
"""

import argparse
import re
import sys
from collections import deque
from pathlib import Path

CELL = re.compile(r"^  (\w+) (\S+)\s*\(\n(.*?)\n  \);$", re.M | re.S)
PIN = re.compile(r"\.(\w+)\(([^()]*)\)")
OUTPUT_PINS = {"Y", "QN", "CON", "SN", "H", "L"}
RESET_FLOP = "DFFASRHQNx1_ASAP7_75t_R"
PLAIN_FLOP = "DFFHQNx1_ASAP7_75t_R"
RESET_PINS = ("RESETN", "SETN")


# -----------------------------------------------------------------------------
# Netlist graph
# -----------------------------------------------------------------------------

class Netlist:
    def __init__(self, text):
        self.text = text
        self.cells = {}
        self.spans = {}
        self.driver = {}
        for match in CELL.finditer(text):
            kind, name, body = match.groups()
            if kind in ("module", "input", "output", "wire"):
                continue
            pins = dict(PIN.findall(body))
            self.cells[name] = (kind, pins)
            self.spans[name] = match.span()
            for pin, net in pins.items():
                if pin in OUTPUT_PINS or pin.startswith("rd_out"):
                    self.driver[net] = name

    @staticmethod
    def stops(kind):
        return kind.startswith("DFF") or kind.startswith("fakeram")

    def cone(self, net):
        """State cells in the fan-in of a net, nearest first, with their depth."""
        found, seen = [], set()
        queue = deque([(net, 0)])
        while queue:
            net, depth = queue.popleft()
            name = self.driver.get(net)
            if name is None or name in seen:
                continue
            seen.add(name)
            kind, pins = self.cells[name]
            if self.stops(kind):
                found.append((depth, name))
                continue
            for pin, source in pins.items():
                if pin not in OUTPUT_PINS:
                    queue.append((source, depth + 1))
        return found

    def holds(self, name):
        """The flop's next state depends on its own output."""
        _, pins = self.cells[name]
        return any(other == name for _, other in self.cone(pins["D"]))


# -----------------------------------------------------------------------------
# Planting
# -----------------------------------------------------------------------------

def choose(netlist, port):
    for depth, name in netlist.cone(port):
        if netlist.cells[name][0] == RESET_FLOP and netlist.holds(name):
            return depth, name
    return None, None


def plant(netlist, name):
    _, pins = netlist.cells[name]
    lines = [f"  {PLAIN_FLOP} {name} ("]
    lines += [f"    .{pin}({net})," for pin, net in pins.items() if pin not in RESET_PINS]
    lines[-1] = lines[-1].rstrip(",")
    lines.append("  );")
    first, last = netlist.spans[name]
    return netlist.text[:first] + "\n".join(lines) + netlist.text[last:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--port", required=True, help="control output to break")
    parser.add_argument("netlist")
    parser.add_argument("out")
    args = parser.parse_args()

    netlist = Netlist(Path(args.netlist).read_text())
    depth, name = choose(netlist, args.port)
    if name is None:
        sys.exit(f"plant_reset: no reset flop with a hold loop drives {args.port}")
    Path(args.out).write_text(plant(netlist, name))
    print(f"plant_reset: {name.lstrip(chr(92))} ({RESET_FLOP}, {depth} cells from "
          f"{args.port}) replaced by {PLAIN_FLOP} without reset")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Register shells for the black-box lanes, so the timer sees their outputs launch."""

import re
import sys
from pathlib import Path

# Every black-box lane registers its outputs, so each output bit is modelled
# as one flip-flop on clk_i, and each data input bit ends at one flip-flop
# with no logic in between. A path into the box then ends at the box boundary,
# and the inside of the lane is timed in the lane's own run.
FLOP = "DFFHQNx1_ASAP7_75t_R"
XOR = "XOR2x1_ASAP7_75t_R"
CLOCK = "clk_i"
NOT_DATA = {CLOCK, "rst_ni"}
PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?\\?(\S+);")


class ShellError(Exception):
    pass


def bits(low, high, name):
    if high is None:
        return [name]
    return [f"{name}[{index}]" for index in range(min(low, high), max(low, high) + 1)]


def shell(header, ports, live=False):
    inputs = [bit for direction, bit in ports if direction == "input"]
    outputs = [bit for direction, bit in ports if direction == "output"]
    data = [bit for bit in inputs if bit.split("[")[0] not in NOT_DATA]
    if CLOCK not in inputs or not data:
        raise ShellError(f"{header.split()[1]}: no {CLOCK} or no data input")
    lines = [header]
    for direction, bit in ports:
        name, _, index = bit.partition("[")
        if not index:
            lines.append(f"  {direction} {name};")
    declared = {}
    for direction, bit in ports:
        name, _, index = bit.partition("[")
        if index:
            declared.setdefault((direction, name), []).append(int(index.rstrip("]")))
    for (direction, name), indices in declared.items():
        lines.append(f"  {direction} [{max(indices)}:{min(indices)}] {name};")
    if live:
        lines.extend(live_body(data, outputs))
    else:
        for number, bit in enumerate(data):
            lines.append(f"  {FLOP} capture_{number} (.CLK({CLOCK}), .D({bit}), .QN());")
        for number, bit in enumerate(outputs):
            lines.append(f"  {FLOP} launch_{number} (.CLK({CLOCK}), .D({data[0]}), .QN({bit}));")
    lines.append("endmodule")
    return "\n".join(lines)


def live_body(data, outputs):
    """Capture and launch flip-flops of a shell that is placed and routed.

    The layout flow removes logic that drives no output, so every capture
    flip-flop feeds a launch flip-flop, through a chain of XOR gates where a
    launch flip-flop takes several captures. Only the bits of vector outputs
    share out the captures, and a one-bit output repeats one capture, because
    a lane's valid that the unit leaves unread (the butterfly's valid_o in
    agt_ntt_ring) would otherwise take its captures, and the logic that feeds
    them, out of the floorplan.
    """
    lines = [f"  wire [{len(data) - 1}:0] captured;"]
    for number, bit in enumerate(data):
        lines.append(f"  {FLOP} capture_{number} (.CLK({CLOCK}), .D({bit}), .QN(captured[{number}]));")
    vectors = [bit for bit in outputs if "[" in bit] or outputs
    places = {bit: place for place, bit in enumerate(vectors)}
    for number, bit in enumerate(outputs):
        if bit in places:
            place = places[bit]
            taps = [f"captured[{index}]" for index in range(place % len(data), len(data), len(vectors))]
        else:
            taps = [f"captured[{number % len(data)}]"]
        for step in range(1, len(taps)):
            name = f"fold_{number}_{step}"
            lines.append(f"  wire {name};")
            lines.append(f"  {XOR} {name}_gate (.A({taps[step - 1]}), .B({taps[step]}), .Y({name}));")
            taps[step] = name
        lines.append(f"  {FLOP} launch_{number} (.CLK({CLOCK}), .D({taps[-1]}), .QN({bit}));")
    return lines


def main():
    arguments = sys.argv[1:]
    live = arguments[:1] == ["--live"]
    if live:
        arguments = arguments[1:]
    if len(arguments) != 2:
        print("usage: shell.py [--live] BLACK_BOXES.v SHELLS.v", file=sys.stderr)
        return 2
    text = Path(arguments[0]).read_text()
    modules = []
    try:
        for block in re.findall(r"^module .*?^endmodule", text, re.M | re.S):
            # A long port list is written over several lines
            head, _, body = block.partition(";")
            header = " ".join(head.split()) + ";"
            ports = []
            for line in body.splitlines():
                match = PORT.match(line)
                if match:
                    direction, high, low, name = match.groups()
                    high = None if high is None else int(high)
                    low = None if low is None else int(low)
                    ports.extend((direction, bit) for bit in bits(low, high, name))
            modules.append(shell(header, ports, live))
    except ShellError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    Path(arguments[1]).write_text("\n\n".join(["// Register shells of the black-box lanes"] + modules) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Write the ties of resolve.py into both cut sides, so that their inputs and
outputs carry the same names."""

import argparse
import json
import re
import sys


def read_blif(path):
    with open(path) as handle:
        lines = handle.read().replace("\\\n", "").split("\n")
    inputs, outputs, body = [], [], []
    for line in lines:
        words = line.split()
        if words and words[0] == ".inputs":
            inputs += words[1:]
        elif words and words[0] == ".outputs":
            outputs += words[1:]
        else:
            body.append(line)
    return inputs, outputs, body


def port_order(name):
    """Bits of one word in a row, by number."""
    match = re.match(r"^(.*)\[([0-9]+)\]$", name)
    return (match.group(1), int(match.group(2))) if match else (name, -1)


def write_blif(path, inputs, outputs, body, extra):
    model = next(i for i, line in enumerate(body) if line.startswith(".model"))
    end = max(i for i, line in enumerate(body) if line.startswith(".end"))
    # Both sides list their ports in one order, for the checks that match
    # by position
    lines = body[: model + 1] + [".inputs " + " ".join(sorted(inputs, key=port_order)),
                                 ".outputs " + " ".join(sorted(outputs, key=port_order))]
    lines += body[model + 1 : end] + extra + body[end:]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def constant(net, value):
    return [".names " + net] + (["1"] if value == "1" else [])


def tied(net, tie, prefix):
    """A constant, a copy of a twin, or its inverse (~twin)."""
    if tie in ("0", "1"):
        return constant(net, tie)
    if tie.startswith("~"):
        return [".names %s%s %s" % (prefix, tie[1:], net), "0 1"]
    return [".names %s%s %s" % (prefix, tie, net), "1 1"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reference", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--ties", required=True)
    parser.add_argument("--reference-out", required=True)
    parser.add_argument("--netlist-out", required=True)
    args = parser.parse_args()
    with open(args.ties) as handle:
        ties = json.load(handle)
    if ties["netlist_only"]:
        sys.exit("error: registers of the netlist that the reference lacks: %s"
                 % " ".join(ties["netlist_only"][:20]))

    # REFERENCE
    inputs, outputs, body = read_blif(args.reference)
    extra = []
    for name, tie in sorted(ties["ties"].items()):
        inputs.remove("Q__" + name)
        extra += tied("Q__" + name, tie, "Q__")
    for name in ties["unseen"]:
        outputs.remove("D__" + name)
    write_blif(args.reference_out, inputs, outputs, body, extra)

    # NETLIST
    net_inputs, net_outputs, body = read_blif(args.netlist)
    extra = []
    for name, tie in sorted(ties["ties"].items()):
        net_outputs.append("D__" + name)
        extra += tied("D__" + name, tie, "D__")
    for name in ties["unseen"]:
        net_inputs.append("Q__" + name)
    write_blif(args.netlist_out, net_inputs, net_outputs, body, extra)

    if sorted(inputs) != sorted(net_inputs) or sorted(outputs) != sorted(net_outputs):
        only_reference = sorted(set(inputs + outputs) - set(net_inputs + net_outputs))
        only_netlist = sorted(set(net_inputs + net_outputs) - set(inputs + outputs))
        sys.exit("error: the sides differ in ports: reference only %s, netlist only %s"
                 % (" ".join(only_reference[:10]), " ".join(only_netlist[:10])))
    print("ports: %d inputs, %d outputs on each side" % (len(inputs), len(outputs)))


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Cut both sides of a unit's equivalence check at their registers.

The reference is a BLIF file written by Yosys from the RTL, the netlist is a
module of the kept synthesis. Each register is replaced by an input Q__name
for its output and an output D__name for its next state, so that the two
sides become combinational and can be compared output by output.
"""

import argparse
import gzip
import json
import re
import sys

FLOP_RE = re.compile(r"^\s+(DFFHQNx[0-9]+_ASAP7_75t_R)\s+(\\\S+|\S+)\s*\($")


def register_name(instance):
    name = instance[1:] if instance.startswith("\\") else instance
    return re.sub(r"\$.*$", "", name)


def check_flop_cells(cells, libraries):
    """The cut takes QN as the inverse of D one clock before."""
    text = ""
    for library in libraries:
        opener = gzip.open if library.endswith(".gz") else open
        with opener(library, "rt") as handle:
            text += handle.read()
    for cell in sorted(cells):
        start = text.find("cell (%s)" % cell)
        if start < 0:
            sys.exit("error: no Liberty cell %s" % cell)
        end = text.find("\n  cell (", start + 1)
        body = text[start:end]
        wanted = ['function : "IQN"', "ff (IQN,IQNN)", 'clocked_on : "CLK"', 'next_state : "!D"']
        missing = [line for line in wanted if line not in body]
        if missing or "clear" in body or "preset" in body:
            sys.exit("error: %s is not a plain rising-edge flip-flop with QN" % cell)


def cut_netlist(source, target, libraries):
    """Replace each flip-flop of the netlist by a port pair."""
    with open(source) as handle:
        lines = handle.read().split("\n")
    out = []
    registers = {}
    cells = set()
    index = 0
    while index < len(lines):
        match = FLOP_RE.match(lines[index])
        if not match:
            out.append(lines[index])
            index += 1
            continue
        cells.add(match.group(1))
        body = []
        index += 1
        while not lines[index].strip().startswith(");"):
            body.append(lines[index].strip())
            index += 1
        index += 1
        pins = dict(re.findall(r"\.(\w+)\((.*?)\),?$", line)[0] for line in body)
        name = register_name(match.group(2))
        if name in registers:
            sys.exit("error: two flip-flops of the netlist are named %s" % name)
        registers[name] = pins
    check_flop_cells(cells, libraries)

    # PORTS
    header_end = next(i for i, line in enumerate(out) if line.rstrip().endswith(");"))
    ports = []
    declarations = []
    assigns = []
    for number, (name, pins) in enumerate(sorted(registers.items())):
        q_port = "\\Q__%s " % name
        d_port = "\\D__%s " % name
        ports += [q_port, d_port]
        declarations += ["  input %s;" % q_port, "  output %s;" % d_port]
        if pins.get("QN"):
            assigns.append("  assign %s = ~%s;" % (pins["QN"], q_port))
        assigns.append("  assign %s = %s;" % (d_port, pins["D"]))
    header = out[: header_end + 1]
    header[-1] = header[-1].rstrip()[:-2] + ",\n    " + ",\n    ".join(ports) + ");"
    body = out[header_end + 1 :]
    end = max(i for i, line in enumerate(body) if line.startswith("endmodule"))
    text = "\n".join(header + declarations + body[:end] + assigns + body[end:])
    with open(target, "w") as handle:
        handle.write(text)
    return sorted(registers)


def cut_blif(source, target, netlist_names):
    """Replace each latch of the reference by a port pair, named after the
    netlist's register where one of the latch's names is one."""
    with open(source) as handle:
        text = handle.read().replace("\\\n", "")
    registers = {}
    keep = []
    inputs = []
    outputs = []
    lines = text.split("\n")
    aliases = {}
    for number, line in enumerate(lines[:-1]):
        words = line.split()
        if len(words) == 3 and words[0] == ".names" and lines[number + 1].strip() == "1 1":
            aliases.setdefault(words[1], []).append(words[2])
    for line in lines:
        words = line.split()
        if words and words[0] == ".latch":
            if words[3:5] != ["re", "i_clk"]:
                sys.exit("error: %s is not a latch on the rising edge of i_clk" % line)
            registers[words[2]] = (words[1], [words[2]] + aliases.get(words[2], []))
            continue
        if words and words[0] == ".subckt":
            sys.exit("error: the reference holds a cell that is not a gate: %s" % line)
        if words and words[0] == ".inputs":
            inputs += words[1:]
            continue
        if words and words[0] == ".outputs":
            outputs += words[1:]
            continue
        keep.append(line)
    body = []
    named = {}
    for q_net, (d_net, names) in registers.items():
        chosen = next((name for name in names if name in netlist_names), q_net)
        if chosen in named:
            sys.exit("error: two latches of the reference are named %s" % chosen)
        named[chosen] = (q_net, d_net)
    for name, (q_net, d_net) in sorted(named.items()):
        inputs.append("Q__" + name)
        outputs.append("D__" + name)
        body += [".names Q__%s %s" % (name, q_net), "1 1", ".names %s D__%s" % (d_net, name), "1 1"]
    model = next(i for i, line in enumerate(keep) if line.startswith(".model"))
    end = max(i for i, line in enumerate(keep) if line.startswith(".end"))
    lines = keep[: model + 1] + [".inputs " + " ".join(inputs), ".outputs " + " ".join(outputs)]
    lines += keep[model + 1 : end] + body + keep[end:]
    with open(target, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return sorted(named)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--netlist-out", required=True)
    parser.add_argument("--reference", required=True)
    parser.add_argument("--reference-out", required=True)
    parser.add_argument("--libs", nargs="+", required=True)
    parser.add_argument("--registers", required=True)
    args = parser.parse_args()
    gate = cut_netlist(args.netlist, args.netlist_out, args.libs)
    gold = cut_blif(args.reference, args.reference_out, set(gate))
    with open(args.registers, "w") as handle:
        json.dump({"reference": gold, "netlist": gate}, handle, indent=1)
    only_gold = sorted(set(gold) - set(gate))
    only_gate = sorted(set(gate) - set(gold))
    print("registers: %d in the reference, %d in the netlist, %d matched"
          % (len(gold), len(gate), len(set(gold) & set(gate))))
    print("reference only: %d %s" % (len(only_gold), " ".join(only_gold[:20])))
    print("netlist only: %d %s" % (len(only_gate), " ".join(only_gate[:20])))


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Give each register that only one side has its part in the proof.

A register of the reference without a namesake in the netlist was removed or
joined by synthesis. Random simulation of the cut reference proposes for
each one a constant, a netlist register with the same or the inverse next
state, or neither (a register that no output sees). The proposal is only a guess: the
combinational proof that follows checks it, because the reference's output
of the register must then equal the netlist's constant or twin, and an
unseen register stays a free input of the reference.
"""

import argparse
import json
import sys

import numpy as np

WORDS = 64  # 4,096 patterns a round


def read_aiger(path):
    """Binary AIGER with symbols; returns inputs, outputs and gates."""
    with open(path, "rb") as handle:
        data = handle.read()
    header_end = data.index(b"\n")
    fields = data[:header_end].split()
    if fields[0] != b"aig":
        sys.exit("error: %s is not binary AIGER" % path)
    maximum, inputs, latches, outputs, ands = (int(field) for field in fields[1:6])
    if latches:
        sys.exit("error: %s has latches" % path)
    position = header_end + 1
    output_literals = []
    for _ in range(outputs):
        end = data.index(b"\n", position)
        output_literals.append(int(data[position:end]))
        position = end + 1

    def number():
        nonlocal position
        value = 0
        shift = 0
        while True:
            byte = data[position]
            position += 1
            value |= (byte & 0x7F) << shift
            if not byte & 0x80:
                return value
            shift += 7

    gates = np.zeros((ands, 2), dtype=np.int64)
    for index in range(ands):
        left = 2 * (inputs + 1 + index)
        delta0 = number()
        delta1 = number()
        gates[index, 0] = left - delta0
        gates[index, 1] = left - delta0 - delta1
    names_in = [""] * inputs
    names_out = [""] * outputs
    for line in data[position:].split(b"\n"):
        if line.startswith(b"c"):
            break
        if line[:1] in (b"i", b"o"):
            kind, rest = line.split(b" ", 1)
            index = int(kind[1:])
            (names_in if kind[:1] == b"i" else names_out)[index] = rest.decode()
    return names_in, names_out, output_literals, gates, maximum


def simulate(aiger, values):
    """values: one row of words per input; returns one row per output."""
    names_in, names_out, output_literals, gates, maximum = aiger
    nodes = np.zeros((maximum + 1, WORDS), dtype=np.uint64)
    nodes[1 : len(names_in) + 1] = values
    first = len(names_in) + 1
    full = np.uint64(0xFFFFFFFFFFFFFFFF)
    for index, (left, right) in enumerate(gates):
        a = nodes[left >> 1]
        b = nodes[right >> 1]
        if left & 1:
            a = a ^ full
        if right & 1:
            b = b ^ full
        nodes[first + index] = a & b
    result = np.empty((len(output_literals), WORDS), dtype=np.uint64)
    for index, literal in enumerate(output_literals):
        result[index] = nodes[literal >> 1] ^ (full if literal & 1 else np.uint64(0))
    return result


def closeness(name, twin):
    """Twins of the same word and the nearest bit come first."""
    base, _, bit = name.rpartition("[")
    twin_base, _, twin_bit = twin.rpartition("[")
    if base != twin_base:
        return (1, twin)
    try:
        return (0, abs(int(bit.rstrip("]")) - int(twin_bit.rstrip("]"))))
    except ValueError:
        return (0, twin)


def patterns(rng, count, round_number):
    """Uniform rounds, with sparse and dense rounds and all-0 and all-1."""
    shape = (count, WORDS)
    uniform = rng.integers(0, 2**63, size=shape, dtype=np.uint64) * 2 + \
        rng.integers(0, 2, size=shape, dtype=np.uint64)
    if round_number % 4 == 1:
        return uniform & (rng.integers(0, 2**63, size=shape, dtype=np.uint64) * 2) & \
            (rng.integers(0, 2**63, size=shape, dtype=np.uint64) * 2 + 1)
    if round_number % 4 == 2:
        return uniform | (rng.integers(0, 2**63, size=shape, dtype=np.uint64) * 2) | \
            (rng.integers(0, 2**63, size=shape, dtype=np.uint64) * 2 + 1)
    if round_number == 3:
        return np.zeros(shape, dtype=np.uint64)
    if round_number == 7:
        return np.full(shape, 0xFFFFFFFFFFFFFFFF, dtype=np.uint64)
    return uniform


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reference-aig", required=True)
    parser.add_argument("--registers", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--rounds", type=int, default=8)
    args = parser.parse_args()
    with open(args.registers) as handle:
        registers = json.load(handle)
    netlist = set(registers["netlist"])
    only = [name for name in registers["reference"] if name not in netlist]
    extra = [name for name in registers["netlist"] if name not in set(registers["reference"])]
    aiger = read_aiger(args.reference_aig)
    names_in, names_out = aiger[0], aiger[1]
    input_index = {name: index for index, name in enumerate(names_in)}
    output_index = {name: index for index, name in enumerate(names_out)}
    rng = np.random.default_rng(1)

    # Constants and twins are found in turns, because a constant can make
    # two registers equal that differ for a free input.
    ties = {}
    for _ in range(8):
        signatures = {}
        for round_number in range(args.rounds):
            values = patterns(rng, len(names_in), round_number)
            for name, tie in ties.items():
                target = values[input_index["Q__" + name]]
                if tie == "0":
                    target[:] = 0
                elif tie == "1":
                    target[:] = np.uint64(0xFFFFFFFFFFFFFFFF)
                elif tie.startswith("~"):
                    target[:] = ~values[input_index["Q__" + tie[1:]]]
                else:
                    target[:] = values[input_index["Q__" + tie]]
            outputs = simulate(aiger, values)
            for name in registers["reference"]:
                signatures.setdefault(name, []).append(outputs[output_index["D__" + name]].copy())
        keys = {name: np.concatenate(rows).tobytes() for name, rows in signatures.items()}
        inverse = {name: (~np.concatenate(rows)).tobytes() for name, rows in signatures.items()}
        zero = bytes(len(next(iter(keys.values()))))
        one = b"\xff" * len(zero)
        by_key = {}
        for name in registers["reference"]:
            if name in netlist:
                by_key.setdefault(keys[name], []).append(name)
        new = {}
        for name in only:
            if keys[name] == zero:
                new[name] = "0"
            elif keys[name] == one:
                new[name] = "1"
            elif keys[name] in by_key:
                new[name] = min(by_key[keys[name]], key=lambda twin: closeness(name, twin))
            elif inverse[name] in by_key:
                new[name] = "~" + min(by_key[inverse[name]], key=lambda twin: closeness(name, twin))
        if new == ties:
            break
        ties = new
    unseen = [name for name in only if name not in ties]
    with open(args.out, "w") as handle:
        json.dump({"ties": ties, "unseen": unseen, "netlist_only": extra}, handle, indent=1)
    print("reference only: %d constant, %d joined, %d unseen; netlist only: %d"
          % (sum(tie in ("0", "1") for tie in ties.values()),
             sum(tie not in ("0", "1") for tie in ties.values()),
             len(unseen), len(extra)))


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Prove the cut reference and netlist equal, one word of outputs at a time.

Both AIGER files list the same inputs and outputs in the same order, which
is checked first. The outputs are taken in groups of one word (or CHUNK
bits of a longer word), and each group is given to the engines in turn
until one proves it or finds a difference. A group that no engine decides
stays open. Only a run in which every group is proved exits 0.
"""

import argparse
import concurrent.futures
import json
import re
import subprocess
import sys
import time

import numpy as np

from resolve import read_aiger

# ABC's &acec was left out, because it called two equal squares different
# from an all-zero input.
ENGINES = {
    "cec": "&cec -C 100000",
}


def cone_of(aiger, outputs):
    """AND nodes (ascending) and inputs (by index) in the fan-in of outputs."""
    names_in, _, literals, gates, _ = aiger
    first = len(names_in) + 1
    seen = set()
    stack = [literals[index] >> 1 for index in outputs]
    nodes, inputs = [], set()
    while stack:
        node = stack.pop()
        if node in seen or node == 0:
            continue
        seen.add(node)
        if node < first:
            inputs.add(node - 1)
        else:
            nodes.append(node)
            left, right = gates[node - first]
            stack += [int(left) >> 1, int(right) >> 1]
    return sorted(nodes), inputs


def simulate_cone(aiger, nodes, outputs, values, words):
    names_in, _, literals, gates, _ = aiger
    first = len(names_in) + 1
    full = np.uint64(0xFFFFFFFFFFFFFFFF)
    store = {0: np.zeros(words, dtype=np.uint64)}
    for index, row in values.items():
        store[index + 1] = row
    for node in nodes:
        left, right = gates[node - first]
        a = store[int(left) >> 1]
        b = store[int(right) >> 1]
        a = ~a if left & 1 else a
        b = ~b if right & 1 else b
        store[node] = a & b
    result = []
    for index in outputs:
        literal = literals[index]
        row = store[literal >> 1]
        result.append(row ^ full if literal & 1 else row)
    return result


def exhaust(reference, netlist, outputs, deadline, words=8192):
    """Every input pattern of the joint support, in batches of 64 words."""
    ref_nodes, ref_inputs = cone_of(reference, outputs)
    net_nodes, net_inputs = cone_of(netlist, outputs)
    support = sorted(ref_inputs | net_inputs)
    width = len(support)
    total_words = max(1, 2 ** max(width - 6, 0))
    words = min(words, total_words)
    lane_patterns = [np.uint64(pattern) for pattern in (
        0xAAAAAAAAAAAAAAAA, 0xCCCCCCCCCCCCCCCC, 0xF0F0F0F0F0F0F0F0,
        0xFF00FF00FF00FF00, 0xFFFF0000FFFF0000, 0xFFFFFFFF00000000)]
    offsets = np.arange(words, dtype=np.uint64)
    for start in range(0, total_words, words):
        if time.time() > deadline:
            return "open (time-out)", width
        values = {}
        for position, index in enumerate(support):
            if position < 6:
                values[index] = np.full(words, lane_patterns[position], dtype=np.uint64)
            else:
                bits = ((offsets + np.uint64(start)) >> np.uint64(position - 6)) & np.uint64(1)
                values[index] = np.uint64(0) - bits
        left = simulate_cone(reference, ref_nodes, outputs, values, words)
        right = simulate_cone(netlist, net_nodes, outputs, values, words)
        for bit, (a, b) in enumerate(zip(left, right)):
            if not np.array_equal(a, b):
                return "different", width
    return "proved", width


def split_by_support(reference, netlist, first, count, limit):
    """Runs of outputs whose joint support stays within limit."""
    runs = []
    current, support = [], set()
    for index in range(first, first + count):
        inputs = cone_of(reference, [index])[1] | cone_of(netlist, [index])[1]
        if current and len(support | inputs) > limit:
            runs.append((current, support))
            current, support = [], set()
        current.append(index)
        support |= inputs
    if current:
        runs.append((current, support))
    return runs


def groups_of(names, chunk):
    groups = []
    for index, name in enumerate(names):
        base = re.sub(r"\[[0-9]+\]$", "", name)
        if groups and groups[-1][0] == base and groups[-1][2] < chunk:
            groups[-1][2] += 1
        else:
            groups.append([base, index, 1])
    return groups


def run_engine(work, reference, netlist, group, engine, seconds):
    base, first, count = group
    stem = "%s/cone_%d" % (work, first)
    command = ("&r %s; &cone -O %d -R %d -a; &w %s_r.aig; &r %s; &cone -O %d -R %d -a; &w %s_n.aig; "
               "%s %s_r.aig %s_n.aig"
               % (reference, first, count, stem, netlist, first, count, stem, ENGINES[engine], stem, stem))
    start = time.time()
    try:
        result = subprocess.run(["yosys-abc", "-c", command], capture_output=True, text=True,
                                timeout=seconds)
        text = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        text = "time-out"
    elapsed = time.time() - start
    lowered = text.lower()
    if "time-out" == text:
        verdict = "open (time-out)"
    elif "not equivalent" in lowered or "are different" in lowered or "is not equivalent" in lowered:
        verdict = "different"
    elif "networks are equivalent" in lowered or "are equivalent" in lowered:
        verdict = "proved"
    else:
        verdict = "open"
    return verdict, elapsed, text[-600:]


def prove_group(work, reference, netlist, group, engines, seconds, aigers, limit):
    tries = []
    for engine in engines:
        if engine == "sim":
            start = time.time()
            runs = split_by_support(aigers[0], aigers[1], group[1], group[2], limit)
            widths = [len(support) for _, support in runs]
            if max(widths) > limit:
                tries.append({"engine": engine, "verdict": "open", "seconds": 0,
                              "log": "support of %d inputs is over %d" % (max(widths), limit)})
                continue
            verdict = "proved"
            for outputs, _ in runs:
                verdict, _ = exhaust(aigers[0], aigers[1], outputs, start + seconds)
                if verdict != "proved":
                    break
            tries.append({"engine": engine, "verdict": verdict, "seconds": round(time.time() - start, 1),
                          "log": "supports %s" % widths})
            if verdict in ("proved", "different"):
                break
            continue
        verdict, elapsed, text = run_engine(work, reference, netlist, group, engine, seconds)
        tries.append({"engine": engine, "verdict": verdict, "seconds": round(elapsed, 1), "log": text})
        if verdict in ("proved", "different"):
            break
    return group, tries


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reference", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--engines", default="sim,cec")
    parser.add_argument("--seconds", type=float, default=300)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--chunk", type=int, default=64)
    parser.add_argument("--limit", type=int, default=28, help="largest support that sim enumerates")
    parser.add_argument("--only", default="", help="groups whose word name contains this text")
    parser.add_argument("--report", required=True)
    args = parser.parse_args()

    reference = read_aiger(args.reference)
    netlist = read_aiger(args.netlist)
    if reference[0] != netlist[0] or reference[1] != netlist[1]:
        sys.exit("error: the two sides do not list the same ports in the same order")
    engines = args.engines.split(",")
    for engine in engines:
        if engine not in ENGINES and engine != "sim":
            sys.exit("error: unknown engine %s" % engine)
    groups = groups_of(reference[1], args.chunk)
    if args.only:
        groups = [group for group in groups if args.only in group[0]]

    start = time.time()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(prove_group, args.work, args.reference, args.netlist, group, engines,
                               args.seconds, (reference, netlist), args.limit) for group in groups]
        for future in concurrent.futures.as_completed(futures):
            group, tries = future.result()
            verdict = tries[-1]["verdict"]
            results.append({"word": group[0], "first": group[1], "outputs": group[2],
                             "verdict": verdict, "tries": tries})
            if verdict != "proved":
                print("%s [%d+%d]: %s (%s)" % (group[0], group[1], group[2], verdict,
                                              ", ".join("%s %.0f s" % (item["engine"], item["seconds"])
                                                        for item in tries)), flush=True)
    results.sort(key=lambda item: item["first"])
    proved = sum(item["outputs"] for item in results if item["verdict"] == "proved")
    different = sum(item["outputs"] for item in results if item["verdict"] == "different")
    total = sum(item["outputs"] for item in results)
    summary = {"outputs": total, "proved": proved, "different": different,
               "open": total - proved - different, "groups": len(results),
               "seconds": round(time.time() - start, 1), "results": results}
    with open(args.report, "w") as handle:
        json.dump(summary, handle, indent=1)
    print("outputs %d: %d proved, %d different, %d open, in %.0f s"
          % (total, proved, different, total - proved - different, time.time() - start))
    sys.exit(0 if proved == total else 1)


if __name__ == "__main__":
    main()

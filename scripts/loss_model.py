#!/usr/bin/env python3

import argparse
import sys

import numpy as np
from scipy import linalg

LOW_LOSS = 0.005
HIGH_LOSS = 0.05
TOLERANCE = 0.25
SCALES = [2.5 + 0.125 * step for step in range(13)]


def read_log(path):
    run = {"arrivals": {}}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if line.startswith("perf region "):
                keys = fields[2::2]
                values = fields[3::2]
                run.update({key: int(value) for key, value in zip(keys, values)})
            elif line.startswith("perf arrivals "):
                run["arrivals"][fields[2]] = int(fields[3])
            elif line.startswith("perf members "):
                run.setdefault("members", {})[fields[2]] = (int(fields[4]), int(fields[6]))
            elif line.startswith("perf entries "):
                keys = fields[1::2]
                values = fields[2::2]
                run.update({key: int(value) for key, value in zip(keys, values)})
    if not run["arrivals"] or "regions" not in run:
        raise SystemExit(f"{path}: no arrival statistics")
    return run


def group_rates(run, scale=1.0):
    exposure = run["regions"] * run["crossings"]
    return {kind: scale * count / exposure for kind, count in run["arrivals"].items()}


def accept(kind, singles, pairs, depth, only=None):
    free = depth - singles - 2 * pairs
    held = 0
    blocked = 0
    for member in kind:
        if free > 0:
            if member != "S":
                free -= 1
                held += 1
        elif only is None or member == only:
            blocked += 1
    pairs += held // 2
    singles += held % 2
    return (singles, pairs), blocked


def entry_loss(rates, depth, hold, only=None):
    states = [(a, b) for b in range(depth // 2 + 1) for a in range(depth - 2 * b + 1)]
    index = {state: number for number, state in enumerate(states)}
    generator = np.zeros((len(states), len(states)))
    for state in states:
        singles, pairs = state
        for kind, rate in rates.items():
            target, _ = accept(kind, singles, pairs, depth)
            if target != state:
                generator[index[state], index[target]] += rate
        if singles:
            generator[index[state], index[(singles - 1, pairs)]] += singles / hold
        if pairs:
            generator[index[state], index[(singles, pairs - 1)]] += pairs / hold
    np.fill_diagonal(generator, -generator.sum(axis=1))
    system = generator.T.copy()
    system[-1, :] = 1.0
    right = np.zeros(len(states))
    right[-1] = 1.0
    occupancy = linalg.solve(system, right)
    lost = sum(rate * occupancy[index[state]] * accept(kind, *state, depth, only)[1]
               for state in states for kind, rate in rates.items())
    offered = sum(rate * (len(kind) if only is None else kind.count(only))
                  for kind, rate in rates.items())
    return lost / offered


def erlang_b(servers, load):
    inverse = 1.0
    for count in range(1, servers + 1):
        inverse = 1.0 + inverse * count / load
    return 1.0 / inverse


def choose(args):
    run = read_log(args.logs[0])
    scale = run["rate_milli"] / 1000.0
    fitting = []
    for target in SCALES:
        loss = entry_loss(group_rates(run, target / scale), args.depth, args.hold)
        print(f"scale {target:.3f} model {100 * loss:.3f} %", file=sys.stderr)
        if LOW_LOSS <= loss <= HIGH_LOSS:
            fitting.append(target)
    if len(fitting) < 3:
        raise SystemExit("fewer than three rates with 0.5 % to 5 % predicted loss")
    picks = [fitting[0], fitting[len(fitting) // 2], fitting[-1]]
    print(" ".join(str(int(round(1000 * pick))) for pick in picks))


def compare(args):
    misses = 0
    for path in args.logs:
        run = read_log(path)
        rates = group_rates(run)
        model = entry_loss(rates, args.depth, args.hold)
        single = erlang_b(args.depth, sum(rates.values()) * args.hold)
        measured = run["lost_entries"] / run["entries"]
        error = (measured - model) / model
        verdict = "PASS" if abs(error) <= TOLERANCE else "MISS"
        misses += verdict == "MISS"
        for member, (entries, lost) in sorted(run.get("members", {}).items()):
            print(f"  {member} entries: measured {100 * lost / entries:.3f} % of {entries}, "
                  f"model {100 * entry_loss(rates, args.depth, args.hold, member):.3f} %",
                  file=sys.stderr)
        print(f"region overflow at {run['rate_milli'] / 1000:.3f} x design: "
              f"measured {100 * measured:.3f} % ({run['lost_entries']} of {run['entries']} "
              f"entries, {run['crossings']} crossings x {run['regions']} regions), "
              f"model {100 * model:.3f} % (Erlang B without groups {100 * single:.3f} %), "
              f"error {100 * error:+.1f} %: {verdict}")
    return 1 if misses else 0


def main():
    parser = argparse.ArgumentParser(description="Group-arrival loss model of the region buffer")
    parser.add_argument("mode", choices=["choose", "compare"],
                        help="choose three raised rates, or compare region bench runs")
    parser.add_argument("logs", nargs="+", help="region bench outputs")
    parser.add_argument("--depth", type=int, default=8)
    parser.add_argument("--hold", type=float, default=511.0, help="crossings an entry is held")
    args = parser.parse_args()
    if args.mode == "choose":
        choose(args)
        return 0
    return compare(args)


if __name__ == "__main__":
    sys.exit(main())

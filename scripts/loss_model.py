#!/usr/bin/env python3

import argparse
import collections
import math
import random
import sys

import numpy as np
from scipy import special

LOW_LOSS = 0.005
HIGH_LOSS = 0.05
TOLERANCE = 0.25
SOURCE_TOLERANCE = 0.03
SCALES = [2.5 + 0.125 * step for step in range(13)]

# CLUSTER SOURCE OF THE PERFORMANCE BENCHES
HITS_PER_PIXEL = 1.5e9 * 2.5e-5 * 25.0e-9
MEAN_CLUSTER = 3.9
SIZE_PERCENT = [(10, 1), (25, 2), (45, 3), (65, 4), (80, 5), (90, 6), (95, 7), (100, 8)]
OVERFLOW_PROBABILITY = 0.05
WALK_PROBABILITY = 0.5
WALK_TOT = 2
TOT_LIMIT = 15
TOT_OVERFLOW = 15
TW_THRESHOLD = 2

# REGION BENCH
ROWS = 16
COLS = 32
REGIONS = ROWS * COLS // 4
DEPTH = 8
HOLD = 511
WARMUP = 1500
LAGS = 32
BATCHES = 10


def read_log(path):
    run = {"members": {}}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if line.startswith("perf region "):
                run.update({key: int(value) for key, value in zip(fields[2::2], fields[3::2])})
            elif line.startswith("perf members "):
                run["members"][fields[2]] = (int(fields[4]), int(fields[6]))
            elif line.startswith("perf entries "):
                run.update({key: int(value) for key, value in zip(fields[1::2], fields[2::2])})
            elif line.startswith("perf lags "):
                run["lags"] = [int(value) for value in fields[2:]]
            elif line.startswith("perf rule "):
                run["rule_lost"] = int(fields[3])
                run["rule_matched"] = int(fields[5])
            elif line.startswith("perf occupancy "):
                run["occupancy"] = [int(value) for value in fields[3::2]]
            elif line.startswith("perf batch_entries "):
                run["batch_entries"] = [int(value) for value in fields[2:]]
            elif line.startswith("perf batch_lost "):
                run["batch_lost"] = [int(value) for value in fields[2:]]
    needed = ["regions", "crossings", "hold", "depth", "rate_milli", "lags", "entries",
              "lost_entries", "occupancy", "batch_entries", "batch_lost"]
    if not run["members"] or any(key not in run for key in needed):
        raise SystemExit(f"{path}: incomplete region bench output")
    if len(run["lags"]) != LAGS or len(run["occupancy"]) != 3 or \
            len(run["batch_entries"]) != len(run["batch_lost"]):
        raise SystemExit(f"{path}: malformed region bench output")
    return run


def erlang_b(servers, load):
    """Erlang B for a real number of servers, through the incomplete gamma function."""
    return math.exp(servers * math.log(load) - load - special.gammaln(servers + 1)) / \
        special.gammaincc(servers + 1, load)


def traffic(run, scale=1.0):
    """Held entries per region and crossing, their peakedness, and the share of followers."""
    exposure = run["regions"] * run["crossings"]
    counts = {kind: entries for kind, (entries, _) in run["members"].items()}
    held = counts.get("L", 0) + counts.get("F", 0)
    rate = held / exposure
    # An entry opened at the strobe of crossing n expires in crossing n + hold,
    # before that crossing's strobe, so it is present at hold - 1 strobes.
    span = run["hold"] - 1
    variance = rate * (1 - rate)
    for lag, pairs in enumerate(run["lags"], start=1):
        variance += 2 * (1 - lag / span) * (pairs / exposure - rate * rate)
    followers = (counts.get("F", 0) + counts.get("S", 0)) / sum(counts.values())
    return scale * rate, variance / rate, followers, span


def predict(rate, peakedness, followers, span, depth):
    """Loss of first entries, of followers and of all entries."""
    load = rate * span
    first = erlang_b(depth / peakedness, load / peakedness)
    # A follower is lost when the entry before it took the last place or was lost.
    follower = min(1.0, first * (1 + depth / load))
    return first, follower, (1 - followers) * first + followers * follower


def occupancy_peakedness(run):
    samples, total, squares = run["occupancy"]
    mean = total / samples
    return (squares / samples - mean * mean) / mean


def relative_error(run):
    """Standard error of the measured loss over its batches, relative to the loss."""
    entries = np.array(run["batch_entries"], dtype=float)
    lost = np.array(run["batch_lost"], dtype=float)
    if entries.min() <= 0 or lost.sum() == 0:
        return float("nan")
    ratio = lost.sum() / entries.sum()
    count = len(entries)
    spread = np.sum((lost - ratio * entries) ** 2) / (count * (count - 1))
    return math.sqrt(spread) / entries.mean() / ratio


def choose(args):
    run = read_log(args.logs[0])
    scale = run["rate_milli"] / 1000.0
    fitting = []
    for target in SCALES:
        rate, peakedness, followers, span = traffic(run, target / scale)
        loss = predict(rate, peakedness, followers, span, run["depth"])[2]
        print(f"scale {target:.3f} model {100 * loss:.3f} %", file=sys.stderr)
        if LOW_LOSS <= loss <= HIGH_LOSS:
            fitting.append(target)
    if len(fitting) < 3:
        raise SystemExit("fewer than three rates with 0.5 % to 5 % predicted loss")
    picks = [fitting[0], fitting[len(fitting) // 2], fitting[-1]]
    print(" ".join(str(int(round(1000 * pick))) for pick in picks))


def compare(args):
    for path in args.logs:
        run = read_log(path)
        rate, peakedness, followers, span = traffic(run)
        first, follower, model = predict(rate, peakedness, followers, span, run["depth"])
        poisson = predict(rate, 1.0, followers, span, run["depth"])[2]
        measured = run["lost_entries"] / run["entries"]
        error = (measured - model) / model
        verdict = "PASS" if abs(error) <= TOLERANCE else "MISS"
        for kind, (entries, lost) in sorted(run["members"].items()):
            expected = follower if kind in "FS" else first
            print(f"  {kind} entries: measured {100 * lost / entries:.3f} % of {entries}, "
                  f"model {100 * expected:.3f} %", file=sys.stderr)
        print(f"region overflow at {run['rate_milli'] / 1000:.3f} x design ({args.source}): "
              f"measured {100 * measured:.3f} % +- {100 * relative_error(run):.1f} % "
              f"({run['lost_entries']} of {run['entries']} entries, "
              f"{run['crossings']} crossings x {run['regions']} regions), "
              f"model {100 * model:.3f} % (peakedness {peakedness:.4f}, "
              f"{occupancy_peakedness(run):.4f} over a whole hold, "
              f"{100 * poisson:.3f} % as Poisson), error {100 * error:+.1f} %, "
              f"buffer rule {run.get('rule_lost', 'n/a')} lost, {run.get('rule_matched', 'n/a')} "
              f"matched: {verdict}")


def agree(args):
    """Entries per region and crossing of the replica against those of the bench."""
    bench, replica = read_log(args.logs[0]), read_log(args.logs[1])
    if bench["rate_milli"] != replica["rate_milli"]:
        raise SystemExit("the two runs are at different rates")
    worst = 0.0
    parts = []
    for kinds, name in (("LF", "held"), ("S", "emptied")):
        rates = []
        for run in (bench, replica):
            count = sum(run["members"].get(kind, (0, 0))[0] for kind in kinds)
            rates.append(count / (run["regions"] * run["crossings"]))
        difference = rates[1] / rates[0] - 1 if rates[0] else float("inf")
        if name == "held":
            worst = abs(difference)
        parts.append(f"{name} {rates[0]:.6f} and {rates[1]:.6f} ({100 * difference:+.1f} %)")
    verdict = "PASS" if worst <= SOURCE_TOLERANCE else "MISS"
    print(f"cluster source of the replica at {bench['rate_milli'] / 1000:.3f} x design, entries "
          f"per region and crossing of bench and replica: {', '.join(parts)}: {verdict}")


# REPLICA
# The cluster source and the buffer rule of the region bench, written again in
# Python so that the model can be held against far more crossings than the RTL
# runs give.
def tot_code(length):
    return length if length < TOT_LIMIT else TOT_OVERFLOW


def poisson_draw(generator, mean):
    limit = math.exp(-mean)
    product = generator.random()
    count = 0
    while product > limit:
        count += 1
        product *= generator.random()
    return count


def make_cluster(generator):
    draw = generator.randrange(100)
    size = next(size for limit, size in SIZE_PERCENT if draw < limit)
    row = generator.randrange(ROWS)
    col = generator.randrange(COLS)
    if generator.random() < OVERFLOW_PROBABILITY:
        length = generator.randint(16, 30)
    else:
        length = generator.randint(4, 14)
    pixels = [(row, col, length, 0)]
    attempts = 0
    while len(pixels) < size and attempts < 30:
        row, col = pixels[generator.randrange(len(pixels))][:2]
        direction = generator.randrange(4)
        attempts += 1
        row = (row + {0: 1, 1: -1}.get(direction, 0)) % ROWS
        col = (col + {2: 1, 3: -1}.get(direction, 0)) % COLS
        if any(pixel[0] == row and pixel[1] == col for pixel in pixels):
            continue
        length = 1 + generator.randint(0, 3) + generator.randint(0, 3)
        walked = int(length <= WALK_TOT and generator.random() < WALK_PROBABILITY)
        pixels.append((row, col, length, walked))
    return pixels


def member(earlier, current):
    if not earlier:
        return "L"
    large = any(tot_code(length) > TW_THRESHOLD for length in earlier.values())
    if large and all(tot_code(length) <= TW_THRESHOLD for length in current.values()):
        return "S"
    return "F"


def replica(args):
    rate_milli, crossings, seed = args.replica
    generator = random.Random(seed)
    clusters_per_crossing = rate_milli / 1000.0 * HITS_PER_PIXEL * ROWS * COLS / MEAN_CLUSTER
    last_high = [-1000] * (ROWS * COLS)
    pending = collections.defaultdict(dict)  # crossing: region: pixel: length
    release = [[] for _ in range(REGIONS)]
    opened = [-10] * REGIONS
    recent = [collections.deque() for _ in range(REGIONS)]
    held_at = [[] for _ in range(REGIONS)]
    members = collections.Counter()
    lost_members = collections.Counter()
    lags = [0] * LAGS
    batch_entries = [0] * BATCHES
    batch_lost = [0] * BATCHES
    hits = lost_hits = busy_drops = 0
    end = WARMUP + crossings

    for n in range(end):
        for _ in range(poisson_draw(generator, clusters_per_crossing)):
            for row, col, length, walked in make_cluster(generator):
                pixel = row * COLS + col
                if n + walked < last_high[pixel] + 2:
                    busy_drops += 1
                    continue
                last_high[pixel] = n + walked + length - 1
                region = (row // 2) * (COLS // 2) + col // 2
                pending[n + walked].setdefault(region, {})[2 * (row % 2) + col % 2] = length
        current = pending.get(n, {})
        earlier = pending.get(n - 1, {})
        counted = n >= WARMUP
        batch = (n - WARMUP) * BATCHES // crossings
        for region, edges in current.items():
            kind = member(earlier.get(region), edges)
            release[region] = [leave for leave in release[region] if leave > n]
            if counted:
                members[kind] += 1
                hits += len(edges)
                batch_entries[batch] += 1
            if len(release[region]) >= DEPTH:
                if counted:
                    lost_members[kind] += 1
                    lost_hits += len(edges)
                    batch_lost[batch] += 1
            else:
                longest = max([1] + [tot_code(length) for length in edges.values()])
                emptied = kind == "S" and opened[region] == n - 1
                release[region].append(n + 1 + longest if emptied else n + HOLD)
                opened[region] = n
            if kind != "S":
                while recent[region] and recent[region][0] < n - LAGS:
                    recent[region].popleft()
                if counted:
                    for before in recent[region]:
                        lags[n - before - 1] += 1
                recent[region].append(n)
                held_at[region].append(n)
        pending.pop(n - 2, None)

    # Occupancy of an unlimited buffer after every strobe of the counted crossings.
    samples = total = squares = 0
    for crossings_held in held_at:
        opened_in = np.zeros(end, dtype=np.int64)
        np.add.at(opened_in, np.array(crossings_held, dtype=np.int64), 1)
        running = np.cumsum(opened_in)
        occupancy = running.copy()
        occupancy[HOLD - 1:] -= running[:end - HOLD + 1]
        occupancy = occupancy[WARMUP:]
        samples += occupancy.size
        total += int(occupancy.sum())
        squares += int((occupancy * occupancy).sum())

    entries = sum(members.values())
    lost = sum(lost_members.values())
    print(f"perf region depth {DEPTH} regions {REGIONS} crossings {crossings} "
          f"rate_milli {rate_milli} hold {HOLD}")
    for kind in sorted(members):
        print(f"perf members {kind} entries {members[kind]} lost {lost_members[kind]}")
    print(f"perf entries {entries} lost_entries {lost} hits {hits} lost_hits {lost_hits} "
          f"busy_drops {busy_drops}")
    print("perf lags " + " ".join(str(count) for count in lags))
    print(f"perf occupancy samples {samples} sum {total} squares {squares}")
    print("perf batch_entries " + " ".join(str(count) for count in batch_entries))
    print("perf batch_lost " + " ".join(str(count) for count in batch_lost))


def main():
    parser = argparse.ArgumentParser(description="Loss model of the region buffer")
    parser.add_argument("mode", choices=["choose", "compare", "agree", "replica"],
                        help="choose three raised rates, compare region runs with the model, "
                        "check the replica's source against a bench run, or run the replica")
    parser.add_argument("logs", nargs="*", help="region bench or replica outputs")
    parser.add_argument("--source", default="128 RTL regions", help="what the logs measured")
    parser.add_argument("--replica", nargs=3, type=int, metavar=("RATE_MILLI", "CROSSINGS", "SEED"),
                        help="settings of a replica run")
    args = parser.parse_intermixed_args()
    if args.mode == "replica":
        if not args.replica:
            parser.error("replica needs --replica RATE_MILLI CROSSINGS SEED")
        replica(args)
        return 0
    if not args.logs or (args.mode == "agree" and len(args.logs) != 2):
        parser.error(f"{args.mode} needs region run outputs")
    # The verdict of compare and agree is in each line they print.
    {"choose": choose, "agree": agree, "compare": compare}[args.mode](args)
    return 0


if __name__ == "__main__":
    sys.exit(main())

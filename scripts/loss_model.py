#!/usr/bin/env python3

import argparse
import math
import sys

from scipy import special

LOW_LOSS = 0.005
HIGH_LOSS = 0.05
TOLERANCE = 0.25
SCALES = [2.5 + 0.125 * step for step in range(13)]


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
    needed = ["regions", "crossings", "hold", "depth", "lags", "entries", "lost_entries"]
    if not run["members"] or any(key not in run for key in needed):
        raise SystemExit(f"{path}: incomplete region bench output")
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
    misses = 0
    for path in args.logs:
        run = read_log(path)
        rate, peakedness, followers, span = traffic(run)
        first, follower, model = predict(rate, peakedness, followers, span, run["depth"])
        poisson = predict(rate, 1.0, followers, span, run["depth"])[2]
        measured = run["lost_entries"] / run["entries"]
        error = (measured - model) / model
        verdict = "PASS" if abs(error) <= TOLERANCE else "MISS"
        misses += verdict == "MISS"
        for kind, (entries, lost) in sorted(run["members"].items()):
            expected = follower if kind in "FS" else first
            print(f"  {kind} entries: measured {100 * lost / entries:.3f} % of {entries}, "
                  f"model {100 * expected:.3f} %", file=sys.stderr)
        print(f"region overflow at {run['rate_milli'] / 1000:.3f} x design: "
              f"measured {100 * measured:.3f} % ({run['lost_entries']} of {run['entries']} "
              f"entries, {run['crossings']} crossings x {run['regions']} regions), "
              f"model {100 * model:.3f} % (peakedness {peakedness:.4f}, "
              f"{100 * poisson:.3f} % as Poisson), error {100 * error:+.1f} %, "
              f"buffer rule {run.get('rule_lost', 'n/a')} lost, {run.get('rule_matched', 'n/a')} "
              f"matched: {verdict}")
    return 1 if misses else 0


def main():
    parser = argparse.ArgumentParser(description="Loss model of the region buffer")
    parser.add_argument("mode", choices=["choose", "compare"],
                        help="choose three raised rates, or compare region bench runs")
    parser.add_argument("logs", nargs="+", help="region bench outputs")
    args = parser.parse_args()
    if args.mode == "choose":
        choose(args)
        return 0
    return compare(args)


if __name__ == "__main__":
    sys.exit(main())

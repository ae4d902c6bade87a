#!/usr/bin/env python3
import math
import re
import sys

LANES = {"one": 1, "two": 2, "four": 4}
USAGE = "usage: perf_merge.py OUTPUT SEED:LOG [SEED:LOG ...]"

# Line layouts: "tagged" lines print their tag and then key and value pairs,
# "keyed" lines start with their first key. Each key is merged by a rule.
LAYOUTS = {
    "top": ("tagged", [("rows", "same"), ("cols", "same"), ("rate_milli", "same"),
                       ("triggers", "sum"), ("events", "sum"), ("crossings", "sum"),
                       ("clocks", "sum")]),
    "hits": ("keyed", [("hits", "sum"), ("found", "sum"), ("lost", "sum"),
                       ("lost_tagged", "sum"), ("lost_untagged", "sum"), ("extra", "sum"),
                       ("wrong_tot", "sum")]),
    "inefficiency": ("keyed", [("inefficiency", "ratio")]),
    "flags": ("tagged", [("untagged", "sum"), ("coalesced", "sum"), ("truncated", "sum"),
                         ("duplicate", "sum"), ("timeout", "sum"), ("stale", "sum"),
                         ("tag_error", "sum")]),
    "latency_ns": ("tagged", [("p50", "histogram"), ("p999", "histogram"),
                              ("max", "histogram")]),
    "column_stalls": ("keyed", [("column_stalls", "sum")]),
    "overflow": ("tagged", [("lost", "sum"), ("drain_busy", "sum"), ("found", "sum"),
                            ("readout_lost", "sum"), ("cut", "sum")]),
    "region_loss": ("tagged", [("edges", "sum"), ("chip", "sum"), ("drain_busy", "sum"),
                               ("expired", "sum"), ("mismatches", "sum"), ("unmatched", "sum")]),
    "lost_flag": ("tagged", [("events", "sum"), ("unflagged_misses", "sum"), ("complete", "sum"),
                             ("unexplained", "sum")]),
    "column_model": ("tagged", [("delay", "same"), ("tokens", "sum"), ("late", "sum"),
                                ("latest", "max")]),
    "link": ("tagged", [("rate_milli", "same"), ("triggers", "sum"), ("events", "sum"),
                        ("crossings", "sum"), ("column_delay", "same")]),
    "records": ("keyed", [("records", "sum"), ("empty", "sum"), ("coalesced", "sum"),
                          ("truncated", "sum"), ("stalled_clocks", "sum")]),
}
COLUMN_TOKEN = [("records", "key"), ("tokens", "sum"), ("mean", "weighted"), ("max", "max"),
                ("first_mean", "weighted")]
REQUIRED = {
    "top": ["top", "hits", "inefficiency", "flags", "payload", "latency_ns", "latency_hist",
            "column_stalls", "overflow", "region_loss", "lost_flag", "column_model"],
    "link": ["link", "records", "payload", "latency_ns", "latency_hist"],
}
PAYLOAD = re.compile(r"^perf payload (\S+) of (one|two|four)-lane capacity "
                     r"\((\d+) blocks in (\d+) slots\)$")


class MergeError(Exception):
    pass


def number(text):
    try:
        return int(text)
    except ValueError:
        try:
            return float(text)
        except ValueError:
            raise MergeError(f"{text!r} is not a number") from None


def pairs(tokens, keys, where):
    names = [key for key, _ in keys]
    if len(tokens) != 2 * len(names) or tokens[0::2] != names:
        raise MergeError(f"{where}: expected keys {' '.join(names)}")
    return {key: number(value) for key, value in zip(tokens[0::2], tokens[1::2])}


def percentile(histogram, fraction):
    total = sum(histogram.values())
    index = min(max(math.ceil(fraction * total) - 1, 0), total - 1)
    seen = 0
    for value in sorted(histogram):
        seen += histogram[value]
        if seen > index:
            return value
    raise MergeError("empty latency histogram")


def read_segment(path):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise MergeError(f"{path}: {error.strerror}") from None
    if not any(line.startswith("TEST PASSED") for line in lines):
        raise MergeError(f"{path}: no TEST PASSED")
    for line in lines:
        if line.startswith(("%Fatal", "%Error")) or "FAIL" in line or "Assertion failed" in line:
            raise MergeError(f"{path}: {line.strip()}")

    figures = {"column_token": {}}
    for line in lines:
        tokens = line.split()
        if len(tokens) < 2 or tokens[0] != "perf":
            continue
        tag = tokens[1]
        where = f"{path}: perf {tag}"
        if tag in figures and tag != "column_token":
            raise MergeError(f"{where} printed twice")
        if tag == "payload":
            match = PAYLOAD.match(line.strip())
            if not match:
                raise MergeError(f"{where} unparsed")
            figures[tag] = {"lanes": match[2], "blocks": int(match[3]), "slots": int(match[4])}
        elif tag == "latency_hist":
            histogram = {}
            for item in tokens[2:]:
                value, _, count = item.partition(":")
                histogram[int(value)] = int(count)
            figures[tag] = histogram
        elif tag == "column_token":
            row = pairs(tokens[2:], COLUMN_TOKEN, where)
            figures[tag][row["records"]] = row
        elif tag in LAYOUTS:
            layout, keys = LAYOUTS[tag]
            figures[tag] = pairs(tokens[2:] if layout == "tagged" else tokens[1:], keys, where)
        else:
            raise MergeError(f"{where} is not known to the merge")

    kind = "top" if "top" in figures else "link"
    missing = [tag for tag in REQUIRED[kind] if tag not in figures]
    if missing:
        raise MergeError(f"{path}: no perf {', '.join(missing)}")

    # The histogram must hold exactly the latencies of the printed percentiles.
    histogram = figures["latency_hist"]
    events = figures[kind]["events"]
    if sum(histogram.values()) != events:
        counted = sum(histogram.values())
        raise MergeError(f"{path}: latency histogram of {counted} for {events} events")
    printed = figures["latency_ns"]
    for key, fraction in (("p50", 0.5), ("p999", 0.999), ("max", 1.0)):
        if percentile(histogram, fraction) != printed[key]:
            raise MergeError(f"{path}: latency {key} {printed[key]} is not that of its histogram")
    return kind, figures


def merge_keys(tag, keys, segments):
    merged = {}
    for key, rule in keys:
        values = [figures[tag][key] for figures in segments]
        if rule == "sum":
            merged[key] = sum(values)
        elif rule == "max":
            merged[key] = max(values)
        elif rule == "same":
            if len(set(values)) != 1:
                raise MergeError(f"perf {tag} {key} differs between segments: {values}")
            merged[key] = values[0]
    return merged


def merge(kind, segments):
    lines = []

    def emit(tag, layout, values):
        text = " ".join(f"{key} {value}" for key, value in values.items())
        lines.append(f"perf {tag} {text}" if layout == "tagged" else f"perf {text}")

    for tag in REQUIRED[kind]:
        if tag == "inefficiency":
            hits = lines_hits["hits"]
            value = 1.0 if hits == 0 else lines_hits["lost"] / hits
            lines.append(f"perf inefficiency {value:.7f}")
        elif tag == "payload":
            lanes = {figures[tag]["lanes"] for figures in segments}
            if len(lanes) != 1:
                raise MergeError(f"perf payload lanes differ between segments: {sorted(lanes)}")
            lanes = lanes.pop()
            blocks = sum(figures[tag]["blocks"] for figures in segments)
            slots = sum(figures[tag]["slots"] for figures in segments)
            fraction = 0.0 if slots == 0 else blocks / (LANES[lanes] * slots)
            lines.append(f"perf payload {fraction:.4f} of {lanes}-lane capacity "
                         f"({blocks} blocks in {slots} slots)")
        elif tag == "latency_ns":
            histogram = {}
            for figures in segments:
                for value, count in figures["latency_hist"].items():
                    histogram[value] = histogram.get(value, 0) + count
            lines.append(f"perf latency_ns p50 {percentile(histogram, 0.5)} p999 "
                         f"{percentile(histogram, 0.999)} max {percentile(histogram, 1.0)}")
            text = "".join(f" {value}:{histogram[value]}" for value in sorted(histogram))
            lines.append(f"perf latency_hist{text}")
        elif tag == "latency_hist":
            continue
        else:
            layout, keys = LAYOUTS[tag]
            values = merge_keys(tag, keys, segments)
            if tag == "hits":
                lines_hits = values
            emit(tag, layout, values)

    # Mean delays are weighted by their token counts.
    if kind == "top":
        buckets = sorted({records for figures in segments for records in figures["column_token"]})
        for records in buckets:
            rows = [figures["column_token"][records] for figures in segments
                    if records in figures["column_token"]]
            tokens = sum(row["tokens"] for row in rows)
            mean = sum(row["mean"] * row["tokens"] for row in rows) / tokens
            first = sum(row["first_mean"] * row["tokens"] for row in rows) / tokens
            lines.append(f"perf column_token records {records} tokens {tokens} mean {mean:.2f} "
                         f"max {max(row['max'] for row in rows)} first_mean {first:.2f}")
    return lines


def main():
    if len(sys.argv) < 3:
        sys.exit(USAGE)
    output = sys.argv[1]
    seeds = []
    try:
        segments = []
        kinds = set()
        for argument in sys.argv[2:]:
            seed, _, path = argument.partition(":")
            if not seed.isdigit() or not path:
                raise MergeError(f"{argument!r} is not SEED:LOG")
            seeds.append(seed)
            kind, figures = read_segment(path)
            kinds.add(kind)
            segments.append(figures)
        if len(kinds) != 1:
            raise MergeError("segments of different benches")
        kind = kinds.pop()
        lines = merge(kind, segments)
        triggers = ",".join(str(figures[kind]["triggers"]) for figures in segments)
        lines.append(f"perf segments {len(segments)} seeds {','.join(seeds)} triggers {triggers}")
        lines.append("TEST PASSED")
        status = 0
    except MergeError as error:
        lines = [f"FAIL merge of {len(sys.argv) - 2} segments: {error}"]
        print(lines[0], file=sys.stderr)
        status = 1
    with open(output, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    sys.exit(status)


if __name__ == "__main__":
    main()

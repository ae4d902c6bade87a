#!/usr/bin/env python3
"""Table of the layout runs of make pnr: python3 scripts/pnr_report.py [--rst] [UNIT ...]

Reads each unit's run from PNR_CACHE under the key of this checkout's sources.
--rst prints the table as a list-table for the performance note."""
import json
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
from pnr_key import cache  # noqa: E402

UNITS = ["pixel_region", "core", "column", "matrix", "eoc_fifo", "merge_node", "merge_slice",
         "trigger_manager", "global_regs", "event_builder", "formatter", "lanes", "loss_sum",
         "periphery"]
CORNER_CHECKS = [("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold"),
                 ("WC", "recovery"), ("WC", "removal"), ("BC", "recovery"), ("BC", "removal")]
# Levels that bound the wire from a discriminator pin to its first sampler stage
SAMPLING_UNITS = ["pixel_region", "core"]
HOLD_BUFFERS = re.compile(r"Inserted (\d+) hold buffers")


class Missing(Exception):
    pass


def metric(path, key):
    try:
        value = json.loads(path.read_text())[key]
    except (OSError, ValueError, KeyError) as error:
        raise Missing(f"{key} in {path.name}: {error}")
    if not isinstance(value, (int, float)):
        raise Missing(f"{key} in {path.name} is {value!r}")
    return value


def read_unit(unit):
    key = subprocess.run([sys.executable, str(ROOT / "scripts/pnr_key.py"), unit],
                         capture_output=True, text=True)
    if key.returncode != 0 or not key.stdout.strip():
        raise Missing(f"no key: {key.stderr.strip()}")
    home = cache() / f"omr_{unit}" / key.stdout.strip()
    if not (home / "finished").exists():
        raise Missing(f"run {key.stdout.strip()} has not finished")
    logs = home / "logs/asap7" / f"omr_{unit}" / "base"
    reports = home / "reports/asap7" / f"omr_{unit}" / "base"
    row = {"unit": unit, "key": key.stdout.strip()}

    # ROUTING AND SLACK
    signoff = reports / "6_signoff.rpt"
    if not signoff.exists():
        raise Missing(f"{signoff.name} not written")
    slack = {}
    for line in signoff.read_text().splitlines():
        words = line.split()
        if words[:2] == ["nets", "routed"] and len(words) == 5:
            row["routed"], row["nets"] = int(words[2]), int(words[4])
        elif len(words) == 7 and words[0] == "slack":
            slack[(words[1], words[2])] = (float(words[4]), float(words[6]))
        elif len(words) == 4 and words[0] == "endpoints":
            row.setdefault("endpoints", {})[(words[1], words[2])] = int(words[3])
        else:
            raise Missing(f"unparsed line in {signoff.name}: {line!r}")
    if "nets" not in row:
        raise Missing(f"no routed-net line in {signoff.name}")
    checks = CORNER_CHECKS + ([("WC", "sampling"), ("BC", "sampling")]
                              if unit in SAMPLING_UNITS else [])
    for check in checks:
        if check not in slack:
            raise Missing(f"no {check[0]} {check[1]} slack in {signoff.name}")
    row["slack"] = slack

    # DESIGN RULES, CELLS AND AREA
    row["drc"] = int(metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    final = logs / "6_report.json"
    row["cells"] = int(metric(final, "finish__design__instance__count__stdcell"))
    row["macros"] = int(metric(final, "finish__design__instance__count__macros"))
    row["area"] = metric(final, "finish__design__instance__area")
    row["utilization"] = metric(final, "finish__design__instance__utilization")

    # HOLD BUFFERS
    # Hold repair runs after clock-tree synthesis and again after global routing.
    row["hold_buffers"] = 0
    for stage in ("4_1_cts.log", "5_1_grt.log"):
        try:
            text = (logs / stage).read_text(errors="replace")
        except OSError as error:
            raise Missing(f"{stage}: {error}")
        row["hold_buffers"] += sum(int(count) for count in HOLD_BUFFERS.findall(text))

    # RUN TIME AND MEMORY
    seconds, peak = 0.0, 0
    stage_logs = sorted(logs.glob("[1-6]_*.log"))
    if not stage_logs:
        raise Missing("no stage logs")
    pattern = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                         r"Peak memory: (\d+)KB")
    for log in stage_logs:
        found = pattern.findall(log.read_text(errors="replace"))
        if not found:
            raise Missing(f"no elapsed time in {log.name}")
        for hours, minutes, secs, memory in found:
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak = max(peak, int(memory))
    row["minutes"] = seconds / 60
    row["peak_gb"] = peak / 1024 / 1024
    return row


def passes(row):
    slack = row["slack"]
    return (row["routed"] == row["nets"] and row["drc"] == 0
            and all(slack[check][0] >= 0 for check in CORNER_CHECKS)
            and all(slack[(corner, "sampling")][0] >= 0 for corner in ("WC", "BC")
                    if (corner, "sampling") in slack))


def main():
    arguments = sys.argv[1:]
    rst = "--rst" in arguments
    units = [name for name in arguments if name != "--rst"] or UNITS
    status = 0
    header = ("unit", "key", "cells", "hold buffers", "macros", "area um2", "util %", "routed",
              "DRC", *(f"{corner} {check}" for corner, check in CORNER_CHECKS), "WC sampling",
              "min", "GB",
              "sign-off")
    rows = []
    for unit in units:
        try:
            row = read_unit(unit)
        except Missing as error:
            rows.append([unit, f"MISSING: {error}"])
            status = 1
            continue
        verdict = "PASS" if passes(row) else "FAIL"
        status |= verdict != "PASS"
        slacks = [f"{row['slack'][check][0]:.0f} ({row['slack'][check][1]:.0f})"
                  for check in CORNER_CHECKS]
        sampling = row["slack"].get(("WC", "sampling"))
        sampling = f"{sampling[0]:.0f} ({sampling[1]:.0f})" if sampling else "-"
        rows.append([unit, row["key"], f"{row['cells']:,}", str(row["hold_buffers"]),
                     str(row["macros"]), f"{row['area']:,.0f}",
                     f"{100 * row['utilization']:.1f}",
                     f"{row['routed']:,} of {row['nets']:,}", str(row["drc"]), *slacks,
                     sampling,
                     f"{row['minutes']:.0f}", f"{row['peak_gb']:.1f}", verdict])

    # TABLE
    if rst:
        print(".. list-table:: Layout results of ``make pnr``\n   :header-rows: 1\n")
        for line in [header] + rows:
            line = list(line) + [""] * (len(header) - len(line))
            print(f"   * - {line[0]}")
            for cell in line[1:]:
                print(f"     - {cell}".rstrip())
    else:
        print(f"runs read from {cache()}, each under the key of this checkout")
        for line in [header] + rows:
            print(" | ".join(line))
    return status


if __name__ == "__main__":
    sys.exit(main())

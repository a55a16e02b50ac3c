#!/usr/bin/env python3
# ============================================================================
# pnr_report.py
# Figures and pass or fail of one layout
# ============================================================================

import json
import pathlib
import re
import sys


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} not found")
    return path.read_text(errors="replace")


def metric(logs, step, key):
    metrics = json.loads(read(logs / f"{step}.json"))
    if key not in metrics:
        raise Missing(f"{key} not in {step}.json")
    return metrics[key]


def line(text, pattern, name):
    found = re.findall(pattern, text, re.MULTILINE)
    if len(found) != 1:
        raise Missing(f"{name} found {len(found)} times in layout_timing.log")
    return found[0]


def step_times(logs):
    elapsed = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
    seconds, peak = 0.0, 0
    for log in sorted(logs.glob("[1-6]_*.log")):
        found = elapsed.findall(read(log))
        if not found:
            raise Missing(f"no elapsed time in {log.name}")
        hours, minutes, secs, memory = found[-1]
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak = max(peak, int(memory))
    return seconds, peak


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py <work home> <top>")
    top = sys.argv[2]
    logs = pathlib.Path(sys.argv[1], "logs", "asap7", top, "base")

    # Figures
    try:
        timing = read(logs / "layout_timing.log")
        if line(timing, r"^scn_parasitics\s+(\S+)$", "parasitics") != "spef":
            raise Missing("timing not from extracted parasitics")
        figures = {
            "cells": int(line(timing, r"^scn_cells\s+(\d+)$", "cells")),
            "area_um2": round(float(metric(logs, "6_report", "finish__design__instance__area")), 1),
            "utilization_pct": round(100.0 * float(metric(logs, "6_report", "finish__design__instance__utilization")), 1),
        }
        for check in ("setup", "hold"):
            for corner in ("WC", "BC"):
                pattern = rf"^scn_{check}_slack\s+{corner} (-?[\d.]+)$"
                figures[f"{check}_{corner}_ps"] = float(line(timing, pattern, f"{check} slack {corner}"))
        figures["drc"] = int(metric(logs, "5_2_route", "detailedroute__route__drc_errors"))
        figures["antenna_nets"] = int(metric(logs, "5_2_route", "detailedroute__antenna__violating__nets"))
        figures["unrouted_nets"] = int(line(timing, r"^scn_unrouted_nets\s+(\d+)$", "unrouted nets"))
        for net in ("VDD", "VSS"):
            figures[f"unpowered_{net}"] = int(line(timing, rf"^scn_power_grid\s+{net} (\d+)$", f"{net} grid check"))
            figures[f"floating_{net}"] = int(line(timing, rf"^scn_power_shapes\s+{net} (\d+)$", f"{net} grid shapes"))
        seconds, peak = step_times(logs)
        figures["flow_minutes"] = round(seconds / 60.0, 1)
        figures["peak_gb"] = round(peak / 1e6, 2)
    except (Missing, ValueError) as error:
        print(f"{top}: FAIL, report incomplete: {error}")
        sys.exit(1)

    for name, value in figures.items():
        print(f"{top:20s} {name:18s} {value}")

    # Pass or fail
    reasons = [f"{name} {figures[name]}" for name in figures if name.endswith("_ps") and figures[name] < 0]
    checked = ("drc", "unrouted_nets", "unpowered_VDD", "unpowered_VSS", "floating_VDD", "floating_VSS")
    reasons += [f"{name} {figures[name]}" for name in checked if figures[name] > 0]
    if reasons:
        print(f"{top}: FAIL, " + ", ".join(reasons))
        sys.exit(1)
    print(f"{top}: PASS")


if __name__ == "__main__":
    main()

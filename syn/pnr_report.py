#!/usr/bin/env python3
"""Figures of finished layout runs, one row a run.

Each argument is NAME=FOLDER, the flow's work folder of one run. A report or
figure that is missing or cannot be read fails the run.
"""
import glob
import json
import os
import sys

CORNERS = ("WC", "BC")
SIGNOFF_KEYS = ["cells", "macros", "area_um2", "core_um2", "unrouted_nets"] + [
    f"{side}_{kind}_{corner}" for corner in CORNERS for side in ("setup", "hold") for kind in ("wns", "tns")]


def find_one(pattern):
    matches = glob.glob(pattern)
    if len(matches) != 1:
        raise ValueError(f"expected one file for {pattern}, found {len(matches)}")
    return matches[0]


def read_run(folder):
    signoff_path = find_one(os.path.join(folder, "reports", "*", "*", "base", "6_signoff.rpt"))
    figures = {}
    with open(signoff_path, encoding="utf-8") as signoff_file:
        for line in signoff_file:
            words = line.split()
            if len(words) != 2:
                raise ValueError(f"{signoff_path}: unparsed line {line.rstrip()!r}")
            figures[words[0]] = float(words[1])
    missing = [key for key in SIGNOFF_KEYS if key not in figures]
    if missing:
        raise ValueError(f"{signoff_path}: missing {', '.join(missing)}")
    for key in SIGNOFF_KEYS:
        if key.startswith(("setup", "hold")):
            figures[key] *= 1e12  # seconds to picoseconds
    route_path = find_one(os.path.join(folder, "logs", "*", "*", "base", "5_2_route.json"))
    with open(route_path, encoding="utf-8") as route_file:
        route = json.load(route_file)
    if "detailedroute__route__drc_errors" not in route:
        raise ValueError(f"{route_path}: no DRC count")
    figures["drc"] = int(route["detailedroute__route__drc_errors"])
    figures["utilization"] = 100.0 * figures["area_um2"] / figures["core_um2"]
    return figures


def passed(figures):
    slacks_met = all(figures[f"{side}_wns_{corner}"] >= 0 for corner in CORNERS for side in ("setup", "hold"))
    return slacks_met and figures["unrouted_nets"] == 0 and figures["drc"] == 0


def main():
    rows = []
    failed = []
    for argument in sys.argv[1:]:
        name, folder = argument.split("=", 1)
        try:
            rows.append((name, read_run(folder)))
        except (OSError, ValueError, json.JSONDecodeError) as error:
            failed.append(f"{name}: {error}")
    print("Layout on ASAP7, setup and hold slack in ps at the slow (WC) and fast (BC) corners")
    print()
    columns = ("run", "cells", "macros", "area um2", "util %",
               "WNS WC", "TNS WC", "hold WC", "hold TNS WC",
               "WNS BC", "TNS BC", "hold BC", "hold TNS BC", "unrouted", "DRC", "status")
    print(" ".join(f"{column:>11}" for column in columns))
    for name, figures in rows:
        values = [name, f"{int(figures['cells'])}", f"{int(figures['macros'])}",
                  f"{figures['area_um2']:.1f}", f"{figures['utilization']:.1f}"]
        for corner in CORNERS:
            for key in ("setup_wns", "setup_tns", "hold_wns", "hold_tns"):
                values.append(f"{figures[f'{key}_{corner}']:.1f}")
        values += [f"{int(figures['unrouted_nets'])}", f"{figures['drc']}",
                   "met" if passed(figures) else "FAILED"]
        print(" ".join(f"{value:>11}" for value in values))
        if not passed(figures):
            failed.append(f"{name}: slack, routing or DRC not met")
    for line in failed:
        print(f"FAILED {line}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

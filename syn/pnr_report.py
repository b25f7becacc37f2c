#!/usr/bin/env python3
"""Table of the layout runs of Jerez-ICE (syn/run_pnr), one row a unit, from the flow's reports.

Usage: syn/pnr_report.py WORKDIR...   (each a build/pnr/UNIT-CONFIG folder of syn/run_pnr)

Per run it reads commit.txt (the commit the run was made on), the final stage's metrics
(6_report.json: cells, area, utilization), the detailed router's (5_2_route.json: DRC count),
corners.rpt of syn/pnr_corners.tcl (setup and hold WNS and TNS per corner on the routed design,
power grid connectivity) and the final database. A unit is "routed" when the final database,
the router's metrics and the final report exist and the router left no DRC violation; a run
that stopped earlier is listed with the stage it reached and fails the table. A missing file,
metric or corner line is an error (exit 1), never a blank or a zero. Times in ps.
"""

import json
import os
import sys

STAGES = ["1_synth", "2_floorplan", "3_place", "4_cts", "5_1_grt", "5_2_route", "6_final"]


def fail(msg):
    sys.exit(f"pnr_report: {msg}")


def metric(data, key, path):
    if key not in data:
        fail(f"no metric {key} in {path}")
    return data[key]


def read_run(work):
    work = work.rstrip("/")
    nick = os.path.basename(work)
    base = f"asap7/{nick}/base"
    commit_path = os.path.join(work, "commit.txt")
    if not os.path.isfile(commit_path):
        fail(f"no {commit_path} (not a folder of syn/run_pnr)")
    row = {"unit": nick, "commit": open(commit_path).read().strip()}
    results = os.path.join(work, "results", base)
    reached = [s for s in STAGES if os.path.isfile(os.path.join(results, s + ".odb"))]
    row["stage"] = reached[-1] if reached else "none"
    if row["stage"] != "6_final":
        row["routed"] = f"no (stopped after {row['stage']})"
        return row, False
    logs = os.path.join(work, "logs", base)
    finish_path = os.path.join(logs, "6_report.json")
    route_path = os.path.join(logs, "5_2_route.json")
    for p in (finish_path, route_path):
        if not os.path.isfile(p):
            fail(f"no {p}")
    finish = json.load(open(finish_path))
    route = json.load(open(route_path))
    row["cells"] = int(metric(finish, "finish__design__instance__count__stdcell", finish_path))
    row["macros"] = int(metric(finish, "finish__design__instance__count__macros", finish_path))
    row["area"] = float(metric(finish, "finish__design__instance__area", finish_path))
    row["util"] = 100.0 * float(metric(finish, "finish__design__instance__utilization",
                                       finish_path))
    row["drc"] = int(metric(route, "detailedroute__route__drc_errors", route_path))
    corners_path = os.path.join(work, "corners.rpt")
    if not os.path.isfile(corners_path):
        fail(f"no {corners_path}")
    row["corners"] = {}
    row["grid"] = {}
    for line in open(corners_path):
        f = line.split()
        if f and f[0] == "corner":
            vals = dict(zip(f[2::2], f[3::2]))
            need = ["setup_ws", "setup_tns", "hold_ws", "hold_tns"]
            if any(k not in vals for k in need):
                fail(f"incomplete corner line in {corners_path}: {line.strip()}")
            row["corners"][f[1]] = {k: float(vals[k]) for k in need}
        elif f and f[0] == "power_grid":
            row["grid"][f[1]] = f[2]
        elif f:
            fail(f"unparsed line in {corners_path}: {line.strip()}")
    for c in ("WC", "BC"):
        if c not in row["corners"]:
            fail(f"no corner {c} in {corners_path}")
    for n in ("VDD", "VSS"):
        if n not in row["grid"]:
            fail(f"no power grid check of {n} in {corners_path}")
    row["routed"] = "yes" if row["drc"] == 0 else "no (DRC)"
    met = (row["drc"] == 0 and all(v["setup_ws"] >= 0 and v["hold_ws"] >= 0
                                   for v in row["corners"].values())
           and all(v == "ok" for v in row["grid"].values()))
    return row, met


def main():
    works = sys.argv[1:]
    if not works:
        fail("no run folder given (build/pnr/UNIT-CONFIG)")
    head = ("unit", "commit", "cells", "macros", "area um^2", "util %", "WC setup WNS/TNS",
            "WC hold WNS/TNS", "BC setup WNS/TNS", "BC hold WNS/TNS", "DRC", "grid", "routed")
    rows, all_met = [], True
    for w in sorted(works):
        row, met = read_run(w)
        all_met &= met
        if "corners" in row:
            c = row["corners"]
            cells = [row["unit"], row["commit"], f"{row['cells']:,}", str(row["macros"]),
                     f"{row['area']:,.1f}", f"{row['util']:.1f}"]
            for corner in ("WC", "BC"):
                for chk in ("setup", "hold"):
                    cells.append(f"{c[corner][chk + '_ws']:+.1f}/{c[corner][chk + '_tns']:.1f}")
            cells += [str(row["drc"]), "ok" if all(v == "ok" for v in row["grid"].values())
                      else "FAIL", row["routed"]]
        else:
            cells = [row["unit"], row["commit"]] + ["-"] * 10 + [row["routed"]]
        rows.append(cells)
    widths = [max(len(r[i]) for r in rows + [list(head)]) for i in range(len(head))]
    print("  ".join(h.ljust(w) for h, w in zip(head, widths)))
    for r in rows:
        print("  ".join(v.ljust(w) for v, w in zip(r, widths)))
    if not all_met:
        print("pnr_report: not every unit is routed with 0 DRC, a connected power grid and "
              "non-negative setup and hold slack at both corners")
        sys.exit(1)


if __name__ == "__main__":
    main()

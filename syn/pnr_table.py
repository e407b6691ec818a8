#!/usr/bin/env python3
"""Layout results by unit, read from the flow's reports."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"no report {path}")
    return path.read_text()


def metric(path, key):
    data = json.loads(read(path))
    if key not in data:
        raise Missing(f"no {key} in {path}")
    return data[key]


def figures(work):
    variant = work.name
    reports = work / "reports/asap7/mtoe" / variant
    logs = work / "logs/asap7/mtoe" / variant
    unit, size = variant.rsplit("_", 1)
    row = {"unit": unit, "size": size}

    stat = read(reports / "synth_stat.txt")
    cells = re.findall(r"^\s*(\d+)\s+\S+\s+cells$", stat, re.M)
    if not cells:
        raise Missing(f"no cell count in {reports / 'synth_stat.txt'}")
    row["cells"] = int(cells[-1])
    row["macros"] = sum(int(n) for n in re.findall(r"^\s*(\d+)\s+\S+\s+fake\w+$", stat, re.M))

    # The flow keeps the SDC as read at synthesis. Runs before the boundary
    # budgets gave every unit port 600 ps and a zero minimum.
    sdc = read(work / "results/asap7/mtoe" / variant / "1_2_yosys.sdc")
    row["sdc"] = "budget" if "net_arrival" in sdc else "flat 600 ps"

    row["area"] = float(metric(logs / "6_report.json", "finish__design__instance__area"))
    row["drc"] = int(metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))

    corners = read(reports / "6_corners.rpt")
    names = [f"{check}_{kind} {corner}" for corner in CORNERS
             for check in ("setup", "hold") for kind in ("wns", "tns")]
    names.append("unrouted_nets")
    for name in names:
        found = re.search(rf"^{name} (\S+)$", corners, re.M)
        if not found:
            raise Missing(f"no '{name}' in {reports / '6_corners.rpt'}")
        row[name] = float(found.group(1))
    row["paths"] = [line for line in corners.splitlines() if line.startswith("path ")]

    seconds = re.search(r"^flow_seconds (\d+)$", read(work / "flow_time.txt"), re.M)
    if not seconds:
        raise Missing(f"no flow_seconds in {work / 'flow_time.txt'}")
    row["minutes"] = int(seconds.group(1)) / 60

    slacks = [row[f"{check}_wns {corner}"] for corner in CORNERS for check in ("setup", "hold")]
    row["pass"] = row["drc"] == 0 and row["unrouted_nets"] == 0 and min(slacks) >= 0
    return row


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: pnr_table.py WORK_DIR...")
    header = ["unit", "size", "cells", "macros", "area um2"]
    for corner in CORNERS:
        header += [f"setup WNS {corner}", f"setup TNS {corner}",
                   f"hold WNS {corner}", f"hold TNS {corner}"]
    header += ["DRC", "unrouted", "SDC", "minutes", "result"]
    print(" | ".join(header))

    failed = False
    for arg in sys.argv[1:]:
        work = Path(arg)
        try:
            row = figures(work)
        except Missing as error:
            print(f"{work.name} | FAIL: {error}")
            failed = True
            continue
        cols = [row["unit"], row["size"], str(row["cells"]), str(row["macros"]), f"{row['area']:.0f}"]
        for corner in CORNERS:
            for check in ("setup", "hold"):
                cols += [f"{row[f'{check}_wns {corner}']:.1f}", f"{row[f'{check}_tns {corner}']:.1f}"]
        cols += [str(row["drc"]), f"{row['unrouted_nets']:.0f}", row["sdc"], f"{row['minutes']:.0f}", "PASS" if row["pass"] else "FAIL"]
        print(" | ".join(cols))
        for line in row["paths"]:
            print("    " + line)
        failed |= not row["pass"]

    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

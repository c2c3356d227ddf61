#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout figures of OpenROAD flow runs
# =============================================================================
import argparse
import pathlib
import re
import sys

FIELDS = ["cells", "area_um2", "setup_WC", "hold_WC", "setup_BC", "hold_BC", "hold_out_WC", "hold_out_BC",
          "unrouted_nets"]


class ReportError(Exception):
    pass


def read_check(path):
    if not path.is_file():
        raise ReportError("missing report %s" % path)
    values = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 2:
            raise ReportError("unparsed line in %s: %r" % (path, line))
        values[words[0]] = words[1]
    for name in FIELDS + ["time_unit"]:
        if name not in values:
            raise ReportError("%s has no %s" % (path, name))
    # slack is printed in the unit of the libraries, picoseconds on ASAP7
    if abs(float(values["time_unit"]) / 1e-12 - 1.0) > 1e-6:
        raise ReportError("%s: time unit %s, expected ps" % (path, values["time_unit"]))
    return values


def count_drc(path):
    if not path.is_file():
        raise ReportError("missing report %s" % path)
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


def run_figures(build, top):
    reports = build / "reports" / "asap7" / top / "base"
    values = read_check(reports / "7_mzd_check.rpt")
    figures = {
        "cells": int(values["cells"]),
        "area": float(values["area_um2"]),
        "unrouted": int(values["unrouted_nets"]),
        "drc": count_drc(reports / "5_route_drc.rpt"),
    }
    for corner in ("WC", "BC"):
        figures["setup_" + corner] = float(values["setup_" + corner])
        figures["hold_" + corner] = float(values["hold_" + corner])
        figures["hold_out_" + corner] = float(values["hold_out_" + corner])
    figures["closed"] = (figures["unrouted"] == 0 and figures["drc"] == 0 and
                         min(figures[name] for name in figures if re.match("(setup|hold)_", name)) >= 0.0)
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", nargs="+", help="BUILD_DIR TOP pairs")
    args = parser.parse_args()
    if len(args.runs) % 2:
        parser.error("runs come as BUILD_DIR TOP pairs")

    print("| Run | Cells | Area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) "
          "| Output hold WC (ps) | Output hold BC (ps) | Unrouted nets | DRC | Closed |")
    print("|---|---|---|---|---|---|---|---|---|---|---|---|")
    status = 0
    for index in range(0, len(args.runs), 2):
        build = pathlib.Path(args.runs[index])
        top = args.runs[index + 1]
        try:
            f = run_figures(build, top)
        except ReportError as error:
            print("| %s | report error: %s |" % (build.name, error))
            status = 1
            continue
        print("| %s | %d | %.1f | %.1f | %.1f | %.1f | %.1f | %.1f | %.1f | %d | %d | %s |" % (
            build.name, f["cells"], f["area"], f["setup_WC"], f["hold_WC"], f["setup_BC"],
            f["hold_BC"], f["hold_out_WC"], f["hold_out_BC"], f["unrouted"], f["drc"],
            "yes" if f["closed"] else "no"))
        if not f["closed"]:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())

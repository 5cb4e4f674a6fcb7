#!/usr/bin/env python3
"""Table of the layout results of make pnr, one row a unit."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def read_unit(pnr_dir, unit):
    base = Path(pnr_dir) / unit
    logs = base / "logs" / "asap7" / f"lnc_{unit}" / "base"
    report = json.loads((logs / "6_report.json").read_text())
    route = json.loads((logs / "5_2_route.json").read_text())
    row = {
        "cells": int(report["finish__design__instance__count__stdcell"]),
        "area": float(report["finish__design__instance__area"]),
        "macros": int(report["finish__design__instance__count__macros"]),
        "drc": int(route["detailedroute__route__drc_errors"]),
    }
    for line in (logs / "signoff.log").read_text().splitlines():
        match = re.fullmatch(r"signoff (\w+) (setup|hold) (-?[\d.]+)", line.strip())
        if match:
            row[(match[1], match[2])] = float(match[3])
        match = re.fullmatch(r"signoff unrouted (\d+)", line.strip())
        if match:
            row["unrouted"] = int(match[1])
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in row:
                raise ValueError(f"no {corner} {check} slack in signoff.log")
    if "unrouted" not in row:
        raise ValueError("no unrouted count in signoff.log")
    start = int((base / "start").read_text())
    end = int((base / "end").read_text())
    row["minutes"] = (end - start) / 60
    return row


def main():
    pnr_dir, units = sys.argv[1], sys.argv[2:]
    header = ["unit", "cells", "area (um2)", "macros"]
    header += [f"{corner} {check} (ps)" for corner in CORNERS for check in ("setup", "hold")]
    header += ["DRC", "unrouted", "minutes"]
    rows = []
    failed = False
    for unit in units:
        try:
            row = read_unit(pnr_dir, unit)
        except (OSError, ValueError, KeyError) as error:
            if isinstance(error, OSError):
                reason = f"{Path(error.filename).name} missing"
            elif isinstance(error, KeyError):
                reason = "final report incomplete"
            else:
                reason = str(error)
            rows.append([unit, f"not finished ({reason})"] + [""] * (len(header) - 2))
            failed = True
            continue
        slacks = [row[(corner, check)] for corner in CORNERS for check in ("setup", "hold")]
        if min(slacks) < 0 or row["drc"] or row["unrouted"]:
            failed = True
        rows.append([unit, f"{row['cells']:,}", f"{row['area']:,.1f}", str(row["macros"])]
                    + [f"{slack:.1f}" for slack in slacks]
                    + [str(row["drc"]), str(row["unrouted"]), f"{row['minutes']:.0f}"])
    widths = [max(len(header[i]), *(len(r[i]) for r in rows)) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(text.ljust(width) for text, width in zip(header, widths)).rstrip())
    print(rule)
    for row in rows:
        print("  ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip())
    print(rule)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Print the layout table of the README from the records of make pnr."""

import re
import sys
from pathlib import Path

BUILDS = ["xgpon_w32", "xgspon_w32", "xgpon_w64", "xgspon_w64"]
NAMES = {
    "xgpon_w32": "XG-PON W = 32",
    "xgspon_w32": "XGS-PON W = 32",
    "xgpon_w64": "XG-PON W = 64",
    "xgspon_w64": "XGS-PON W = 64",
}
# the subsystem hbl_onu in the same builds
TOPS = {"": "hbl_onu_phy", "onu_": "hbl_onu"}
COLUMNS = [
    "Build", "Verdict", "Cells", "Registers", "Macros", "Core (µm²)", "Utilization",
    "WC setup / TNS", "WC hold / TNS", "BC setup / TNS", "BC hold / TNS",
    "Untimed resets", "Router violations", "Make target",
]


def fields(text, label):
    match = re.search(rf"^\s+({label} .*)$", text, re.MULTILINE)
    if not match:
        return {}
    words = match.group(1).split()
    if label.endswith("_ps"):
        words = words[1:]
    return dict(zip(words[0::2], words[1::2]))


def number(value, digits=0):
    try:
        return f"{float(value):,.{digits}f}"
    except (TypeError, ValueError):
        return "missing"


def row(build, record):
    text = record.read_text()
    verdict = text.split()[0]
    sizes = fields(text, "cells")
    areas = fields(text, "area_um2")
    routes = fields(text, "nets")
    slacks = fields(text, "slack_ps")
    totals = fields(text, "tns_ps")
    resets = fields(text, "reset_registers")
    timing = [
        f"{number(slacks.get(name), 1)} / {number(totals.get(name), 1)}"
        for name in ["WC_setup", "WC_hold", "BC_setup", "BC_hold"]
    ]
    return [
        NAMES[build.removeprefix("onu_")], verdict, number(sizes.get("cells")), number(sizes.get("registers")),
        sizes.get("macros", "missing"), number(areas.get("core_um2")),
        f"{number(areas.get('utilization_pct'), 1)} %", *timing,
        number(resets.get("untimed")), routes.get("drc", "missing"), f"`make pnr PNR_BUILDS={build}`",
    ]


def main():
    folder = Path(sys.argv[1] if len(sys.argv) > 1 else "build/pnr")
    for prefix, top in TOPS.items():
        rows = []
        for build in BUILDS:
            record = folder / f"{prefix}{build}.result"
            if record.exists():
                rows.append(row(prefix + build, record))
            else:
                rows.append([NAMES[build], "not run"] + [""] * (len(COLUMNS) - 2))
        if prefix:
            print()
        print(f"{top}:")
        print()
        print("| " + " | ".join(COLUMNS) + " |")
        print("|" + "---|" * len(COLUMNS))
        for cells in rows:
            print("| " + " | ".join(cells) + " |")


if __name__ == "__main__":
    main()

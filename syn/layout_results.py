#!/usr/bin/env python3
# ============================================================================
# layout_results.py : check a layout's reports and print its results row
# ============================================================================

import argparse
import re
import sys


class ReportError(Exception):
    pass


NUMBER = r"[-+]?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"

# every line of each report, by key
SYNTH_KEYS = {
    "top":          r"\S+",
    "period":       NUMBER,
    "wns":          NUMBER,
    "tns":          NUMBER,
    "estimate_wns": NUMBER,
    "cells":        r"\d+",
    "macros":       r"\d+",
    "area":         NUMBER,
}

LAYOUT_KEYS = {
    "corners":        r"\S+(?: \S+)*",
    "cells":          r"\d+",
    "macros":         r"\d+",
    "hold_buffers":   r"\d+",
    "die_um":         NUMBER + r" x " + NUMBER,
    "unrouted_nets":  r"\d+",
    "wiring_faults":  r"\d+",
    "drc_violations": r"\d+",
}

CORNER_KEYS = {
    "setup_wns": NUMBER,
    "setup_tns": NUMBER,
    "hold_wns":  NUMBER,
}

TIME_KEYS = {
    "flow_seconds": r"\d+",
}


def read_report(path, keys):
    """Read key and value lines; fail on a missing, repeated or unknown line."""
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"{path}: cannot be read ({error.strerror})")

    values = {}
    for number, line in enumerate(lines, 1):
        if not line.strip():
            continue
        match = re.fullmatch(r"(\S+)\s+(.*\S)\s*", line)
        if not match or match.group(1) not in keys:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
        key, value = match.groups()
        if not re.fullmatch(keys[key], value):
            raise ReportError(f"{path}:{number}: unparsed value of {key}: {value!r}")
        if key in values:
            raise ReportError(f"{path}:{number}: {key} is given twice")
        values[key] = value

    missing = [key for key in keys if key not in values]
    if missing:
        raise ReportError(f"{path}: missing section {', '.join(missing)}")
    return values


def read_layout(path):
    """Read the layout summary, whose first line names the corners it holds."""
    keys = dict(LAYOUT_KEYS)
    try:
        with open(path) as handle:
            first = handle.readline()
    except OSError as error:
        raise ReportError(f"{path}: cannot be read ({error.strerror})")
    match = re.fullmatch(r"corners\s+(\S+(?: \S+)*)\s*", first)
    if not match:
        raise ReportError(f"{path}:1: missing section corners")
    for corner in match.group(1).split():
        for key, pattern in CORNER_KEYS.items():
            keys[f"{key}_{corner}"] = pattern
    return read_report(path, keys)


def layout_misses(layout, corners):
    misses = []
    for key in ("unrouted_nets", "wiring_faults", "drc_violations"):
        if int(layout[key]) != 0:
            misses.append(f"{key} {layout[key]}")
    for corner in corners:
        for kind in ("setup", "hold"):
            slack = float(layout[f"{kind}_wns_{corner}"])
            if slack < 0:
                misses.append(f"{kind} {corner} {slack:.1f} ps")
    return misses


def results_row(top, synth, layout, flow, corners):
    width, height = layout["die_um"].split(" x ")
    slack = lambda kind: ", ".join(
        f"{float(layout[f'{kind}_wns_{c}']):+.1f} ps ({c})" for c in corners)
    return (f"| {top} | {int(synth['cells']):,} | {int(layout['cells']):,} "
            f"| {int(layout['hold_buffers']):,} | {slack('setup')} | {slack('hold')} "
            f"| {layout['unrouted_nets']} | {layout['drc_violations']} "
            f"| {width} x {height} um | {flow['flow_seconds']} s |")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--synth", required=True, help="summary of synthesis")
    parser.add_argument("--layout", required=True, help="summary of the final layout")
    parser.add_argument("--time", required=True, help="run time of the flow")
    args = parser.parse_args()

    try:
        synth = read_report(args.synth, SYNTH_KEYS)
        layout = read_layout(args.layout)
        flow = read_report(args.time, TIME_KEYS)
        if synth["top"] != args.top:
            raise ReportError(f"{args.synth}: summary of {synth['top']}, not {args.top}")
    except ReportError as error:
        print(f"layout_results.py: {error}")
        return 2

    corners = layout["corners"].split()
    print(results_row(args.top, synth, layout, flow, corners))
    misses = layout_misses(layout, corners)
    if misses:
        print(f"layout_results.py: {args.top} misses: {'; '.join(misses)}")
        return 1
    print(f"layout_results.py: {args.top} met: every net routed, no DRC violation, "
          f"setup and hold slack 0 or more at {' and '.join(corners)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# layout_results_test.py : cases of the layout results check
# ============================================================================

import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
CHECK = ROOT / "syn" / "layout_results.py"
CASES = ROOT / "dv" / "tests" / "cases" / "layout_results"

# layout summary, synthesis summary and the exit status the check must give
EXPECTED = [
    ("layout_met.rpt",             "synth_summary.rpt",         0),
    ("layout_hold_miss.rpt",       "synth_summary.rpt",         1),
    ("layout_missing_section.rpt", "synth_summary.rpt",         2),
    ("layout_no_corners.rpt",      "synth_summary.rpt",         2),
    ("layout_extra_line.rpt",      "synth_summary.rpt",         2),
    ("layout_bad_value.rpt",       "synth_summary.rpt",         2),
    ("layout_twice.rpt",           "synth_summary.rpt",         2),
    ("layout_absent.rpt",          "synth_summary.rpt",         2),
    ("layout_met.rpt",             "synth_extra_line.rpt",      2),
    ("layout_met.rpt",             "synth_missing_section.rpt", 2),
]


def main():
    passed = failed = 0
    for layout, synth, status in EXPECTED:
        run = subprocess.run(
            [sys.executable, str(CHECK), "--top", "tsp_mshr",
             "--synth", str(CASES / synth), "--layout", str(CASES / layout),
             "--time", str(CASES / "flow_time.rpt")],
            capture_output=True, text=True)
        if run.returncode == status:
            passed += 1
        else:
            failed += 1
            print(f"FAIL {layout} with {synth}: exit {run.returncode}, expected {status}")
            print(run.stdout, end="")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

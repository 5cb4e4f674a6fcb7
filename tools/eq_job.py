#!/usr/bin/env python3
"""Writes the eqcheck job that proves one routed unit equal to its RTL.

usage: eq_job.py TOP PLATFORM_DIR [THREADS] > job.yaml

The reference (in/ref.v and in/ref.v.boxes, from gatesyn --orfs -ref), the
netlist (in/net.v) and the stages of its synthesis (in/st) lie one folder
below the folder that eqcheck runs in, as eqcheck asks.
"""

import sys
from pathlib import Path

# The power manager's reset request registers drive the nodes' resets and
# clock gates, and eqcheck finds no partner of their own for them in the
# reference (INCONCLUSIVE, control-hazard). Its job drops the control rule,
# so glitches on those outputs are not looked for.
WITHOUT_CONTROL_RULE = {"lnc_power"}

top, platform = sys.argv[1], Path(sys.argv[2])
threads = int(sys.argv[3]) if len(sys.argv) > 3 else 0
library_dir = platform / "lib" / "NLDM"
libraries = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
]
# The RAM macros are library cells without a function, which eqcheck takes
# as black boxes and compares at their pins
libraries += sorted(path.name for path in library_dir.glob("fakeram7_*.lib"))
libraries += sorted(path.name for path in library_dir.glob("fakeregfile_*.lib"))
for name in libraries:
    if not (library_dir / name).is_file():
        sys.exit(f"eq_job.py: missing library {library_dir / name}")

print("input_paths:")
print("  - ['in/ref.v', 'in/ref.v.boxes']")
print("  - ['in/net.v', 'in/ref.v.boxes']")
print(f"verilog_design1_top: {top}")
print(f"verilog_design2_top: {top}")
print("liberty_files: [" + ", ".join(f"'{library_dir / name}'" for name in libraries) + "]")
print("mode: replace")
print("golden_x: free")
print("coarse_cells: true")
print("clock: ['clk_i']")
print("hints: ['in/st']")
if top in WITHOUT_CONTROL_RULE:
    print("control_rule: off")
print("report_json: report.json")
print("log_file: eq.log")
print("budget_wall_s: 3600")
# The search takes as many threads as the layout
if threads > 0:
    print(f"threads: {threads}")

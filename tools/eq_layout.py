#!/usr/bin/env python3
# ============================================================================
# eq_layout.py
# eqcheck proof of a routed netlist against its RTL
# ============================================================================

import argparse
import os
import shutil
import sys

from eq_common import prove, read_findings, run

# Findings of the reference that would let the proof miss a difference. An x
# of the reference is allowed, because golden_x: free makes the netlist agree
# with every value that the x can take.
BAD_FINDINGS = ("z", "undriven", "latch", "full_case", "parallel_case", "stop")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stages", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lib", action="append", required=True)
    # make passes its EQ_WALL, EQ_RSS_GB and EQ_THREADS through the environment
    parser.add_argument("--wall", default=os.environ.get("EQ_WALL", "3600"))
    parser.add_argument("--rss", default=os.environ.get("EQ_RSS_GB", "8"))
    parser.add_argument("--threads", default=os.environ.get("EQ_THREADS", "2"))
    args = parser.parse_args()

    # ========================================================================
    # Inputs
    # ========================================================================

    # eqcheck takes no input from its own folder and follows no link, so the
    # designs are copied one folder below it.
    work = os.path.realpath(args.out)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(os.path.join(work, "ref"))
    os.makedirs(os.path.join(work, "net"))
    shutil.copy(args.netlist, os.path.join(work, "net", "net.v"))
    shutil.copytree(args.stages, os.path.join(work, "net", "stages"))
    libraries = [os.path.realpath(path) for path in args.lib]
    lib_options = [word for path in libraries for word in ("--lib", path)]

    # ========================================================================
    # Reference
    # ========================================================================

    status = run(["gatesyn", "ref", "--top", args.top, *lib_options,
                  "-o", os.path.join(work, "ref", "ref.v"),
                  "--findings", os.path.join(work, "ref", "ref.findings"), "-f", args.list],
                 os.getcwd(), os.path.join(work, "ref.log"))
    if status != 0:
        print(f"eq_layout: reference failed, see {work}/ref.log")
        return 1
    findings = read_findings(os.path.join(work, "ref", "ref.findings"))
    if "x" in findings:
        print(f"eq_layout: the reference holds x, each taken as free, see {work}/ref/ref.findings")
    bad = sorted(set(kind for kind in findings if kind in BAD_FINDINGS))
    if bad:
        print(f"eq_layout: reference findings {bad}, see {work}/ref/ref.findings")
        return 1

    # ========================================================================
    # Proof
    # ========================================================================

    quoted = ", ".join(f"'{path}'" for path in libraries)
    with open(os.path.join(work, "job.yaml"), "w") as handle:
        handle.write("input_paths:\n")
        handle.write("  - ['ref/ref.v', 'ref/ref.v.boxes']\n")
        handle.write("  - ['net/net.v', 'ref/ref.v.boxes']\n")
        handle.write(f"verilog_design1_top: '{args.top}'\n")
        handle.write(f"verilog_design2_top: '{args.top}'\n")
        handle.write(f"liberty_files: [{quoted}]\n")
        handle.write("mode: replace\n")
        handle.write("golden_x: free\n")
        handle.write("coarse_cells: true\n")
        handle.write("clock: ['i_clk']\n")
        # Registers that layout merged or rebuilt only match from a reset state
        handle.write("reset: {'i_rst_n': 0}\n")
        handle.write("reset_cycles: 2\n")
        handle.write("hints: ['net/stages']\n")
        handle.write(f"budget_wall_s: {args.wall}\n")
        handle.write(f"budget_rss_gb: {args.rss}\n")
        handle.write(f"threads: {args.threads}\n")
        handle.write("report_json: report.json\n")

    status = prove(work)
    if status == 0:
        print(f"EQUIVALENT {args.top}")
    else:
        print(f"eq_layout: eqcheck exit {status}, see {work}/eq.log")
    return status


if __name__ == "__main__":
    sys.exit(main())

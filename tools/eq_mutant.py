#!/usr/bin/env python3
# ============================================================================
# eq_mutant.py
# eqcheck proof that a mutant equals its RTL
# ============================================================================

import argparse
import os
import shutil
import sys

from eq_common import prove, read_findings, run

# ============================================================================
# Settings
# ============================================================================

LIBRARIES = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
]
DONT_USE = ["*x1p*_ASAP7*", "*xp*_ASAP7*", "SDF*"]

# Findings of the reference that would let an x hide a difference
BAD_FINDINGS = ("x", "z", "undriven", "latch", "full_case", "parallel_case", "stop")


def read_row(table, row_id):
    with open(table) as handle:
        lines = [line.rstrip("\n") for line in handle if not line.startswith("#")]
    header = lines[0].split("\t")
    for line in lines[1:]:
        fields = line.split("\t")
        if fields[0] == row_id:
            return dict(zip(header, fields + [""] * (len(header) - len(fields))))
    raise SystemExit(f"eq_mutant: no row {row_id} in {table}")


def read_list(file_list):
    sources = []
    with open(file_list) as handle:
        for line in handle:
            word = line.split("//")[0].split("#")[0].strip()
            if word.endswith(".sv") or word.endswith(".v"):
                sources.append(word)
    return sources


def plant(path, old, new):
    with open(path) as handle:
        lines = handle.read().split("\n")
    matches = [index for index, text in enumerate(lines) if text.split("//")[0].strip() == old]
    if len(matches) != 1:
        raise SystemExit(f"eq_mutant: {len(matches)} lines of {path} read '{old}'")
    text = lines[matches[0]]
    lines[matches[0]] = text[: len(text) - len(text.lstrip())] + new
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return matches[0] + 1


# ============================================================================
# Proof
# ============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--id", required=True)
    parser.add_argument("--table", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--threads", default="2")
    parser.add_argument("--wall", default="1800")
    args = parser.parse_args()

    row = read_row(args.table, args.id)
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    unit_list = os.path.join("rtl", row["unit"] + ".f")
    sources = read_list(unit_list if os.path.exists(unit_list) else os.path.join("rtl", "zf_top.f"))
    lib_dir = os.path.join(os.environ["FLOW_HOME"], "platforms", "asap7", "lib", "NLDM")
    libraries = [os.path.join(lib_dir, name) for name in LIBRARIES]

    # eqcheck takes no input from its own folder, so the designs sit one
    # folder below it
    work = os.path.realpath(args.out)
    shutil.rmtree(work, ignore_errors=True)
    for folder in ("golden", "mutant", "ref", "net"):
        os.makedirs(os.path.join(work, folder))
    names = []
    for source in sources:
        names.append(os.path.basename(source))
        for folder in ("golden", "mutant"):
            shutil.copy(source, os.path.join(work, folder))
    line = plant(os.path.join(work, "mutant", os.path.basename(row["file"])), row["old"], row["new"])
    print(f"{args.id}: {row['file']} line {line} in module {module}")

    lib_options = [word for path in libraries for word in ("--lib", path)]
    status = run(["gatesyn", "ref", "--top", module, *lib_options, "-o", "../ref/ref.v",
                  "--findings", "../ref/ref.findings", *names],
                 os.path.join(work, "golden"), os.path.join(work, "ref.log"))
    if status != 0:
        raise SystemExit(f"eq_mutant: reference failed, see {work}/ref.log")
    findings = read_findings(os.path.join(work, "ref", "ref.findings"))
    bad = sorted(set(kind for kind in findings if kind in BAD_FINDINGS))
    if bad:
        raise SystemExit(f"eq_mutant: reference findings {bad}, see {work}/ref/ref.findings")

    dont_use = [word for pattern in DONT_USE for word in ("--dont-use", pattern)]
    status = run(["gatesyn", "--top", module, *lib_options, "--threads", args.threads, *dont_use,
                  "--sdc", os.path.realpath(args.sdc), "--same-polarity", "--stages", "../net/stages",
                  "-o", "../net/net.v", *names],
                 os.path.join(work, "mutant"), os.path.join(work, "synth.log"))
    if status != 0:
        raise SystemExit(f"eq_mutant: synthesis of the mutant failed, see {work}/synth.log")

    quoted = ", ".join(f"'{path}'" for path in libraries)
    with open(os.path.join(work, "job.yaml"), "w") as handle:
        handle.write("input_paths:\n")
        handle.write("  - ['ref/ref.v', 'ref/ref.v.boxes']\n")
        handle.write("  - ['net/net.v', 'ref/ref.v.boxes']\n")
        handle.write(f"verilog_design1_top: '{module}'\n")
        handle.write(f"verilog_design2_top: '{module}'\n")
        handle.write(f"liberty_files: [{quoted}]\n")
        handle.write("mode: replace\n")
        handle.write("golden_x: free\n")
        handle.write("coarse_cells: true\n")
        handle.write("clock: ['i_clk']\n")
        handle.write("hints: ['net/stages']\n")
        handle.write(f"budget_wall_s: {args.wall}\n")
        handle.write("report_json: report.json\n")

    status = prove(work)
    if status == 0:
        print(f"EQUIVALENT {args.id}")
    return status


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
from pathlib import Path

# filler, tap and decap cells have no function, and the routed netlist keeps the taps
PHYSICAL_CELLS = ["TAPCELL_ASAP7_75t_R", "FILLERxp5_ASAP7_75t_R", "FILLER_ASAP7_75t_R", "DECAPx1_ASAP7_75t_R",
                  "DECAPx2_ASAP7_75t_R", "DECAPx4_ASAP7_75t_R", "DECAPx6_ASAP7_75t_R", "DECAPx10_ASAP7_75t_R"]


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser(description="eqcheck job for a routed netlist against its reference")
    parser.add_argument("top")
    parser.add_argument("folder", type=Path)
    parser.add_argument("libs", nargs="+")
    parser.add_argument("--budget", type=int, default=3600)
    args = parser.parse_args()

    findings = (args.folder / "in" / "findings.txt").read_text().splitlines()
    kinds = {line.split()[0] for line in findings if line.strip()}
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/routed.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(str(Path(lib).resolve()) for lib in args.libs)}",
        "mode: replace",
        "coarse_cells: true",
        "clock: ['clk']",
        f"ignored_cells: {quoted(PHYSICAL_CELLS)}",
        "hints: ['in/stages']",
        f"budget_wall_s: {args.budget}",
        "report_json: 'report.json'",
    ]
    # a read past the end of an array is x in the reference and any value in the netlist, so such an x is a
    # don't-care; the findings list each one
    lines.append("golden_x: dont_care" if kinds & {"x", "undriven", "full_case", "parallel_case"}
                 else "golden_x: free")
    (args.folder / "job.yaml").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()

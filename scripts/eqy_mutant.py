#!/usr/bin/env python3
import argparse
import shutil
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import mutants  # noqa: E402

ROOT = mutants.ROOT

# ports of the register block that only rename a context's settings or an input; matched bit by bit they
# would add thousands of trivial partitions
REGS_ALIASES = ["acq_cfg", "weight_acq", "weight_svd", "ring_cmdptr", "image_cmdptr", "window_base", "window_limit",
                "bus_reads", "bus_writes", "ring_frames", "svd_frames", "svd_hop", "svd_cut_lo", "svd_cut_hi",
                "jacobi_threshold", "jacobi_tolerance", "jacobi_sweeps", "unit_busy", "count_inc", "cause_set",
                "group_wait_max", "dma_ring_cmdptr", "dma_image_cmdptr"]

# top: the block in which the row is proved; blackbox: unchanged submodules kept whole, so that their storage
# is not split into thousands of partitions; depth: induction depth of each partition; harness: a testbench file
# that wraps the block as its only consumer sees it; unmatched: nets that are compared only through the outputs
# they feed, because they differ in cycles where nothing reads them or because the range that makes the row
# equivalent is set upstream of them; engine: the solver, where boolector proves multiplier ranges that
# bitwuzla did not finish; fallback: an engine for the partitions left open, where PDR finds the invariant
# that k-induction cannot state
PROOFS = {
    "9": dict(top="ysr_compound_pack", filelist="rtl/compound.f", blackbox=["ysr_compound_fifo*"], depth=2),
    "25": dict(top="ysr_tile_fetch_writes", filelist="rtl/svd.f", harness="dv/gram/ysr_tile_fetch_writes.sv",
               unmatched=["*wr_valid", "*wr_half", "*wr_row", "*wr_data", "*complete_q"], depth=2),
    # about 9 minutes: the decoder gives no angle word 3, so the tables never hold it
    "15": dict(top="ysr_regs_reads", filelist="rtl/regs.f", harness="dv/regs/ysr_regs_reads.sv",
               blackbox=["ysr_regs_ctx*", "ysr_ram_1r1w*"],
               unmatched=["*rd_decode", "*table_rd_valid", "*host_rd_valid", "*host_rd_is_window", "*host_rd_word",
                          "*host_issue", "*host_issued_q", "*host_is_window_q", "*host_word_q", "*rd_done", "*rd_data"]
               + [f"u_regs.{name}" for name in REGS_ALIASES], depth=2, fallback="abc pdr"),
    # the floor is the larger of two codes, so the comparison decides nothing when they are equal
    "43": dict(top="ysr_pd_cutoff", filelist="rtl/svd.f", blackbox=["ysr_ram*"], depth=2),
}


def sources(filelist, rtl_root):
    files = []
    for line in (ROOT / filelist).read_text().splitlines():
        line = line.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        if line.startswith("-f ") or line.startswith("-F "):
            files += sources(line[3:].strip(), rtl_root)
        elif not line.startswith(("+", "-")):
            files.append(str(rtl_root / line))
    return files


def design(proof, files):
    top = proof["top"]
    boxes = proof.get("blackbox", [])
    keep = "--keep-hierarchy " if boxes else ""
    return ([f"read_slang -U SYNTHESIS --ignore-assertions {keep}--top {top} {' '.join(files)}", f"prep -top {top}"]
            + [f"blackbox {pattern}" for pattern in boxes] + ([f"hierarchy -top {top}"] if boxes else [])
            + ["flatten", "memory", "opt_clean"])


def main():
    parser = argparse.ArgumentParser(description="prove one row of dv/mutants.tsv equivalent to the RTL with eqy")
    parser.add_argument("id", choices=sorted(PROOFS))
    parser.add_argument("--keep", action="store_true", help="keep the work folder and print its name")
    parser.add_argument("--new", help="apply this line instead of the row's own, to check that the same setup "
                        "reports a real fault as not equivalent")
    args = parser.parse_args()
    proof = PROOFS[args.id]
    row = next(row for row in mutants.read_table() if row["id"] == args.id)
    if args.new:
        row = dict(row, new=args.new)
    work = ROOT / "build" / "eqy_mutant" / (args.id + ("_control" if args.new else ""))
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    start = time.monotonic()
    try:
        shutil.copytree(ROOT / "rtl", work / "gold" / "rtl")
        shutil.copytree(ROOT / "rtl", work / "gate" / "rtl")
        if not mutants.apply(row, work / "gate"):
            print(f"mutant {args.id}: line gone")
            return 2
        harness = [str(ROOT / proof["harness"])] if "harness" in proof else []
        lines = ["[gold]"] + design(proof, sources(proof["filelist"], work / "gold") + harness)
        lines += ["", "[gate]"] + design(proof, sources(proof["filelist"], work / "gate") + harness)
        if proof.get("unmatched"):
            lines += ["", "[match *]"]
            lines += [f"{side}-nomatch {pattern}" for pattern in proof["unmatched"] for side in ("gold", "gate")]
        lines += ["", "[strategy sby]", "use sby", f"depth {proof['depth']}",
                  f"engine {proof.get('engine', 'smtbmc bitwuzla')}"]
        if "fallback" in proof:
            lines += ["", "[strategy fallback]", "use sby", f"engine {proof['fallback']}"]
        lines += [""]
        config = work / "proof.eqy"
        config.write_text("\n".join(lines))
        result = subprocess.run(["eqy", "-j", "2", "-f", "proof.eqy", "-d", "run"], cwd=work, capture_output=True,
                                text=True)
        log = result.stdout + result.stderr
        (work / "eqy.log").write_text(log)
        passed = result.returncode == 0 and "Successfully proved designs equivalent" in log
        print("\n".join(line for line in log.splitlines() if "Could not prove" in line or "ERROR" in line))
        print(f"mutant {args.id}: {'proved equivalent' if passed else 'not proved'} "
              f"in {time.monotonic() - start:.0f} s")
        return 0 if passed else 1
    finally:
        if args.keep:
            print(f"work folder {work}")
        else:
            shutil.rmtree(work, ignore_errors=True)


if __name__ == "__main__":
    sys.exit(main())

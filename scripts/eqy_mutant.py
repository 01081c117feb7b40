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

# top: the block in which the row is proved; blackbox: unchanged submodules kept whole, so that their storage
# is not split into thousands of partitions; depth: induction depth of each partition; harness: a testbench file
# that wraps the block as its only consumer sees it; unmatched: nets that are compared only through the outputs
# they feed, because they differ in cycles where nothing reads them or because the range that makes the row
# equivalent is set upstream of them; engine: the solver, where boolector proves multiplier ranges that
# bitwuzla did not finish
PROOFS = {
    # about 80 s: the sine table and the operand widths keep the weighted phasor above -32768
    "8": dict(top="ysr_bf_lane", filelist="rtl/bf_datapath.f",
              unmatched=["*cos_rom*", "*cos_s3", "*cos_high_s4", "*cos_low_s4", "*cos_negate_s4", "*weighted_cos",
                         "*wc_s5", "*high_ic_s6"], depth=6, engine="smtbmc boolector"),
    "9": dict(top="ysr_compound_pack", filelist="rtl/compound.f", blackbox=["ysr_compound_fifo*"], depth=2),
    "25": dict(top="ysr_tile_fetch_writes", filelist="rtl/svd.f", harness="dv/gram/ysr_tile_fetch_writes.sv",
               unmatched=["*wr_valid", "*wr_half", "*wr_row", "*wr_data", "*complete_q"], depth=2),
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
                  f"engine {proof.get('engine', 'smtbmc bitwuzla')}", ""]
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

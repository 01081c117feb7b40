#!/usr/bin/env python3
"""Result exponents of ysr_fp_rsqrt over every significand and exponent parity."""
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SOURCES = ["rtl/ysr_pkg.sv", "rtl/ysr_fp_seed_pkg.sv", "rtl/ysr_jacobi_pkg.sv", "rtl/ysr_fp_add.sv",
           "rtl/ysr_fp_mul.sv", "rtl/ysr_fp_rsqrt.sv"]


def main():
    with tempfile.TemporaryDirectory(prefix="rsqrt_range_") as work:
        build = ["verilator", "--cc", "--exe", "--build", "-O2", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                 "--top-module", "ysr_fp_rsqrt", "--Mdir", work, "-o", "rsqrt_range"]
        build += [str(ROOT / name) for name in SOURCES] + [str(Path(__file__).with_name("rsqrt_range.cpp"))]
        result = subprocess.run(build, capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stdout[-3000:] + result.stderr[-3000:])
            print("rsqrt_range: build failed")
            return 1
        return subprocess.run([str(Path(work) / "rsqrt_range")]).returncode


if __name__ == "__main__":
    sys.exit(main())

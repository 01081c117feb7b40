#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FORMAL = ROOT / "formal"

DONE_LINE = re.compile(r"DONE \((\w+), rc=(\d+)\)")

# proofs that find a real fault; each is listed in doc/known_issues.rst and must keep failing by a
# counterexample, never by an error
KNOWN_FAILURES = set()


def proofs():
    return sorted(path.stem for path in FORMAL.glob("*.sby"))


def kind_of(text):
    # a bounded proof states its depth in its mode line
    mode = re.search(r"^mode\s+(\w+)", text, re.M)
    depth = re.search(r"^depth\s+(\d+)", text, re.M)
    if mode is None:
        return None
    if mode.group(1) == "prove":
        return "full"
    if mode.group(1) == "bmc" and depth:
        return f"bounded, depth {depth.group(1)}"
    # a cover run passes only when every cover statement is reached within its depth
    if mode.group(1) == "cover" and depth:
        return f"cover, depth {depth.group(1)}"
    return None


def run_one(name, build, timeout):
    work = build / name
    sby_file = FORMAL / f"{name}.sby"
    kind = kind_of(sby_file.read_text())
    start = time.monotonic()
    # abc stalls when TMPDIR is a long path, so the proofs keep their temporary files in /tmp
    process = subprocess.Popen(["sby", "-f", "-d", str(work), str(sby_file.relative_to(ROOT))],
                               cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               env=dict(os.environ, TMPDIR="/tmp"), start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        # the solvers run as children of sby, so the whole group is stopped
        os.killpg(process.pid, signal.SIGTERM)
        process.communicate()
        return name, kind, "TIMEOUT", time.monotonic() - start
    seconds = time.monotonic() - start
    (build / f"{name}.out").write_text(output)
    if kind is None:
        return name, kind, "NO MODE", seconds
    done = DONE_LINE.findall(output)
    if len(done) != 1:
        return name, kind, "UNPARSED", seconds
    verdict, code = done[0]
    status_file = work / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "MISSING"
    if verdict == "PASS" and code == "0" and status == "PASS":
        return name, kind, "PASS", seconds
    return name, kind, verdict if verdict != "PASS" else "UNPARSED", seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*")
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    for tool in ("sby", "yosys", "yosys-smtbmc", "yosys-abc", "yices-smt2"):
        if shutil.which(tool) is None:
            print(f"formal: {tool} not found")
            return 1
    names = args.names or proofs()
    unknown = [name for name in names if not (FORMAL / f"{name}.sby").exists()]
    if unknown or not names:
        print(f"formal: no proof named {' '.join(unknown) or '(none found)'}")
        return 1

    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda name: run_one(name, build, args.timeout), names))
    total = time.monotonic() - start

    lines = [f"{'proof':24s} {'kind':18s} {'result':10s} seconds"]
    for name, kind, verdict, seconds in results:
        lines.append(f"{name:24s} {kind or '-':18s} {verdict:10s} {seconds:7.1f}")
    lines.append(f"{'total wall clock':54s} {total:7.1f}")
    report = "\n".join(lines)
    print(report)
    (build / "summary.txt").write_text(report + "\n")
    failed = []
    for name, _, verdict, _ in results:
        if name in KNOWN_FAILURES and verdict == "FAIL":
            print(f"known failure (listed in doc/known_issues.rst): {name}")
        elif name in KNOWN_FAILURES and verdict == "PASS":
            print(f"note: {name} passes but is listed as a known failure")
        elif verdict != "PASS":
            failed.append(name)
    if failed:
        print(f"formal: not proved: {' '.join(failed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

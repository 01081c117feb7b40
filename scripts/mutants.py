#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "suite", "test", "waiver"]
HEADER = ("# deliberate test bugs: each row is one planted fault, applied to a copy of rtl/ and run against "
          "the named test; a row leaves only if it does not build or its line is gone\n")

# fault operators, tried in this order on the condition or right-hand side of a line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|count|credit|pointer|ptr|busy|done|start|last|first|grant|run|dead|active|"
    r"wake|pending|full|empty|phase|step|sweep|enable|en|we|release|hold|timeout|kill)\w*", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|assert|assume|cover|property|sequence|\$|`|localparam|parameter|typedef|import|"
                  r"module|endmodule|input|output|logic|wire|reg|int|genvar|function|endfunction|else \$)")


def split_target(text):
    if re.match(r"\s*(if|else if|end else if)\s*\(", text):
        return text.index("("), len(text)
    match = re.search(r"(<=|(?<![=!<>])=(?!=))", text)
    if match:
        return match.end(), len(text)
    return None


def candidate(text):
    if SKIP.match(text) or "assert" in text or "$error" in text:
        return None
    # reset branches and loop headers give faults that no design survives, so they are not drawn
    if "rst_n" in text or re.match(r"\s*for\s*\(", text):
        return None
    span = split_target(text)
    if span is None:
        return None
    start, end = span
    body = text[start:end].split("//")[0]
    for old, new in OPERATORS:
        position = body.find(old)
        if old == "!" and position >= 0 and body[position:position + 2] == "!=":
            continue
        if position >= 0:
            absolute = start + position
            return text[:absolute] + new + text[absolute + len(old):]
    return None


def read_table():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with TABLE.open("w") as handle:
        handle.write(HEADER)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def shuf(items, count, seed):
    stream = os.path.join(tempfile.gettempdir(), f"ysr_mutant_seed_{seed}")
    with open(stream, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={stream}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    control, data = [], []
    for name in args.files:
        for number, text in enumerate((ROOT / name).read_text().splitlines(), start=1):
            if (name, str(number)) in taken or candidate(text) is None:
                continue
            (control if CONTROL_WORDS.search(text.split("<=")[0] + text) else data).append(f"{name}:{number}")
    half = args.count // 2
    picked = [("control", item) for item in shuf(control, args.count - half, args.seed)]
    picked += [("data", item) for item in shuf(data, half, args.seed + 1)]
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for kind, item in picked:
        name, number = item.rsplit(":", 1)
        text = (ROOT / name).read_text().splitlines()[int(number) - 1]
        rows.append(dict(id=str(next_id), unit=args.unit, kind=kind, file=name, line=number, old=text.strip(),
                         new=candidate(text).strip(), suite=args.suite, test=args.test, waiver=""))
        next_id += 1
    write_table(rows)
    print(f"drew {len(picked)} rows for {args.unit}")


def relocate(args):
    # an edit above a planted line moves it; the row follows its text, and a row whose text is gone is reported
    rows = read_table()
    gone = 0
    for row in rows:
        path = ROOT / row["file"]
        lines = [line.strip() for line in path.read_text().splitlines()] if path.exists() else []
        index = int(row["line"]) - 1
        if index < len(lines) and lines[index] == row["old"]:
            continue
        matches = [number for number, text in enumerate(lines, start=1) if text == row["old"]]
        if not matches:
            gone += 1
            print(f"mutant {row['id']}: line gone from {row['file']}")
            continue
        nearest = min(matches, key=lambda number: abs(number - int(row["line"])))
        print(f"mutant {row['id']}: {row['file']} line {row['line']} -> {nearest}")
        row["line"] = str(nearest)
    write_table(rows)
    return 1 if gone else 0


def apply(row, copy_root):
    path = copy_root / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_one(row, python, wall, build_jobs):
    work = ROOT / "build" / "mutants" / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    if not apply(row, work):
        return row, "line gone"
    command = [python, str(ROOT / "dv" / "run.py"), row["suite"], "--build-root", str(work / "build"),
               "--seed", "1", "--build-jobs", str(build_jobs), "--jobs", str(build_jobs)]
    if row["test"]:
        command += ["--testcase", row["test"]]
    environment = dict(os.environ, YSR_RTL_ROOT=str(work))
    # the runner and its simulators share a process group, so a time-out stops the simulators as well
    runner = subprocess.Popen(command, env=environment, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                              start_new_session=True)
    try:
        output, _ = runner.communicate(timeout=wall)
    except subprocess.TimeoutExpired:
        os.killpg(runner.pid, signal.SIGKILL)
        runner.communicate()
        return row, "wall-clock time-out (not a kill)"
    result = subprocess.CompletedProcess(command, runner.returncode, output, "")
    (work / "run.log").write_text(result.stdout + result.stderr)
    if result.returncode == 3:
        return row, "does not build"
    if result.returncode == 1:
        return row, "killed"
    if result.returncode == 0:
        return row, "survived"
    return row, f"runner error {result.returncode}"


def run(args):
    rows = read_table()
    enabled = set(args.units) if args.units else set(read_enabled())
    rows = [row for row in rows if row["unit"] in enabled]
    if not rows:
        print("mutants: no rows for the enabled units")
        return 1
    # a row proved equivalent, or waived with a reason, survives by construction and is not run
    settled = [row for row in rows if row["waiver"]]
    waivers = [row for row in settled if not row["waiver"].startswith("proved equivalent")]
    for row in settled:
        print(f"mutant {row['id']:>3} {row['unit']:<12} not run: {row['waiver']}")
    if len(waivers) > 2:
        print(f"mutants: {len(waivers)} waivers, at most two are allowed")
        return 1
    rows = [row for row in rows if not row["waiver"]]
    outcome = []
    # the mutants that run at once share the cores between their model builds
    build_jobs = max(1, (os.cpu_count() or 2) // max(1, min(args.jobs, len(rows))))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, sys.executable, args.wall, build_jobs) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, status = future.result()
            outcome.append((int(row["id"]), row, status))
            print(f"mutant {row['id']:>3} {row['unit']:<12} {status}", flush=True)
    failures = 0
    for _, row, status in sorted(outcome, key=lambda item: item[0]):
        if status == "killed":
            continue
        failures += 1
        print(f"mutant {row['id']} {row['file']}:{row['line']} {status}: {row['old']} -> {row['new']}")
    print(f"mutants: {len(outcome) - failures} of {len(outcome)} run were killed, {len(settled)} settled without a run")
    return 1 if failures else 0


def read_enabled():
    path = ROOT / "dv" / "mutants_enabled.txt"
    if not path.exists():
        return []
    return [line.split("#")[0].strip() for line in path.read_text().splitlines() if line.split("#")[0].strip()]


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--suite", required=True)
    draw_parser.add_argument("--test", default="")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("files", nargs="+")
    commands.add_parser("relocate")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--units", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    run_parser.add_argument("--wall", type=int, default=900)
    args = parser.parse_args()
    start = time.time()
    actions = {"draw": draw, "relocate": relocate, "run": run}
    status = actions[args.command](args)
    print(f"mutants: {time.time() - start:.0f} s")
    return status or 0


if __name__ == "__main__":
    sys.exit(main())

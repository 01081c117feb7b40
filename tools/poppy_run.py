#!/usr/bin/env python3
import argparse
import importlib.util
import os
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PYTHON = sys.executable
COCOTB_CONFIG = str(Path(PYTHON).parent / "cocotb-config")

# verilator options that suites may carry, and their poppy form
BUILD_ARG_MAP = {
    "--no-assert": ["--no-assert"],
    "--assert": [],
}


def cocotb_config(*words):
    return subprocess.run([COCOTB_CONFIG, *words], check=True, capture_output=True, text=True).stdout.strip()


def translate_build_args(args):
    out = []
    for arg in args:
        if arg in BUILD_ARG_MAP:
            out += BUILD_ARG_MAP[arg]
        elif arg.startswith(("-D", "+define+", "+incdir+", "-I")):
            out.append(arg)
        else:
            raise ValueError(f"build option {arg} has no poppy form")
    return out


def poppy_command(suite, sources, build_args):
    command = ["poppy", "sim", "--timescale", "1ns/1ps", "--top", suite["toplevel"]]
    for name, value in suite["parameters"].items():
        command.append(f"-G{name}={value}")
    return command + build_args + suite.get("poppy_options", []) + sources


def run_suite(run, suite, coverage=False, seed_override=None, build_root=None, testcase=None):
    name = suite["name"]
    if coverage:
        return {"<coverage is not counted by poppy>": "fail"}
    build_dir = Path(suite.get("build_dir") or Path(build_root or ROOT / "build") / "poppy" / name)
    build_dir.mkdir(parents=True, exist_ok=True)
    timeout = 60 * suite.get("timeout_minutes", 30)
    try:
        sources = run.read_filelist(suite["filelist"])
        base = poppy_command(suite, sources, translate_build_args(suite["build_args"]))
    except Exception as error:
        return {f"<build failed: {error}>": "build"}
    with open(build_dir / "build.log", "w") as log:
        lint = subprocess.run(base + ["--lint-only"], stdout=log, stderr=subprocess.STDOUT, cwd=build_dir)
    if lint.returncode != 0:
        return {f"<build failed: see {build_dir / 'build.log'}>": "build"}

    env = dict(os.environ)
    paths = [suite["test_dir"], str(run.DV / "model"), str(run.DV)]
    env.update(
        COCOTB_TEST_MODULES=suite["test_module"],
        COCOTB_TOPLEVEL=suite["toplevel"],
        TOPLEVEL_LANG="verilog",
        PYGPI_PYTHON_BIN=PYTHON,
        GPI_USERS=f"{cocotb_config('--libpython')};{cocotb_config('--pygpi-entry-point')}",
        PYTHONPATH=os.pathsep.join(paths + [p for p in env.get("PYTHONPATH", "").split(os.pathsep) if p]),
    )
    env.update(suite.get("env", {}))
    plusargs = [plusarg.format(build_dir=build_dir) for plusarg in suite.get("plusargs", [])]
    testcase = testcase or suite.get("testcase")
    if testcase:
        names = [n.strip() for n in testcase.split(",") if n.strip()]
        env["COCOTB_TEST_FILTER"] = r"\.(" + "|".join(rf".*{n}" for n in names) + ")$"
    vpi = cocotb_config("--lib-name-path", "vpi", "icarus")

    outcome = {}
    seeds = [seed_override] if seed_override is not None else suite["seeds"]
    for seed in seeds:
        xml = build_dir / f"results_{seed}.xml"
        if xml.exists():
            xml.unlink()
        command = base + plusargs + ["-vpi", vpi, "--seed", str(seed)]
        if suite["random_init"]:
            command += [f"--two-state=random:{seed}", "--two-state-module", suite["toplevel"]]
        env["COCOTB_RANDOM_SEED"] = str(seed)
        env["COCOTB_RESULTS_FILE"] = str(xml)
        with open(build_dir / f"test_{seed}.log", "w") as log:
            try:
                subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, env=env, cwd=build_dir,
                               timeout=timeout)
            except subprocess.TimeoutExpired:
                outcome[f"<timeout after {timeout} s, seed {seed}>"] = "fail"
                continue
        # a failed test still exits 0, so only the results file counts
        if not xml.exists() or xml.stat().st_size == 0:
            outcome[f"<no results, seed {seed}>"] = "fail"
            continue
        try:
            results = run.read_results(xml)
        except Exception as error:
            outcome[f"<unreadable results, seed {seed}: {error}>"] = "fail"
            continue
        if not results:
            outcome[f"<no tests ran, seed {seed}>"] = "fail"
        for test, status in results.items():
            outcome[f"{test}[seed {seed}]"] = status
    return outcome


def load_run():
    spec = importlib.util.spec_from_file_location("dv_run", ROOT / "dv" / "run.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def main():
    parser = argparse.ArgumentParser(description="run one dv suite on poppy")
    parser.add_argument("suite")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--testcase")
    parser.add_argument("--build-root", default=str(ROOT / "build"))
    parser.add_argument("--filelist", help="sources in place of the suite's, such as a netlist with its cells")
    parser.add_argument("--option", action="append", default=[], help="passed to poppy sim as it is")
    parser.add_argument("--four-state", action="store_true", help="start every net at x, with no drawn state")
    parser.add_argument("--no-parameters", action="store_true")
    parser.add_argument("--build-dir")
    parser.add_argument("--timeout-minutes", type=float)
    args = parser.parse_args()
    run = load_run()
    suites = {suite["name"]: suite for suite in run.discover()}
    if args.suite not in suites:
        print(f"unknown suite: {args.suite}")
        return 2
    suite = dict(suites[args.suite])
    if args.filelist:
        suite["filelist"] = str(Path(args.filelist).resolve())
    if args.four_state:
        suite["random_init"] = False
    if args.no_parameters:
        suite["parameters"] = {}
    if args.timeout_minutes:
        suite["timeout_minutes"] = args.timeout_minutes
    suite["poppy_options"] = [word for option in args.option for word in shlex.split(option)]
    suite["build_dir"] = args.build_dir and str(Path(args.build_dir).resolve())
    start = time.time()
    outcome = run_suite(run, suite, False, args.seed, Path(args.build_root).resolve(), args.testcase)
    verdict = 0
    for test, status in outcome.items():
        known = status == "fail" and test.split("[")[0] in suite["known_failures"]
        print(f"{'known failure' if known else status}: {suite['name']}::{test}")
        if status == "build":
            verdict = 3
        elif status == "fail" and not known and verdict == 0:
            verdict = 1
    passed = sum(1 for status in outcome.values() if status == "pass")
    print(f"suite {suite['name']}: {passed}/{len(outcome)} passed in {time.time() - start:.0f} s")
    return verdict


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import concurrent.futures
import subprocess
import importlib.util
import os
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"


RTL_ROOT = Path(os.environ.get("YSR_RTL_ROOT", str(ROOT)))


def locate(path):
    # a mutant run points RTL_ROOT at a copy of rtl/; everything else stays in the checkout
    return (RTL_ROOT if path.startswith("rtl/") else ROOT) / path


def read_filelist(path):
    sources = []
    for line in locate(path).read_text().splitlines():
        line = line.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        if line.startswith("-f ") or line.startswith("-F "):
            sources += read_filelist(line[3:].strip())
            continue
        if line.startswith("+") or line.startswith("-"):
            continue
        sources.append(str(locate(line)))
    return sources


def discover():
    suites = []
    for suite_file in sorted(DV.glob("*/suite.py")):
        spec = importlib.util.spec_from_file_location(f"suite_{suite_file.parent.name}", suite_file)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        for suite in module.SUITES:
            suite = dict(suite)
            suite.setdefault("test_dir", str(suite_file.parent))
            suite.setdefault("parameters", {})
            suite.setdefault("seeds", [1])
            suite.setdefault("known_failures", [])
            suite.setdefault("slow", False)
            suite.setdefault("build_args", [])
            suite.setdefault("random_init", True)
            suite.setdefault("plusargs", [])
            suite.setdefault("env", {})
            suites.append(suite)
    # suites that build the same thing share one build folder
    first_of = {}
    for suite in suites:
        key = (suite["toplevel"], suite["filelist"], repr(sorted(suite["parameters"].items())),
               repr(suite["build_args"]), bool(suite.get("ports_only")))
        suite["build_name"] = first_of.setdefault(key, suite["name"])
    return suites


def read_results(xml_path):
    results = {}
    tree = ElementTree.parse(xml_path)
    for case in tree.iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        results[case.get("name")] = "skipped" if skipped else ("fail" if failed else "pass")
    return results


def stopping_tests(xml_path):
    # cocotb fails the test that was running when the simulator stopped, and every later test, with SimFailure
    return [case.get("name") for case in ElementTree.parse(xml_path).iter("testcase")
            if case.find("failure") is not None and case.find("failure").get("type") == "SimFailure"]


def simulator_hook(simulator):
    path = ROOT / "tools" / f"{simulator}_run.py"
    spec = importlib.util.spec_from_file_location(f"{simulator}_run", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def share_make_jobs(runner, jobs):
    # the runner compiles the model in its own make step, capped at four jobs; Verilator's --build-jobs would
    # only reach a make started by verilator --build
    build_commands = runner._build_command

    def shared_commands():
        commands = build_commands()
        makes = [command for command in commands if command[:2] == ["make", "-j"]]
        if len(makes) != 1:
            raise RuntimeError("the runner's build has no make -j step to share the cores with")
        makes[0][2] = str(jobs)
        return commands

    runner._build_command = shared_commands


def run_suite(suite, simulator, coverage, seed_override, build_root, testcase, build_jobs=None):
    if simulator != "verilator":
        return simulator_hook(simulator).run_suite(sys.modules[__name__], suite, coverage, seed_override,
                                                   build_root, testcase)
    try:
        from cocotb_tools.runner import get_runner
    except ImportError as error:
        return {f"<runner missing: {error}>": "build"}

    name = suite["name"]
    build_dir = build_root / (("cov_" if coverage else "") + simulator) / suite["build_name"]
    build_args = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
                  "--x-initial", "unique", "-O2"]
    if coverage:
        # instrumented modules stay out of line, and grouping puts the rotation units of ysr_top_tb into one
        # C++ file; ungrouped they compile in parallel
        build_args += ["--coverage-line", "--output-groups", "0"]
    build_args += suite["build_args"]
    runner = get_runner(simulator)
    if suite.get("ports_only"):
        # the symbol table of every signal makes a large build compile for many minutes; the tests touch ports only
        full_command = runner._build_command

        def ports_command():
            return [sum([["--public-depth", "1"] if word == "--public-flat-rw" else [word] for word in command], [])
                    if "--public-flat-rw" in command else command for command in full_command()]

        runner._build_command = ports_command
    share_make_jobs(runner, build_jobs or build_share(1))
    try:
        sources = read_filelist(suite["filelist"])
        runner.build(sources=sources, hdl_toplevel=suite["toplevel"], parameters=suite["parameters"],
                     build_args=build_args, build_dir=build_dir, timescale=("1ns", "1ps"),
                     always=False, log_file=build_dir / "build.log")
    except Exception as error:
        return {f"<build failed: {error}>": "build"}
    outcome = {}
    testcase = testcase or suite.get("testcase")
    seeds = [seed_override] if seed_override is not None else suite["seeds"]
    for seed in seeds:
        # a suite's own plusargs may name a file in its build folder
        plusargs = [plusarg.format(build_dir=build_dir) for plusarg in suite["plusargs"]]
        if suite["random_init"]:
            plusargs += ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
        xml = build_dir / f"results_{name}_{seed}.xml"
        if xml.exists():
            xml.unlink()
        if coverage:
            # one data file per run, kept in the build folder and not in the test folder
            coverage_file = build_dir / f"coverage_{name}_{seed}.dat"
            coverage_file.unlink(missing_ok=True)
            plusargs.append(f"+verilator+coverage+file+{coverage_file}")
        # the runner hands its own sys.path to the simulator as PYTHONPATH
        for path in (suite["test_dir"], str(DV / "model"), str(DV)):
            if path not in sys.path:
                sys.path.insert(0, path)
        env = {"YSR_BUILD_DIR": str(build_dir), **suite["env"]}
        exit_error = None
        try:
            runner.test(test_module=suite["test_module"], hdl_toplevel=suite["toplevel"], testcase=testcase,
                        test_dir=suite["test_dir"], build_dir=build_dir, seed=seed, plusargs=plusargs,
                        extra_env=env, results_xml=str(xml), log_file=build_dir / f"test_{name}_{seed}.log")
        except (Exception, SystemExit) as error:
            # a simulator stopped by an assertion exits non-zero, but cocotb has written the results by then
            exit_error = f"exit code {error.code}" if isinstance(error, SystemExit) else str(error)
        if not xml.exists():
            outcome[f"<no results, seed {seed}" + (f": {exit_error}>" if exit_error else ">")] = "fail"
            continue
        try:
            results = read_results(xml)
            stopping = stopping_tests(xml)
        except ElementTree.ParseError as error:
            outcome[f"<unreadable results, seed {seed}: {error}>"] = "fail"
            continue
        if not results:
            outcome[f"<no tests ran, seed {seed}>"] = "fail"
        for test, status in results.items():
            if stopping and test == stopping[0]:
                outcome[f"{test}[seed {seed}, stopped the simulation]"] = "fail"
            elif test in stopping:
                outcome[f"{test}[seed {seed}, not run after the stop]"] = "fail"
            else:
                outcome[f"{test}[seed {seed}]"] = status
        if exit_error and not stopping:
            outcome[f"<simulator stopped after the recorded tests, seed {seed}: {exit_error}>"] = "fail"
    return outcome


def build_share(running):
    # the suites that run at once split the cores between their model builds
    return max(1, (os.cpu_count() or 4) // max(1, running))


def run_parallel(suites, args):
    # suites that share a build folder stay in one process, in order
    batches = {}
    for suite in suites:
        batches.setdefault(suite["build_name"], []).append(suite["name"])
    build_jobs = args.build_jobs or build_share(min(args.jobs, len(batches)))
    options = ["--build-root", str(Path(args.build_root).resolve()), "--sim", args.sim,
               "--build-jobs", str(build_jobs)]
    if args.coverage:
        options.append("--coverage")
    if args.seed is not None:
        options += ["--seed", str(args.seed)]
    if args.testcase:
        options += ["--testcase", args.testcase]

    def run_batch(names):
        result = subprocess.run([sys.executable, __file__, *names, *options], capture_output=True, text=True)
        return names, result

    codes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for names, result in pool.map(run_batch, sorted(batches.values(), key=len, reverse=True)):
            print(result.stdout, end="", flush=True)
            if result.returncode not in (0, 1, 3):
                print(f"FAILED: {' '.join(names)}: runner exited with {result.returncode}\n{result.stderr[-2000:]}")
            codes.append(result.returncode)
    if 3 in codes:
        return 3
    return 0 if all(code == 0 for code in codes) else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("suites", nargs="*")
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--sim", default="verilator")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--slow", action="store_true", help="also run suites marked slow")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--testcase")
    parser.add_argument("--build-root", default=str(ROOT / "build"))
    parser.add_argument("--jobs", type=int, default=1, help="suites run at once, each in its own process")
    parser.add_argument("--build-jobs", type=int,
                        help="compile jobs of each model build (default: the cores shared among the suites run at once)")
    args = parser.parse_args()

    suites = discover()
    if args.list:
        for suite in suites:
            print(suite["name"], "(slow)" if suite["slow"] else "")
        return 0
    if args.suites:
        known = {suite["name"] for suite in suites}
        missing = set(args.suites) - known
        if missing:
            print(f"unknown suites: {sorted(missing)}")
            return 2
        suites = [suite for suite in suites if suite["name"] in args.suites]
    elif not args.slow:
        suites = [suite for suite in suites if not suite["slow"]]

    if args.jobs > 1 and len(suites) > 1:
        return run_parallel(suites, args)

    failures = []
    expected = []
    build_failures = []
    for suite in suites:
        start = time.time()
        try:
            outcome = run_suite(suite, args.sim, args.coverage, args.seed, Path(args.build_root).resolve(),
                                args.testcase, args.build_jobs or build_share(1))
        except Exception as error:
            outcome = {f"<suite error: {error}>": "fail"}
        for test, status in outcome.items():
            base = test.split("[")[0]
            tag = f"{suite['name']}::{test}"
            if status == "build":
                build_failures.append(tag)
            elif status in ("fail", "skipped") and base in suite["known_failures"]:
                expected.append(tag)
            elif status in ("fail", "skipped"):
                # a skipped test is reported as failing, so that no check passes by not running
                failures.append(f"{tag} ({status})")
            elif status == "pass" and base in suite["known_failures"]:
                print(f"note: {tag} passes but is listed as a known failure")
        passed = sum(1 for status in outcome.values() if status == "pass")
        print(f"suite {suite['name']}: {passed}/{len(outcome)} passed in {time.time() - start:.0f} s")

    for tag in expected:
        print(f"known failure (listed in doc/known_issues.rst): {tag}")
    for tag in failures:
        print(f"FAILED: {tag}")
    for tag in build_failures:
        print(f"BUILD FAILED: {tag}")
    if build_failures:
        return 3
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

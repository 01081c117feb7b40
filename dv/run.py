#!/usr/bin/env python3
import argparse
import concurrent.futures
import subprocess
import importlib
import importlib.util
import json
import os
import re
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


def build_suite(suite, simulator, coverage, build_root, build_jobs):
    from cocotb_tools.runner import get_runner

    build_dir = suite_build_dir(suite, simulator, coverage, build_root)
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
    share_make_jobs(runner, build_jobs)
    sources = read_filelist(suite["filelist"])
    runner.build(sources=sources, hdl_toplevel=suite["toplevel"], parameters=suite["parameters"],
                 build_args=build_args, build_dir=build_dir, timescale=("1ns", "1ps"),
                 always=False, log_file=build_dir / "build.log")
    return build_dir


def suite_build_dir(suite, simulator, coverage, build_root):
    return build_root / (("cov_" if coverage else "") + simulator) / suite["build_name"]


def testcase_names(testcase):
    return [name.strip() for name in testcase.split(",") if name.strip()]


def list_tests(suite, testcase=None):
    # the tests as cocotb finds them, full name and name, in the order of a whole-suite run
    from cocotb._decorators import Test, TestGenerator

    for path in (suite["test_dir"], str(DV / "model"), str(DV)):
        if path not in sys.path:
            sys.path.insert(0, path)
    found = []
    for module_name in suite["test_module"].split(","):
        module = importlib.import_module(module_name.strip())
        for value in vars(module).values():
            if isinstance(value, Test):
                found.append(value)
            elif isinstance(value, TestGenerator):
                found += list(value.generate_tests())
    found.sort(key=lambda test: test.stage)
    tests = [(test.fullname, test.name) for test in found]
    testcase = testcase or suite.get("testcase")
    if testcase:
        # exact test names, so that EndToEnd does not also select FilteredEndToEnd
        tests = [test for test in tests if test[1] in testcase_names(testcase)]
    return tests


def run_tests(suite, simulator, coverage, seed, build_dir, tests=None, tag=""):
    # one simulator run of the given tests (every test of the suite when None); a tag keeps the files of
    # runs that share a build and seed apart
    from cocotb_tools.runner import get_runner

    name = suite["name"]
    runner = get_runner(simulator)
    outcome = {}
    label = f"seed {seed}" + (f", {tag}" if tag else "")
    suffix = f"_{tag}" if tag else ""
    # a suite's own plusargs may name a file in its build folder
    plusargs = [plusarg.format(build_dir=build_dir) for plusarg in suite["plusargs"]]
    if suite["random_init"]:
        plusargs += ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    xml = build_dir / f"results_{name}_{seed}{suffix}.xml"
    xml.unlink(missing_ok=True)
    if coverage:
        # one data file per run, kept in the build folder and not in the test folder
        coverage_file = build_dir / f"coverage_{name}_{seed}{suffix}.dat"
        coverage_file.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{coverage_file}")
    # the runner hands its own sys.path to the simulator as PYTHONPATH
    for path in (suite["test_dir"], str(DV / "model"), str(DV)):
        if path not in sys.path:
            sys.path.insert(0, path)
    env = {"YSR_BUILD_DIR": str(build_dir), **suite["env"]}
    selection = {}
    if tests is not None:
        selection["test_filter"] = "^(" + "|".join(re.escape(fullname) for fullname, _ in tests) + ")$"
    elif suite.get("testcase"):
        names = testcase_names(suite["testcase"])
        selection["test_filter"] = r"\.(" + "|".join(re.escape(name) for name in names) + ")$"
    exit_error = None
    try:
        runner.test(test_module=suite["test_module"], hdl_toplevel=suite["toplevel"], hdl_toplevel_lang="verilog",
                    test_dir=suite["test_dir"], build_dir=build_dir, seed=seed, plusargs=plusargs, extra_env=env,
                    results_xml=str(xml), log_file=build_dir / f"test_{name}_{seed}{suffix}.log", **selection)
    except (Exception, SystemExit) as error:
        # a simulator stopped by an assertion exits non-zero, but cocotb has written the results by then
        exit_error = f"exit code {error.code}" if isinstance(error, SystemExit) else str(error)
    if not xml.exists():
        outcome[f"<no results, {label}" + (f": {exit_error}>" if exit_error else ">")] = "fail"
        return outcome
    try:
        results = read_results(xml)
        stopping = stopping_tests(xml)
    except ElementTree.ParseError as error:
        outcome[f"<unreadable results, {label}: {error}>"] = "fail"
        return outcome
    if not results:
        outcome[f"<no tests ran, {label}>"] = "fail"
    for test, status in results.items():
        if stopping and test == stopping[0]:
            outcome[f"{test}[seed {seed}, stopped the simulation]"] = "fail"
        elif test in stopping:
            outcome[f"{test}[seed {seed}, not run after the stop]"] = "fail"
        else:
            outcome[f"{test}[seed {seed}]"] = status
    if tests is not None:
        for _, test in tests:
            if test not in results:
                outcome[f"{test}[seed {seed}, missing from the results]"] = "fail"
    if exit_error and not stopping:
        outcome[f"<simulator stopped after the recorded tests, {label}: {exit_error}>"] = "fail"
    return outcome


def run_suite(suite, simulator, coverage, seed_override, build_root, testcase, build_jobs=None):
    # the whole suite in one process, one simulator run per seed
    if simulator != "verilator":
        return simulator_hook(simulator).run_suite(sys.modules[__name__], suite, coverage, seed_override,
                                                   build_root, testcase)
    try:
        import cocotb_tools.runner  # noqa: F401
    except ImportError as error:
        return {f"<runner missing: {error}>": "build"}
    try:
        build_dir = build_suite(suite, simulator, coverage, build_root, build_jobs or build_share(1))
    except Exception as error:
        return {f"<build failed: {error}>": "build"}
    if testcase:
        suite = dict(suite, testcase=testcase)
    outcome = {}
    for seed in [seed_override] if seed_override is not None else suite["seeds"]:
        outcome.update(run_tests(suite, simulator, coverage, seed, build_dir))
    return outcome


def build_share(running):
    # the suites that run at once split the cores between their model builds
    return max(1, (os.cpu_count() or 4) // max(1, running))


# parallel runs: one build per build folder, then one simulator process per test and seed

def merge_results(build_dir, suite, seed, parts):
    # the results of the parts of one seed, in the order of a whole-suite run, in the file of a whole run; a
    # part that left no results gives its tests an error, so that no reader takes them for absent
    name = suite["name"]
    merged = ElementTree.Element("testsuites", name="cocotb tests")
    group = ElementTree.SubElement(merged, "testsuite", name=suite["test_module"])
    for tag, tests in parts:
        xml = build_dir / f"results_{name}_{seed}_{tag}.xml"
        cases = []
        if xml.exists():
            try:
                cases = list(ElementTree.parse(xml).iter("testcase"))
            except ElementTree.ParseError:
                cases = []
        found = {case.get("name") for case in cases}
        for case in cases:
            group.append(case)
        for fullname, test in tests:
            if test not in found:
                case = ElementTree.SubElement(group, "testcase", classname=fullname.rsplit(".", 1)[0], name=test)
                ElementTree.SubElement(case, "error", message="the simulator left no results for this test")
        xml.unlink(missing_ok=True)
    group.set("tests", str(len(group.findall("testcase"))))
    ElementTree.ElementTree(merged).write(build_dir / f"results_{name}_{seed}.xml", encoding="utf-8",
                                          xml_declaration=True)


def merge_coverage(build_dir, suite, seed, parts):
    # the data of a seed is written only when every part left its own, as a whole run would
    name = suite["name"]
    files = [build_dir / f"coverage_{name}_{seed}_{tag}.dat" for tag, _ in parts]
    target = build_dir / f"coverage_{name}_{seed}.dat"
    target.unlink(missing_ok=True)
    missing = [path.name for path in files if not path.exists()]
    if missing:
        return {f"<no coverage data from {', '.join(missing)}>": "fail"}
    result = subprocess.run(["verilator_coverage", "--write", str(target), *map(str, files)], capture_output=True,
                            text=True)
    if result.returncode != 0 or not target.exists():
        return {f"<coverage merge of {name} seed {seed} failed: {result.stderr.strip()[-300:]}>": "fail"}
    for path in files:
        path.unlink()
    return {}


def previous_times(build_dir, suite, seed):
    # test times of the last run in this build folder, to start the longest tests first
    times = {}
    xml = build_dir / f"results_{suite['name']}_{seed}.xml"
    try:
        for case in ElementTree.parse(xml).iter("testcase"):
            times[case.get("name")] = float(case.get("time") or 0)
    except (OSError, ElementTree.ParseError, ValueError):
        pass
    return times


def child(command):
    # a child prints its answer as the last line of its output
    start = time.time()
    result = subprocess.run([sys.executable, __file__, *command], capture_output=True, text=True)
    lines = result.stdout.strip().splitlines()
    try:
        answer = json.loads(lines[-1]) if lines else None
    except json.JSONDecodeError:
        answer = None
    return result, answer, time.time() - start


def run_scheduled(suites, args, durations):
    build_root = Path(args.build_root).resolve()
    cores = max(1, args.jobs)
    groups = {}
    for suite in suites:
        groups.setdefault(suite["build_name"], []).append(suite)
    by_name = {suite["name"]: suite for suite in suites}
    # the build with the most suites behind it starts first and takes half the slots, the others a quarter
    order = sorted(groups, key=lambda build: (-len(groups[build]), build))
    common = ["--build-root", str(build_root), "--sim", args.sim]
    if args.coverage:
        common.append("--coverage")

    start = time.time()
    outcomes = {suite["name"]: {} for suite in suites}
    parts = {}
    finished = {}
    pending_builds = list(order)
    pending_runs = []
    running = {}
    free = cores
    process_time = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=cores + len(groups)) as pool:
        while pending_builds or pending_runs or running:
            # builds go first, because they hold back the runs, but hold at most half the slots while tests wait
            building = sum(tokens for kind, _, tokens in running.values() if kind == "build")
            while pending_builds and free >= 1 and (not pending_runs or building < cores // 2):
                build = pending_builds.pop(0)
                jobs = args.build_jobs or min(free, max(1, cores // (2 if build == order[0] else 4)))
                command = ["--prepare", *[suite["name"] for suite in groups[build]], *common, "--build-jobs", str(jobs)]
                if args.testcase:
                    command += ["--testcase", args.testcase]
                running[pool.submit(child, command)] = ("build", build, min(jobs, free))
                building += min(jobs, free)
                free -= min(jobs, free)
            pending_runs.sort(key=lambda item: -item[0])
            while pending_runs and free >= 1:
                _, name, seed, tag, tests = pending_runs.pop(0)
                command = [name, "--part", tag, "--seed", str(seed), "--tests", json.dumps(tests), *common]
                running[pool.submit(child, command)] = ("run", (name, seed, tag), 1)
                free -= 1
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item, tokens = running.pop(future)
                free += tokens
                result, answer, seconds = future.result()
                process_time += seconds
                if kind == "build":
                    if answer and "discovery" in answer:
                        for suite in groups[item]:
                            outcomes[suite["name"]][f"<tests not found: {answer['discovery']}>"] = "fail"
                        continue
                    if not answer or "tests" not in answer:
                        error = (answer or {}).get("error") or f"exit {result.returncode}: {result.stderr[-1500:]}"
                        for suite in groups[item]:
                            outcomes[suite["name"]][f"<build failed: {error}>"] = "build"
                        continue
                    print(f"build {item} done at {time.time() - start:.0f} s", flush=True)
                    for suite in groups[item]:
                        tests = answer["tests"][suite["name"]]
                        if not tests:
                            outcomes[suite["name"]]["<no tests selected>"] = "fail"
                            continue
                        build_dir = suite_build_dir(suite, args.sim, args.coverage, build_root)
                        for seed in [args.seed] if args.seed is not None else suite["seeds"]:
                            times = previous_times(build_dir, suite, seed)
                            key = (suite["name"], seed)
                            parts[key] = [(test[1], [test]) for test in tests]
                            finished[key] = 0
                            for tag, part in parts[key]:
                                # a test without a time from an earlier run counts as long
                                expected = times.get(part[0][1], 1e6)
                                pending_runs.append((expected, suite["name"], seed, tag, part))
                    continue
                name, seed, tag = item
                durations[name] = durations.get(name, 0.0) + seconds
                if answer is None:
                    outcomes[name][f"<runner error, seed {seed}, {tag}: exit {result.returncode}: "
                                   f"{result.stderr[-1500:]}>"] = "fail"
                else:
                    outcomes[name].update(answer)
                key = (name, seed)
                finished[key] += 1
                if finished[key] == len(parts[key]):
                    suite = by_name[name]
                    build_dir = suite_build_dir(suite, args.sim, args.coverage, build_root)
                    merge_results(build_dir, suite, seed, parts[key])
                    if args.coverage:
                        outcomes[name].update(merge_coverage(build_dir, suite, seed, parts[key]))
    print(f"builds and runs took {time.time() - start:.0f} s, {process_time:.0f} s summed over their "
          f"processes", flush=True)
    return outcomes


def prepare(names, args):
    # the first suite's build serves every suite named, which share its build folder
    suites = {suite["name"]: suite for suite in discover()}
    first = suites[names[0]]
    try:
        build_suite(first, args.sim, args.coverage, Path(args.build_root).resolve(), args.build_jobs or build_share(1))
    except Exception as error:
        print(json.dumps({"error": str(error)[-1500:]}))
        return 3
    try:
        tests = {name: list_tests(suites[name], args.testcase) for name in names}
    except Exception as error:
        print(json.dumps({"discovery": f"{type(error).__name__}: {error}"[-1500:]}))
        return 1
    print(json.dumps({"tests": tests}))
    return 0


def run_part(name, args):
    suite = next(suite for suite in discover() if suite["name"] == name)
    build_dir = suite_build_dir(suite, args.sim, args.coverage, Path(args.build_root).resolve())
    tests = [tuple(test) for test in json.loads(args.tests)]
    print(json.dumps(run_tests(suite, args.sim, args.coverage, args.seed, build_dir, tests, args.part)))
    return 0


def report(suites, outcomes, durations):
    # durations are a suite's wall time in a whole run, and the sum of its test processes otherwise
    failures = []
    expected = []
    build_failures = []
    for suite in suites:
        outcome = outcomes[suite["name"]]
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
        timing = f" in {durations[suite['name']]:.0f} s" if suite["name"] in durations else ""
        print(f"suite {suite['name']}: {passed}/{len(outcome)} passed{timing}")

    for tag in expected:
        print(f"known failure (listed in doc/known_issues.rst): {tag}")
    for tag in failures:
        print(f"FAILED: {tag}")
    for tag in build_failures:
        print(f"BUILD FAILED: {tag}")
    if build_failures:
        return 3
    return 1 if failures else 0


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
    parser.add_argument("--jobs", type=int, default=1, help="processes at once, builds and simulators")
    parser.add_argument("--build-jobs", type=int, help="compile jobs of each model build (default: half the jobs "
                        "for the build shared by the most suites, a quarter for the others)")
    parser.add_argument("--whole", action="store_true", help="run each suite in one process, one simulator run "
                        "per seed, as the other simulators do")
    # internal: the children of a scheduled run
    parser.add_argument("--prepare", action="store_true", help=argparse.SUPPRESS)
    parser.add_argument("--part", help=argparse.SUPPRESS)
    parser.add_argument("--tests", help=argparse.SUPPRESS)
    args = parser.parse_args()

    if args.prepare:
        return prepare(args.suites, args)
    if args.part:
        return run_part(args.suites[0], args)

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

    durations = {}
    if args.sim == "verilator" and not args.whole:
        outcomes = run_scheduled(suites, args, durations)
    else:
        outcomes = {}
        for suite in suites:
            start = time.time()
            try:
                outcomes[suite["name"]] = run_suite(suite, args.sim, args.coverage, args.seed,
                                                    Path(args.build_root).resolve(), args.testcase,
                                                    args.build_jobs or build_share(1))
            except Exception as error:
                outcomes[suite["name"]] = {f"<suite error: {error}>": "fail"}
            durations[suite["name"]] = time.time() - start
    return report(suites, outcomes, durations)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import importlib.util
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


ROOT = Path(__file__).resolve().parent.parent
SHIPPED_LIST = "rtl/ysr_top.f"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
TOP_TESTBENCH = "ysr_top_tb"
REASON_KINDS = ("unreachable", "debug")

# labels of the points that --coverage-line places; every label but block is an arm of a decision
BLOCK_LABEL = "block"
ARM_LABELS = ("if", "elsif", "else", "case", "cond_then", "cond_else")

# units of the report, by file name; a file goes to the first unit that names it
UNITS = [
    ("packages", ["ysr_pkg.sv", "ysr_regmap_pkg.sv", "ysr_regs_pkg.sv", "ysr_delay_pkg.sv", "ysr_dma_pkg.sv",
                  "ysr_fp_seed_pkg.sv", "ysr_jacobi_pkg.sv", "ysr_svd_pkg.sv"]),
    ("common", ["ysr_ram_sp.sv", "ysr_ram_1r1w.sv", "ysr_sync.sv", "ysr_fifo.sv", "ysr_skid.sv", "ysr_rr_arb.sv",
                "ysr_adder_tree.sv", "ysr_min_tree.sv"]),
    ("regs", ["ysr_regs*.sv"]),
    ("fire_sched", ["ysr_fire_*.sv"]),
    ("rf_ingress", ["ysr_rf_*.sv"]),
    ("delay_gen", ["ysr_delay_*.sv", "ysr_isqrt.sv", "ysr_recip.sv"]),
    ("bf_datapath", ["ysr_bf_*.sv", "ysr_sine_rom.sv"]),
    ("compound", ["ysr_compound*.sv"]),
    ("dma", ["ysr_dma*.sv"]),
    ("jacobi", ["ysr_fp_*.sv", "ysr_jacobi*.sv", "ysr_svd_store.sv", "ysr_eigensolver.sv"]),
    ("svd", ["ysr_svd.sv", "ysr_svd_sched.sv", "ysr_svd_vtime.sv", "ysr_svd_ring.sv", "ysr_svd_phase.sv",
             "ysr_svd_suspend.sv", "ysr_svd_save.sv", "ysr_svd_restore.sv", "ysr_gram.sv", "ysr_mac_array.sv",
             "ysr_tile_*.sv", "ysr_pd*.sv", "ysr_coef_convert.sv", "ysr_cordic.sv"]),
    ("top", ["ysr_top.sv"]),
]

POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
RANGE = re.compile(r"^(\d+)(?:-(\d+))?$")


class ReportError(Exception):
    pass


def load_runner():
    spec = importlib.util.spec_from_file_location("ysr_run", ROOT / "dv" / "run.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def unit_of(name):
    for unit, patterns in UNITS:
        if any(Path(name).match(pattern) for pattern in patterns):
            return unit
    raise ReportError(f"{name}: a shipped file that no unit of the report names")


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        match = RANGE.match(part)
        if not match:
            raise ReportError(f"line list {text!r} not understood")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if last < first:
            raise ReportError(f"line range {part!r} runs backwards")
        lines.update(range(first, last + 1))
    return lines


# verilator coverage data

def read_points(path):
    text = path.read_text(errors="strict").splitlines()
    if not text or text[0] != "# SystemC::Coverage-3":
        raise ReportError(f"{path}: not a Verilator coverage file")
    points = []
    for number, line in enumerate(text[1:], start=2):
        match = POINT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: line not understood: {line[:80]!r}")
        fields = {}
        for field in match.group(1).split("\x01")[1:]:
            name, separator, value = field.partition("\x02")
            if not separator:
                raise ReportError(f"{path}:{number}: field without a value: {field!r}")
            fields[name] = value
        for name in ("f", "l", "n", "page", "o"):
            if name not in fields:
                raise ReportError(f"{path}:{number}: point without field {name}")
        kind = fields["page"].split("/")[0]
        if kind not in ("v_line", "v_branch"):
            raise ReportError(f"{path}:{number}: point of kind {kind}, the build must count lines and branches only")
        if fields["o"] != BLOCK_LABEL and fields["o"] not in ARM_LABELS:
            raise ReportError(f"{path}:{number}: point with unknown label {fields['o']}")
        points.append((fields, int(match.group(2))))
    return points


class Point:
    def __init__(self, kind, line, column, label, lines):
        self.kind = kind
        self.line = line
        self.column = column
        self.label = label
        self.lines = lines
        self.count = 0


def collect(data_files, shipped):
    by_path = {path.resolve(): name for name, path in shipped.items()}
    rtl = (ROOT / "rtl").resolve()
    dv = (ROOT / "dv").resolve()
    points = {}
    for data_file in data_files:
        for fields, count in read_points(data_file):
            source = Path(fields["f"])
            if not source.is_absolute():
                raise ReportError(f"{data_file}: relative source path {fields['f']}")
            source = source.resolve()
            name = by_path.get(source)
            if name is None:
                # testbench harnesses and the macro models beside the RTL are not counted
                if source.is_relative_to(dv) or source.is_relative_to(rtl):
                    continue
                raise ReportError(f"{data_file}: point in {source}, outside this checkout")
            kind = fields["page"].split("/")[0]
            line = int(fields["l"])
            lines = parse_lines(fields["S"]) if fields.get("S") else {line}
            key = (name, kind, line, int(fields["n"]), fields["o"])
            point = points.setdefault(key, Point(kind, line, int(fields["n"]), fields["o"], set()))
            point.lines |= lines
            point.count += count
    return points


# exclusions and known gaps

EXCLUDE_LINE = re.compile(r'^exclude\s+(\S+)\s+(?:"([^"]+)"(?:\+(\d+))?|([\d,-]+))(?::(\w+))?\s+(\w+):?\s+(.+)$')


def anchor_lines(source, text, extra, where):
    # an anchor follows its line when edits above it move it
    found = [number for number, line in enumerate(source.read_text().splitlines(), start=1) if text in line]
    if len(found) != 1:
        raise ReportError(f"{where}: anchor {text!r} is on {len(found)} lines of {source.name}, expected one")
    return set(range(found[0], found[0] + int(extra or 0) + 1))


def read_exclusions(path, shipped):
    exclusions = []
    gaps = {}
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split()
        where = f"{path.name}:{number}"
        if words[0] == "exclude":
            match = EXCLUDE_LINE.match(line)
            if not match:
                raise ReportError(f"{where}: exclusion not understood: {line[:80]!r}")
            name, anchor, extra, span, label, kind, reason = match.groups()
            if name not in shipped:
                raise ReportError(f"{where}: {name} is not a shipped RTL file")
            if kind not in REASON_KINDS:
                raise ReportError(f"{where}: reason must start with one of {', '.join(REASON_KINDS)}")
            if label and label not in ARM_LABELS + (BLOCK_LABEL,):
                raise ReportError(f"{where}: unknown point label {label}")
            lines = anchor_lines(shipped[name], anchor, extra, where) if anchor else parse_lines(span)
            text = f"{min(lines)}-{max(lines)}" if len(lines) > 1 else f"{min(lines)}"
            exclusions.append(dict(file=name, lines=lines, label=label or "", span=text + (f":{label}" if label else ""),
                                   reason=f"{kind}: {reason}", where=where, points=0, hit=0))
        elif words[0] == "gap" and len(words) >= 4:
            point, _, label = words[1].partition(":")
            if not label:
                raise ReportError(f"{where}: a gap names a point and a bin as POINT:BIN")
            gaps[(point, label)] = dict(reason=" ".join(words[2:]), where=where, used=False)
        else:
            raise ReportError(f"{where}: line not understood: {line[:80]!r}")
    return exclusions, gaps


def apply_exclusions(points, exclusions):
    kept = {}
    for key, point in points.items():
        rules = [rule for rule in exclusions if rule["file"] == key[0]]
        rule = next((rule for rule in rules
                     if point.line in rule["lines"] and rule["label"] in ("", point.label)), None)
        if rule is None:
            # a block that starts outside an excluded range can still list lines inside it
            for other in rules:
                if not other["label"]:
                    point.lines -= other["lines"]
            if point.lines or point.label in ARM_LABELS:
                kept[key] = point
            continue
        rule["points"] += 1
        if point.count:
            rule["hit"] += 1
    return kept


# figures

def figures(points):
    lines = {}
    branches = [0, 0]
    missed_branches = []
    for (name, kind, line, column, label), point in points.items():
        for source_line in point.lines:
            lines[(name, source_line)] = lines.get((name, source_line), False) or point.count > 0
        if label in ARM_LABELS:
            branches[1] += 1
            if point.count:
                branches[0] += 1
            else:
                missed_branches.append(line)
    missed_lines = sorted(line for (_, line), hit in lines.items() if not hit)
    return dict(lines=[len(lines) - len(missed_lines), len(lines)], branches=branches, missed_lines=missed_lines,
                missed_branches=sorted(set(missed_branches)))


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def spans(numbers):
    result = []
    for number in numbers:
        if result and number == result[-1][1] + 1:
            result[-1][1] = number
        else:
            result.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in result)


def figure_text(pair):
    return f"{pair[0]:>6}/{pair[1]:<6} {percent(pair):5.1f}%"


# cover points of the top-level tests

def read_cover_file(path):
    # one line per bin: point, bin and hit count, separated by tabs (test plan, section Cover points)
    bins = {}
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        fields = line.split("\t")
        if len(fields) != 3 or not fields[0] or not fields[1] or not fields[2].isdigit():
            raise ReportError(f"{path}:{number}: not a cover point line: {line!r}")
        if (fields[0], fields[1]) in bins:
            raise ReportError(f"{path}:{number}: bin {fields[0]} {fields[1]} given twice")
        bins[(fields[0], fields[1])] = int(fields[2])
    if not bins:
        raise ReportError(f"{path}: no cover points")
    return bins


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-root", default=str(ROOT / "build"))
    parser.add_argument("--tests-exit", type=int, required=True, help="exit code of the coverage run of the suites")
    args = parser.parse_args()
    build_root = Path(args.build_root).resolve()
    output = build_root / "coverage"
    output.mkdir(parents=True, exist_ok=True)
    problems = []
    report = []

    def say(text=""):
        report.append(text)
        print(text)

    runner = load_runner()
    shipped = {}
    for source in runner.read_filelist(SHIPPED_LIST):
        path = Path(source)
        shipped[str(path.relative_to(ROOT))] = path
    units = {name: unit_of(Path(name).name) for name in shipped}

    # data of every suite that make test runs
    suites = [suite for suite in runner.discover() if not suite["slow"]]
    data_files = []
    cover_files = []
    for suite in suites:
        folder = build_root / "cov_verilator" / suite["build_name"]
        for seed in suite["seeds"]:
            data = folder / f"coverage_{suite['name']}_{seed}.dat"
            if data.exists():
                data_files.append(data)
            else:
                problems.append(f"suite {suite['name']} seed {seed}: no coverage data")
            if suite["toplevel"] != TOP_TESTBENCH:
                continue
            results = folder / f"results_{suite['name']}_{seed}.xml"
            if not results.exists():
                problems.append(f"suite {suite['name']} seed {seed}: no results, so its cover points are unknown")
                continue
            for case in ElementTree.parse(results).iter("testcase"):
                cover = folder / f"coverage_{case.get('name')}.tsv"
                if cover.exists():
                    cover_files.append(cover)
                else:
                    problems.append(f"suite {suite['name']} test {case.get('name')}: no cover point file")
    if args.tests_exit != 0:
        problems.append(f"the coverage run of the suites failed (exit {args.tests_exit})")

    # every run's file is read strictly here, before the merge tool sees it
    for data_file in data_files:
        read_points(data_file)

    merged = output / "merged.dat"
    if data_files:
        subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data_files)], check=True,
                       stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--annotate-min", "1", "--annotate", str(output / "annotated"),
                        str(merged)], check=True, stdout=subprocess.DEVNULL)
    points = collect([merged], shipped) if data_files else {}
    exclusions, gaps = read_exclusions(EXCLUSIONS, shipped)
    points = apply_exclusions(points, exclusions)

    say(f"Line and branch coverage of {SHIPPED_LIST}, merged over {len(data_files)} runs of {len(suites)} suites")
    say()
    say(f"{'unit':<12} {'lines':<22} {'branches':<22}")
    by_unit = {}
    by_file = {}
    for key, point in points.items():
        by_unit.setdefault(units[key[0]], {})[key] = point
        by_file.setdefault(key[0], {})[key] = point
    for unit, _ in UNITS:
        result = figures(by_unit.get(unit, {}))
        say(f"{unit:<12} {figure_text(result['lines'])} {figure_text(result['branches'])}")
    whole = {"lines": [0, 0], "branches": [0, 0]}
    for name in shipped:
        result = figures(by_file.get(name, {}))
        for kind in whole:
            whole[kind][0] += result[kind][0]
            whole[kind][1] += result[kind][1]
    say(f"{'design':<12} {figure_text(whole['lines'])} {figure_text(whole['branches'])}")
    say()

    say(f"{'file':<30} {'unit':<12} {'lines':<22} {'branches':<22}")
    details = []
    for name in shipped:
        result = figures(by_file.get(name, {}))
        say(f"{name:<30} {units[name]:<12} {figure_text(result['lines'])} {figure_text(result['branches'])}")
        if result["missed_lines"] or result["missed_branches"]:
            details.append(f"{name}: lines {spans(result['missed_lines']) or 'none'}; "
                           f"branches at {spans(result['missed_branches']) or 'none'}")
    say()
    say("Missed lines, and lines holding a missed branch")
    for text in details:
        say(text)
    say()

    # the simulator counts no hit for an arm that leaves its function by return, even when it runs
    say("Missed arms that end in a return statement")
    for (name, kind, line, column, label), point in sorted(points.items(), key=lambda item: (item[0][0], item[0][2])):
        if label in ARM_LABELS and not point.count:
            text = shipped[name].read_text().splitlines()
            if any(re.search(r"\breturn\b", text[number - 1]) for number in point.lines if number <= len(text)):
                say(f"{name}:{line} {label}")
    say()

    say("Exclusions")
    for rule in exclusions:
        say(f"{rule['file']} {rule['span']}: {rule['points']} points, {rule['reason']}")
        if rule["points"] == 0:
            problems.append(f"{rule['where']}: exclusion of {rule['file']} {rule['span']} matches no point")
        if rule["hit"]:
            problems.append(f"{rule['where']}: {rule['hit']} excluded points of {rule['file']} {rule['span']} were "
                            f"hit, so they are reachable")
    say()

    say("Cover points of the top-level tests")
    hits = {}
    for cover in cover_files:
        for key, count in read_cover_file(cover).items():
            hits[key] = hits.get(key, 0) + count
    for (name, label), count in sorted(hits.items()):
        gap = gaps.get((name, label))
        if count:
            state = "hit"
        elif gap:
            gap["used"] = True
            state = f"known gap, {gap['reason']}"
        else:
            state = "MISSED"
            problems.append(f"cover point {name} bin {label} neither hit nor listed as a known gap")
        say(f"{name} {label}: {state}")
    for (name, label), gap in gaps.items():
        if (name, label) not in hits:
            problems.append(f"{gap['where']}: known gap {name}:{label} is not a bin of any cover point file")
        elif hits[(name, label)]:
            say(f"note: {gap['where']}: known gap {name}:{label} was hit and can leave the list")
    say()

    if percent(whole["lines"]) < LINE_TARGET:
        problems.append(f"line coverage {percent(whole['lines']):.1f}% is below the target of {LINE_TARGET:.0f}%")
    if percent(whole["branches"]) < BRANCH_TARGET:
        problems.append(f"branch coverage {percent(whole['branches']):.1f}% is below the target of "
                        f"{BRANCH_TARGET:.0f}%")
    for problem in problems:
        say(f"FAILED: {problem}")
    say("coverage: " + ("FAIL" if problems else "pass"))
    (output / "report.txt").write_text("\n".join(report) + "\n")
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, subprocess.CalledProcessError, ElementTree.ParseError) as error:
        print(f"FAILED: {error}")
        print("coverage: FAIL")
        sys.exit(1)

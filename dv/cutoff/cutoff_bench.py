import os
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from ysr_model import cutoff
from ysr_model.cutoff import Adapt

INDEX_MASK = 0xFF
WATCHDOG_SLACK = 2000

ENABLES = ["none", "depth", "doppler", "depth_doppler", "floor", "depth_floor", "doppler_floor", "all"]
LO_OUTCOMES = ["lo_bound", "between", "lo_max_passed", "lo_max_none", "fixed"]
HI_OUTCOMES = ["hi_bound", "below"]
ABORTS = ["none", "pass", "scan"]


def enable_name(adapt):
    names = [name for name, on in (("depth", adapt.depth), ("doppler", adapt.doppler), ("floor", adapt.floor)) if on]
    if not names:
        return "none"
    return "all" if len(names) == 3 else "_".join(names)


@CoverPoint("cutoff.unit.enable", xf=lambda case, lo, hi, abort: enable_name(case.adapt), bins=ENABLES)
@CoverPoint("cutoff.unit.lo", xf=lambda case, lo, hi, abort: case.lo_outcome(lo), bins=LO_OUTCOMES)
@CoverPoint("cutoff.unit.hi", xf=lambda case, lo, hi, abort: "hi_bound" if hi == case.hi_bound else "below",
            bins=HI_OUTCOMES)
@CoverPoint("cutoff.unit.abort", xf=lambda case, lo, hi, abort: abort, bins=ABORTS)
@CoverCross("cutoff.unit.enable_x_lo", items=["cutoff.unit.enable", "cutoff.unit.lo"])
def cover_case(case, lo, hi, abort):
    pass


def write_cover_points(test_name):
    lines = []
    for name, item in sorted(coverage_db.items()):
        if not name.startswith("cutoff.unit") or not isinstance(item, (CoverPoint, CoverCross)):
            continue
        for key, hits in item.detailed_coverage.items():
            label = "/".join(str(part) for part in key) if isinstance(key, tuple) else str(key)
            lines.append(f"{name}\t{label}\t{hits}")
    folder = os.environ.get("YSR_BUILD_DIR", os.getcwd())
    Path(folder, f"coverage_{test_name}.tsv").write_text("\n".join(lines) + "\n")


@dataclass
class Case:
    frames: int
    lo_bound: int
    hi_bound: int
    adapt: Adapt
    eig_bits: list
    v_re: np.ndarray
    v_im: np.ndarray
    name: str = ""
    notes: list = field(default_factory=list)

    def ideal_phases(self):
        return cutoff.candidate_phases(self.v_re, self.v_im, self.frames, self.lo_bound, self.adapt.lo_max)

    def lo_outcome(self, lo):
        if not (self.adapt.depth or self.adapt.doppler):
            return "fixed"
        if lo == self.adapt.lo_max:
            phases = self.ideal_phases()
            depth, doppler, _ = cutoff.rank_tests(cutoff.log2_code(self.eig_bits), phases, self.adapt)
            passed = (depth[lo] or not self.adapt.depth) and (doppler[lo] or not self.adapt.doppler)
            return "lo_max_passed" if passed and lo > self.lo_bound else "lo_max_none" if not passed else "lo_bound"
        return "lo_bound" if lo == self.lo_bound else "between"


def vectors_case(values, vectors, lo_bound, hi_bound, adapt, name=""):
    # eigenvalues in rank order (FP32 rounded) and their columns converted to the 16-bit operand
    v_re, v_im = cutoff.vector_16(vectors)
    return Case(len(values), lo_bound, hi_bound, adapt, cutoff.fp32_bits(values).tolist(), v_re, v_im, name)


def scene_case(rng, frames, lo_bound, hi_bound, adapt, name="", **scene):
    ensemble = cutoff.scene(128, frames, rng, **scene)
    values, vectors = cutoff.float64_curve(ensemble)
    return vectors_case(values, vectors, lo_bound, hi_bound, adapt, name)


def random_vectors(rng, frames):
    matrix = rng.standard_normal((frames, frames)) + 1j * rng.standard_normal((frames, frames))
    vectors, _ = np.linalg.qr(matrix)
    return vectors


@dataclass
class Outcome:
    lo: int = None
    hi: int = None
    pass_cycles: int = None
    scan_cycles: int = None
    v_requests: list = field(default_factory=list)
    v_request_cycles: list = field(default_factory=list)
    eig_requests: list = field(default_factory=list)
    eig_request_cycles: list = field(default_factory=list)
    beats: list = field(default_factory=list)
    lasts: list = field(default_factory=list)
    aborted: str = "none"


class Bench:
    def __init__(self, dut, rng, v_latency=3, eig_latency=2):
        self.dut = dut
        self.rng = rng
        self.v_latency = v_latency
        self.eig_latency = eig_latency
        self.case = None
        self.cycle = 0
        self.errors = []
        self.ready_probability = 1.0
        # a latency counts from the cycle of the request to the cycle of its response
        self.v_pipe = deque([None] * v_latency)
        self.eig_pipe = deque([None] * eig_latency)
        self.latencies = {}
        self.outcome = Outcome()
        self.start_cycle = None
        self.pass_done_cycle = None
        self.record_pending = None
        self.held = None
        self.stray_done = 0
        self.start_request = False

    async def reset(self):
        dut = self.dut
        for name in ("cancel", "start", "frames", "lo_bound", "hi_bound", "adapt", "v_rsp_valid", "eig_rsp_valid",
                     "eig_rsp", "record_start", "record_ready"):
            getattr(dut, name).value = 0
        for index in range(2):
            dut.v_rsp[index].value = 0
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(4):
            await FallingEdge(dut.clk)
            for name in ("v_req_valid", "eig_req_valid", "pass_done", "done", "record_valid"):
                if int(getattr(dut, name).value) != 0:
                    self.errors.append(f"{name} high in reset")
        dut.rst_n.value = 1
        cocotb.start_soon(self._clock_loop())

    async def _clock_loop(self):
        # every output is sampled at the falling edge, every input driven there for the next rising edge
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            # start is driven here, so that its cycle and every sampled event share one count
            dut.start.value = 0
            if self.start_request:
                dut.start.value = 1
                self.start_cycle = self.cycle
                self.start_request = False
            self._serve_v()
            self._serve_eig()
            self._watch_events()
            self._record()

    def _serve_v(self):
        dut = self.dut
        response = None
        if int(dut.v_req_valid.value):
            ranks = [int(dut.v_req_rank[index].value) for index in range(2)]
            frame = int(dut.v_req_frame.value)
            self.outcome.v_requests.append((ranks[0], ranks[1], frame))
            self.outcome.v_request_cycles.append(self.cycle)
            response = [self._v_entry(rank, frame) for rank in ranks]
        self.v_pipe.append(response)
        head = self.v_pipe.popleft()
        dut.v_rsp_valid.value = int(head is not None)
        for index in range(2):
            dut.v_rsp[index].value = head[index] if head is not None else self._junk16()

    def _v_entry(self, rank, frame):
        case = self.case
        if case is None or rank >= case.frames or frame >= case.frames:
            return self._junk16()
        re = int(case.v_re[frame, rank]) & 0xFFFF
        im = int(case.v_im[frame, rank]) & 0xFFFF
        return re | im << 16

    def _junk16(self):
        return int(self.rng.integers(0, 1 << 32))

    def _serve_eig(self):
        dut = self.dut
        response = None
        if int(dut.eig_req_valid.value):
            rank = int(dut.eig_req_rank.value)
            self.outcome.eig_requests.append(rank)
            self.outcome.eig_request_cycles.append(self.cycle)
            case = self.case
            response = case.eig_bits[rank] if case is not None and rank < case.frames else self._junk16()
        self.eig_pipe.append(response)
        head = self.eig_pipe.popleft()
        dut.eig_rsp_valid.value = int(head is not None)
        dut.eig_rsp.value = head if head is not None else self._junk16()

    def _watch_events(self):
        dut = self.dut
        if int(dut.pass_done.value):
            if self.start_cycle is None or self.pass_done_cycle is not None:
                self.errors.append(f"cycle {self.cycle}: pass_done without a pass in progress")
            else:
                self.pass_done_cycle = self.cycle
                self.outcome.pass_cycles = self.cycle - self.start_cycle
        if int(dut.done.value):
            if self.pass_done_cycle is None or self.outcome.lo is not None:
                self.errors.append(f"cycle {self.cycle}: done without a scan in progress")
                self.stray_done += 1
            else:
                self.outcome.scan_cycles = self.cycle - self.pass_done_cycle
                self.outcome.lo = int(dut.lo.value)
                self.outcome.hi = int(dut.hi.value)

    def _record(self):
        dut = self.dut
        dut.record_start.value = 0
        if self.record_pending is not None:
            if self.record_pending == 0:
                dut.record_start.value = 1
            self.record_pending -= 1
            if self.record_pending < 0:
                self.record_pending = None
        valid = int(dut.record_valid.value)
        if self.held is not None:
            if not valid:
                self.errors.append(f"cycle {self.cycle}: record_valid fell before its beat was taken")
            elif (int(dut.record_data.value), int(dut.record_last.value)) != self.held:
                self.errors.append(f"cycle {self.cycle}: record beat changed while waiting for ready")
        ready = bool(self.rng.random() < self.ready_probability)
        dut.record_ready.value = int(ready)
        self.held = None
        if valid:
            beat = (int(dut.record_data.value), int(dut.record_last.value))
            if ready:
                self.outcome.beats.append(beat[0])
                self.outcome.lasts.append(beat[1])
            else:
                self.held = beat

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def run(self, case, cancel_in=None, cancel_at=0, record=True, ready_probability=1.0, record_gap=None):
        # one job of the unit; cancel_in is "pass" or "scan", cancel_at the cycle within that phase
        dut = self.dut
        await FallingEdge(dut.clk)
        self.case = case
        self.outcome = Outcome()
        self.pass_done_cycle = None
        self.ready_probability = ready_probability
        dut.frames.value = case.frames
        dut.lo_bound.value = case.lo_bound
        dut.hi_bound.value = case.hi_bound
        dut.adapt.value = case.adapt.packed()
        self.start_cycle = None
        self.start_request = True
        while self.start_cycle is None:
            await FallingEdge(dut.clk)

        limit = cutoff.pass_cycles(case.frames, case.lo_bound, case.adapt.lo_max) + case.frames + WATCHDOG_SLACK
        phase_start = self.start_cycle
        while self.outcome.lo is None:
            if cancel_in == "pass" and self.pass_done_cycle is None and self.cycle - phase_start >= cancel_at:
                return await self._cancel("pass")
            if cancel_in == "scan" and self.pass_done_cycle is not None and \
                    self.cycle - self.pass_done_cycle >= cancel_at:
                return await self._cancel("scan")
            if self.cycle - self.start_cycle > limit:
                self.errors.append(f"{case.name}: no done within {limit} cycles (watchdog)")
                return self.outcome
            await FallingEdge(dut.clk)
        if not record:
            return self.outcome

        beats = cutoff.record_beats(case.frames)
        gap = int(self.rng.integers(0, 6)) if record_gap is None else record_gap
        self.record_pending = gap
        deadline = self.cycle + gap + 400 + int(beats / max(ready_probability, 0.05)) * 16
        while not self.outcome.lasts or not self.outcome.lasts[-1]:
            if self.cycle > deadline:
                self.errors.append(f"{case.name}: {len(self.outcome.beats)} of {beats} record beats and no last by "
                                   f"the watchdog")
                # a cancel returns the unit to idle, so that the next case can start
                dut.cancel.value = 1
                await FallingEdge(dut.clk)
                dut.cancel.value = 0
                break
            await FallingEdge(dut.clk)
        await self.cycles(8)
        if len(self.outcome.beats) > beats:
            self.errors.append(f"{case.name}: {len(self.outcome.beats)} record beats, expected {beats}")
        return self.outcome

    async def _cancel(self, phase):
        dut = self.dut
        dut.cancel.value = 1
        cancel_cycle = self.cycle
        await FallingEdge(dut.clk)
        dut.cancel.value = 0
        v_count = len(self.outcome.v_requests)
        eig_count = len(self.outcome.eig_requests)
        await self.cycles(60)
        self.outcome.aborted = phase
        # the request registered in the cancel cycle's edge may still show; nothing after it
        if len(self.outcome.v_requests) > v_count or len(self.outcome.eig_requests) > eig_count:
            self.errors.append(f"{self.case.name}: requests after the cancel in the {phase} (cycle {cancel_cycle})")
        if self.outcome.lo is not None or (phase == "pass" and self.pass_done_cycle is not None):
            self.errors.append(f"{self.case.name}: done or pass_done after the cancel in the {phase}")
        self.case = None
        self.start_cycle = None
        return self.outcome

    def check(self, case, outcome, cycles=True):
        # everything the specification fixes for one completed job
        problems = []
        name = case.name or f"N={case.frames}"
        expected_requests = cutoff.pass_requests(case.frames, case.lo_bound, case.adapt.lo_max)
        seen = [(first, second if second_expected is not None else None, frame)
                for (first, second, frame), (_, second_expected, _) in zip(outcome.v_requests, expected_requests)]
        if len(outcome.v_requests) != len(expected_requests) or seen != expected_requests:
            problems.append(f"{name}: pass requests {outcome.v_requests[:6]}... ({len(outcome.v_requests)}), "
                            f"expected {expected_requests[:6]}... ({len(expected_requests)})")
        # lambda_0 and lambda_{N-1} are read during the pass for the floor, then every rank in the scan
        early = [rank for rank, cycle in zip(outcome.eig_requests, outcome.eig_request_cycles)
                 if self.pass_done_cycle is None or cycle <= self.pass_done_cycle]
        scan = [(rank, cycle) for rank, cycle in zip(outcome.eig_requests, outcome.eig_request_cycles)
                if self.pass_done_cycle is not None and cycle > self.pass_done_cycle]
        if early != [0, case.frames - 1]:
            problems.append(f"{name}: eigenvalue requests during the pass {early[:8]}, expected [0, N - 1]")
        if [rank for rank, _ in scan] != list(range(case.frames)):
            problems.append(f"{name}: scan requests {[rank for rank, _ in scan][:8]}... ({len(scan)})")
        for label, request_cycles in (("pass", outcome.v_request_cycles), ("scan", [cycle for _, cycle in scan])):
            if request_cycles and request_cycles[-1] - request_cycles[0] != len(request_cycles) - 1:
                problems.append(f"{name}: {label} requests not one per cycle")

        ideal = case.ideal_phases()
        data = cutoff.beats_to_record(outcome.beats)
        record = cutoff.parse_record(data)
        problems += [f"{name}: record: {problem}" for problem in record.problems]
        if len(outcome.beats) != cutoff.record_beats(case.frames):
            problems.append(f"{name}: {len(outcome.beats)} record beats, expected {cutoff.record_beats(case.frames)}")
        if outcome.lasts and (outcome.lasts[-1] != 1 or any(outcome.lasts[:-1])):
            problems.append(f"{name}: record last on beats {[k for k, last in enumerate(outcome.lasts) if last]}")
        if record.frames == case.frames and not record.problems:
            if (record.lo, record.hi) != (outcome.lo, outcome.hi):
                problems.append(f"{name}: record lo, hi {record.lo}, {record.hi}, ports {outcome.lo}, {outcome.hi}")
            if record.eig_bits != [int(bits) & 0xFFFFFFFF for bits in case.eig_bits]:
                problems.append(f"{name}: record eigenvalues differ from those served")
            for rank, (phase, expected) in enumerate(zip(record.phases, ideal)):
                inside = case.lo_bound <= rank <= case.adapt.lo_max
                r_re, r_im = cutoff.lag_one_column(case.v_re[:case.frames, [rank]], case.v_im[:case.frames, [rank]])
                r_zero = inside and r_re[0] == 0 and r_im[0] == 0
                if not inside or r_zero:
                    if phase != expected:
                        problems.append(f"{name}: rank {rank} phase {phase}, expected exactly {expected}")
                elif cutoff.phase_distance(phase, expected) > cutoff.PHASE_TOLERANCE:
                    problems.append(f"{name}: rank {rank} phase {phase}, ideal {expected}")
            decision = cutoff.decide(record.eig_bits, record.phases, case.frames, case.lo_bound, case.hi_bound,
                                     case.adapt)
            if decision != (outcome.lo, outcome.hi):
                problems.append(f"{name}: lo, hi {outcome.lo}, {outcome.hi}; decision on the record {decision}")
            exact = data == cutoff.build_record(outcome.lo, outcome.hi, case.frames, case.eig_bits, record.phases)
            if not exact:
                problems.append(f"{name}: record bytes differ from the model's layout")
        candidates = cutoff.decide_candidates(case.eig_bits, ideal, case.frames, case.lo_bound, case.hi_bound,
                                              case.adapt)
        if (outcome.lo, outcome.hi) not in candidates:
            problems.append(f"{name}: lo, hi {outcome.lo}, {outcome.hi} not among {sorted(candidates)}")
        if cycles and outcome.pass_cycles is not None:
            self.latencies.setdefault("pass", set()).add(
                outcome.pass_cycles - cutoff.pass_cycles(case.frames, case.lo_bound, case.adapt.lo_max)
                - self.v_latency)
            self.latencies.setdefault("scan", set()).add(outcome.scan_cycles - case.frames - self.eig_latency)
            # the first V request, the two floor reads and the first scan request, counted from start
            marks = (outcome.v_request_cycles[:1], outcome.eig_request_cycles[:2], [cycle for _, cycle in scan][:1])
            self.latencies.setdefault("marks", set()).add(
                (tuple(cycle - self.start_cycle for cycle in marks[0] + marks[1]),
                 marks[2][0] - self.pass_done_cycle if marks[2] else None))
        cover_case(case, outcome.lo, outcome.hi, outcome.aborted)
        self.errors += problems
        return problems

    def finish(self, test_name):
        write_cover_points(test_name)
        if self.errors:
            for problem in self.errors[:30]:
                self.dut._log.error(problem)
            raise AssertionError(f"{len(self.errors)} problems, first: {self.errors[0]}")

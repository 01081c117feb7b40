import hashlib
import json
import os
import struct

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from pyuvm import ConfigDB, uvm_component, uvm_env, uvm_test

from cycle_watchdog import WatchedTest, own_expected
import jacobi_ref

MASK48 = (1 << 48) - 1
WATCHDOG_CYCLES = 3_000_000
# data of a request driven in cycle t is present in cycle t + 4, seen after the next edge
STORE_READ_LATENCY = 4
# a write driven in cycle t reaches its bank in cycle t + 2, and the solver must not start before
STORE_WRITE_LATENCY = 2
DEFAULT_TOLERANCE = 0x33D6BF95
HOLD_INPUTS = ["hold_request", "hold_release", "hold_continue", "save_ready", "start_resume", "start_state",
               "restore_valid", "restore_data"]


def fp32(value):
    return struct.unpack("<I", struct.pack("<f", np.float32(value)))[0]


def from_fp32(bits):
    return float(struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0])


def complex_from_word(word):
    return from_fp32(word & 0xFFFFFFFF) + 1j * from_fp32((word >> 32) & 0xFFFFFFFF)


class EigenBench:
    """Drives the Gram, job and projection ports of ysr_eigensolver."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.clock_started = False

    async def start(self):
        """Clock once, then reset with every input idle."""
        dut = self.dut
        if not self.clock_started:
            # a falling reset edge before the first clock edge, so that the reset copy of the store flags does not
            # start from its random initial state
            dut.rst_n.value = 1
            await Timer(1, unit="ns")
            dut.rst_n.value = 0
            await Timer(1, unit="ns")
            cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
            cocotb.start_soon(self._count())
            self.clock_started = True
        for name in ["start_valid", "kill", "g_rd_valid", "g_wr_valid", "p_rd_valid", "p_diag_valid"]:
            getattr(dut, name).value = 0
        for name in HOLD_INPUTS:
            if hasattr(dut, name):
                getattr(dut, name).value = 0
        for name in ["start_size", "start_threshold", "start_tolerance", "start_sweep_limit", "g_rd_row", "g_rd_col",
                     "g_wr_row", "g_wr_col", "g_wr_mask", "p_rd_row", "p_rd_row_b", "p_rd_col_a", "p_rd_col_b",
                     "p_diag_index"]:
            getattr(dut, name).value = 0
        dut.g_wr_data[0].value = 0
        dut.g_wr_data[1].value = 0
        dut.rst_n.value = 0
        for _ in range(5):
            await FallingEdge(dut.clk)
            assert int(dut.start_ready.value) == 0, "start_ready high in reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk)

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def load_gram(self, g_re, g_im, size):
        dut = self.dut
        for row in range(0, size, 2):
            for col in range(row, size):
                words = []
                for offset in range(2):
                    i = row + offset
                    if i < size:
                        words.append(((g_im[i][col] & MASK48) << 48) | (g_re[i][col] & MASK48))
                    else:
                        words.append(0)
                dut.g_wr_valid.value = 1
                dut.g_wr_row.value = row
                dut.g_wr_col.value = col
                dut.g_wr_mask.value = 3 if row + 1 < size else 1
                dut.g_wr_data[0].value = words[0]
                dut.g_wr_data[1].value = words[1]
                await FallingEdge(dut.clk)
        dut.g_wr_valid.value = 0
        for _ in range(STORE_WRITE_LATENCY):
            await FallingEdge(dut.clk)

    async def read_gram(self, requests):
        """Back-to-back reads; the words of each request are checked at exactly the port latency."""
        dut = self.dut
        lag = STORE_READ_LATENCY - 1
        words = []
        for index in range(len(requests) + lag):
            if index < len(requests):
                dut.g_rd_valid.value = 1
                dut.g_rd_row.value = requests[index][0]
                dut.g_rd_col.value = requests[index][1]
            else:
                dut.g_rd_valid.value = 0
            await RisingEdge(dut.clk)
            await ReadOnly()
            if index >= lag:
                words.append([int(dut.g_rd_data[half].value) for half in range(2)])
            await FallingEdge(dut.clk)
        dut.g_rd_valid.value = 0
        return words

    async def start_job(self, size, threshold, tolerance, sweep_limit):
        """Starts one job and returns the cycle of its start handshake's falling edge."""
        dut = self.dut
        dut.start_size.value = size
        dut.start_threshold.value = fp32(threshold)
        dut.start_tolerance.value = tolerance if isinstance(tolerance, int) else fp32(tolerance)
        dut.start_sweep_limit.value = sweep_limit
        dut.start_valid.value = 1
        while not int(dut.start_ready.value):
            await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.start_valid.value = 0
        return self.cycle

    async def run(self, size, threshold=0.0, tolerance=DEFAULT_TOLERANCE, sweep_limit=8, kill_after=None):
        dut = self.dut
        begin = await self.start_job(size, threshold, tolerance, sweep_limit)
        result = {}
        while True:
            dut.kill.value = int(kill_after is not None and self.cycle - begin == kill_after)
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.done.value):
                result = dict(kind="done", sweeps=int(dut.done_sweeps.value), offdiag=int(dut.done_offdiag.value))
            elif int(dut.stopped.value):
                result = dict(kind="stopped")
            if result:
                result["cycles"] = self.cycle - begin
                result["stat_cycles"] = int(dut.stat_cycles.value)
                result["steps"] = int(dut.stat_steps.value)
                result["skips"] = int(dut.stat_skips.value)
                result["equal"] = int(dut.stat_equal.value)
                break
            assert self.cycle - begin < WATCHDOG_CYCLES, "watchdog: no done within the cycle limit"
            await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.kill.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        assert int(dut.busy.value) == 0
        return result

    async def endings(self, size, tolerance=DEFAULT_TOLERANCE, sweep_limit=8, kill_at=None, after=8):
        """Runs one job with a one-cycle kill driven in cycle kill_at of it. Returns every done, stopped and held
        pulse as (kind, cycle) up to `after` cycles past both the first pulse and the kill, and the sweeps and
        off-diagonal of the first done."""
        dut = self.dut
        begin = await self.start_job(size, 0.0, tolerance, sweep_limit)
        pulses = []
        result = None
        until = None
        while until is None or self.cycle - begin < until:
            dut.kill.value = int(self.cycle - begin == kill_at)
            await RisingEdge(dut.clk)
            await ReadOnly()
            for kind in ("done", "stopped", "held"):
                if int(getattr(dut, kind).value):
                    pulses.append((kind, self.cycle - begin))
            if result is None and int(dut.done.value):
                result = dict(sweeps=int(dut.done_sweeps.value), offdiag=int(dut.done_offdiag.value))
            if pulses and until is None:
                until = max(pulses[0][1], -1 if kill_at is None else kill_at + 1) + after
            assert self.cycle - begin < WATCHDOG_CYCLES, "watchdog: no ending within the cycle limit"
            await FallingEdge(dut.clk)
        dut.kill.value = 0
        assert int(dut.busy.value) == 0, "busy after the job ended"
        return pulses, result

    async def read_results(self, size):
        dut = self.dut
        diag = []
        lag = STORE_READ_LATENCY - 1
        for index in range(size + lag):
            if index < size:
                dut.p_diag_valid.value = 1
                dut.p_diag_index.value = index
            else:
                dut.p_diag_valid.value = 0
            await RisingEdge(dut.clk)
            await ReadOnly()
            if index >= lag:
                diag.append(from_fp32(int(dut.p_diag.value)))
            await FallingEdge(dut.clk)
        dut.p_diag_valid.value = 0
        vectors = np.zeros((size, size), dtype=complex)
        copies = np.zeros((size, size), dtype=complex)
        requests = [(t, k) for t in range(size) for k in range(size)]
        for index in range(len(requests) + lag):
            if index < len(requests):
                t, k = requests[index]
                dut.p_rd_valid.value = 1
                dut.p_rd_row.value = t
                dut.p_rd_row_b.value = t
                dut.p_rd_col_a.value = k
                dut.p_rd_col_b.value = (k + 1) % size
            else:
                dut.p_rd_valid.value = 0
            await RisingEdge(dut.clk)
            await ReadOnly()
            if index >= lag:
                t, k = requests[index - lag]
                vectors[t, k] = complex_from_word(int(dut.p_rd_a.value))
                copies[t, (k + 1) % size] = complex_from_word(int(dut.p_rd_b.value))
            await FallingEdge(dut.clk)
        dut.p_rd_valid.value = 0
        if not np.array_equal(vectors, copies):
            bad = np.argwhere(vectors != copies)
            self.dut._log.error("copy mismatch at %s: %s vs %s", bad[:4].tolist(), vectors[tuple(bad[0])],
                                copies[tuple(bad[0])])
        assert np.array_equal(vectors, copies), "second projection read differs from the first"
        return np.array(diag), vectors


SOLVER_STATE_FIELDS = ["equal", "skips", "steps", "stop_level", "skip_level", "trace"]
# the state value of the first step of a sweep in ysr_jacobi_pkg::state_e
STATE_STEP = 5


def unpack_state(value):
    fields = {name: (value >> (32 * index)) & 0xFFFFFFFF for index, name in enumerate(SOLVER_STATE_FIELDS)}
    fields["sweeps"] = (value >> 192) & 0x1F
    return fields


def pack_state(fields):
    value = fields["sweeps"] << 192
    for index, name in enumerate(SOLVER_STATE_FIELDS):
        value |= (fields[name] & 0xFFFFFFFF) << (32 * index)
    return value


class HeldBench(EigenBench):
    """Adds the hold, save and restore ports: one job, cycle by cycle, with its holds, saves and restore."""

    def solver_sweeps(self):
        return int(self.dut.u_eigen.u_jacobi.sweeps.value)

    async def job(self, size, threshold=0.0, tolerance=DEFAULT_TOLERANCE, sweep_limit=8, hold=None,
                  on_hold="release", beats_before=0, save_ready=None, resume=None, restore_valid=None,
                  kill_in_restore=None):
        """Runs one job to done, stopped or a release. hold(sweeps) gives hold_request from the solver's sweep
        count, on_hold is release, continue or kill (the last two after beats_before beats), resume is
        (state fields, block beats)."""
        dut = self.dut
        hold = hold or (lambda sweeps: False)
        save_ready = save_ready or (lambda cycle: True)
        restore_valid = restore_valid or (lambda cycle: True)
        dut.start_size.value = size
        dut.start_threshold.value = fp32(threshold)
        dut.start_tolerance.value = tolerance if isinstance(tolerance, int) else fp32(tolerance)
        dut.start_sweep_limit.value = sweep_limit
        dut.start_resume.value = int(resume is not None)
        dut.start_state.value = pack_state(resume[0]) if resume is not None else 0
        restore_beats = resume[1] if resume is not None else []
        dut.start_valid.value = 1
        while not int(dut.start_ready.value):
            await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.start_valid.value = 0
        dut.start_resume.value = 0
        begin = self.cycle - 1
        result = dict(holds=[], image=[], save_cycles=[])
        restored = 0
        held_at = None
        taken = 0
        pulse = None
        while True:
            cycle = self.cycle - begin
            assert cycle < WATCHDOG_CYCLES, "watchdog: the job did not end within the cycle limit"
            for name in ("hold_release", "hold_continue", "kill", "save_ready", "restore_valid"):
                getattr(dut, name).value = 0
            if int(dut.done.value):
                result.update(kind="done", sweeps=int(dut.done_sweeps.value), offdiag=int(dut.done_offdiag.value))
                break
            if int(dut.stopped.value):
                result["kind"] = "stopped"
                break
            if resume is not None and "first_step" not in result and int(dut.u_eigen.u_jacobi.state.value) == STATE_STEP:
                result["first_step"] = cycle
            if int(dut.held.value):
                held_at = cycle
                taken = 0
                result["holds"].append(unpack_state(int(dut.held_state.value)))
                result["image"] = []
            if pulse == "release":
                # the solver has left the held state with the release of the cycle before
                result["kind"] = "held"
                break
            if held_at is not None:
                last_taken = False
                if on_hold in ("continue", "kill") and taken >= beats_before:
                    getattr(dut, "hold_continue" if on_hold == "continue" else "kill").value = 1
                    held_at = None
                elif pulse == "release_next":
                    dut.hold_release.value = 1
                    pulse = "release"
                elif save_ready(cycle):
                    dut.save_ready.value = 1
                    if int(dut.save_valid.value):
                        result["image"].append(int(dut.save_data.value))
                        taken += 1
                        last_taken = bool(int(dut.save_last.value))
                if last_taken:
                    result["save_cycles"].append(cycle + 1 - held_at)
                    if on_hold == "release":
                        pulse = "release_next"
                    else:
                        held_at = None
            if restored < len(restore_beats):
                if kill_in_restore is not None and restored >= kill_in_restore:
                    dut.kill.value = 1
                elif restore_valid(cycle):
                    dut.restore_valid.value = 1
                    dut.restore_data.value = restore_beats[restored]
                    if int(dut.restore_ready.value):
                        restored += 1
                        if restored == len(restore_beats):
                            result["restore_cycles"] = cycle + 1
            dut.hold_request.value = int(bool(hold(self.solver_sweeps())))
            await FallingEdge(dut.clk)
        result["restored"] = restored
        result["cycles"] = self.cycle - begin
        result["stat_cycles"] = int(dut.stat_cycles.value)
        result["steps"] = int(dut.stat_steps.value)
        result["skips"] = int(dut.stat_skips.value)
        result["equal"] = int(dut.stat_equal.value)
        for name in HOLD_INPUTS + ["kill"]:
            getattr(dut, name).value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        assert int(dut.busy.value) == 0
        return result

    async def read_store(self, size):
        """Raw FP32 words of A through the Gram port and of V through the projection port, by store position.
        Valid only while the store's reversal flag is clear, which holds from reset until a job ends."""
        dut = self.dut
        padded = size + (size % 2)
        requests = [(row, col) for row in range(0, padded, 2) for col in range(padded)]
        answers = await self.read_gram(requests)
        a_words = [[0] * padded for _ in range(padded)]
        for (row, col), words in zip(requests, answers):
            for offset in range(2):
                a_words[row + offset][col] = words[offset] & (2 ** 64 - 1)
        v_words = [[0] * padded for _ in range(padded)]
        lag = STORE_READ_LATENCY - 1
        positions = [(t, k) for t in range(padded) for k in range(padded)]
        for index in range(len(positions) + lag):
            if index < len(positions):
                t, k = positions[index]
                dut.p_rd_valid.value = 1
                dut.p_rd_row.value = t
                dut.p_rd_row_b.value = t
                dut.p_rd_col_a.value = k
                dut.p_rd_col_b.value = k
            else:
                dut.p_rd_valid.value = 0
            await RisingEdge(dut.clk)
            await ReadOnly()
            if index >= lag:
                t, k = positions[index - lag]
                v_words[t][k] = int(dut.p_rd_a.value)
            await FallingEdge(dut.clk)
        dut.p_rd_valid.value = 0
        return a_words, v_words


def check_decomposition(dut, matrix, diag, vectors, sweeps, offdiag):
    size = matrix.shape[0]
    padded = size + (size % 2)
    values, _, singular = jacobi_ref.eigen_reference(matrix)
    norm = float(singular[0]) if size else 0.0
    trace = float(np.real(np.trace(matrix)))
    roundoff = jacobi_ref.SWEEP_FACTOR * max(sweeps, 1) * padded * jacobi_ref.UNIT_ROUNDOFF
    # Gershgorin: what is left off the diagonal moves an eigenvalue by at most the row sum
    residual_allowance = padded * offdiag

    orthogonality = float(np.abs(vectors.conj().T @ vectors - np.eye(size)).max())
    if os.environ.get("JACOBI_DUMP"):
        dut._log.info("V =\n%s\ndiag = %s", np.array2string(vectors, precision=3, max_line_width=250), diag)
    eigen_error = float(np.abs(np.sort(diag) - np.sort(values)).max())
    trace_error = abs(float(np.sum(diag)) - trace)
    residual = float(np.abs(matrix @ vectors - vectors * diag[None, :]).max()) if size else 0.0
    dut._log.info("size %d sweeps %d: orthogonality %.3g, eigenvalue error %.3g of %.3g, trace error %.3g, "
                  "residual %.3g (roundoff bound %.3g)", size, sweeps, orthogonality, eigen_error, norm,
                  trace_error, residual, roundoff)
    assert orthogonality <= roundoff, f"V not orthonormal: {orthogonality} > {roundoff}"
    assert eigen_error <= roundoff * norm + residual_allowance, f"eigenvalue error {eigen_error}"
    assert trace_error <= roundoff * trace + 1e-30, f"trace not preserved: {trace_error}"
    assert residual <= roundoff * norm * 2 + residual_allowance + 1e-30, f"residual {residual}"
    # singular values of the Hermitian Gram matrix are its eigenvalues
    assert np.allclose(np.sort(np.abs(values))[::-1], singular, rtol=1e-9, atol=1e-6 * max(norm, 1.0))


def record(name, size, result):
    folder = os.environ.get("JACOBI_RECORD_DIR")
    if not folder:
        return
    with open(os.path.join(folder, "jacobi_cycles.jsonl"), "a") as handle:
        handle.write(json.dumps(dict(test=name, size=size, **result)) + "\n")


class EigenAgent(uvm_component):
    """Owns the port driver of the eigensolver."""

    def build_phase(self):
        self.bench = EigenBench(ConfigDB().get(self, "", "DUT"))


class Scoreboard(uvm_component):
    """Checks results against float64 references and records cycle counts."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.checked = 0

    def decomposition(self, matrix, diag, vectors, sweeps, offdiag):
        check_decomposition(self.dut, matrix, diag, vectors, sweeps, offdiag)
        self.checked += 1


class JacobiEnv(uvm_env):
    def build_phase(self):
        self.agent = EigenAgent("agent", self)
        self.scoreboard = Scoreboard("scoreboard", self)


class JacobiTest(WatchedTest, uvm_test):
    """Base test: one clock and reset, then the scenario of the subclass."""

    seed = 1

    def build_phase(self):
        self.dut = cocotb.top
        ConfigDB().set(None, "*", "DUT", self.dut)
        self.env = JacobiEnv("env", self)
        self.rng = np.random.default_rng(self.seed)

    def watchdog_expected(self):
        # the figures differ with the rotation lanes of the build; a test without one keeps only the limit of
        # each solve
        expected = own_expected(self)
        if expected is None:
            return None
        return expected[int(self.dut.rot_lanes.value) if hasattr(self.dut, "rot_lanes") else 16]

    @property
    def bench(self):
        return self.env.agent.bench

    async def run_phase(self):
        self.raise_objection()
        await self.bench.start()
        await self.scenario()
        assert self.env.scoreboard.checked > 0 or self.checks_own_results, "no result was checked"
        self.drop_objection()

    checks_own_results = False

    async def scenario(self):
        raise NotImplementedError

    async def solve_case(self, size, kind, pixels=64, threshold=0.0, tolerance=DEFAULT_TOLERANCE, sweep_limit=8,
                         name="case"):
        dut = self.dut
        bench = self.bench
        await bench.start()
        re, im = jacobi_ref.ensemble(self.rng, pixels, size, kind)
        g_re, g_im = jacobi_ref.gram(re, im)
        matrix = jacobi_ref.as_complex(g_re, g_im)
        await bench.load_gram(g_re, g_im, size)
        result = await bench.run(size, threshold=threshold, tolerance=tolerance, sweep_limit=sweep_limit)
        assert result["kind"] == "done"
        diag, vectors = await bench.read_results(size)
        tolerance_value = from_fp32(tolerance) if isinstance(tolerance, int) else float(np.float32(tolerance))
        offdiag = from_fp32(result["offdiag"])
        self.env.scoreboard.decomposition(matrix, diag, vectors, result["sweeps"], offdiag)
        trace = float(np.real(np.trace(matrix)))
        assert 1 <= result["sweeps"] <= sweep_limit
        if result["sweeps"] < sweep_limit:
            assert offdiag == 0.0 or offdiag < tolerance_value * trace * (1 + 1e-6), "stopped above the tolerance"
        padded = size + (size % 2)
        assert result["steps"] == result["sweeps"] * padded
        per_sweep = result["stat_cycles"] / result["sweeps"]
        dut._log.info("%s: %d sweeps, %d skips, %d equal-diagonal rotations, %d cycles, %.0f per sweep, "
                      "%.1f per step, off-diagonal %.3g", name, result["sweeps"], result["skips"], result["equal"],
                      result["stat_cycles"], per_sweep, per_sweep / padded, offdiag)
        # the digest of the results lets runs of two builds be compared bit for bit
        words = np.concatenate([diag.astype(np.float32).view(np.uint32),
                                vectors.astype(np.complex64).view(np.uint32).ravel()])
        lanes = int(dut.rot_lanes.value) if hasattr(dut, "rot_lanes") else 16
        record(name, size, dict(result, lanes=lanes, digest=hashlib.sha256(words.tobytes()).hexdigest()[:16]))
        return matrix, result


class HeldAgent(EigenAgent):
    def build_phase(self):
        self.bench = HeldBench(ConfigDB().get(self, "", "DUT"))


class HeldEnv(JacobiEnv):
    def build_phase(self):
        self.agent = HeldAgent("agent", self)
        self.scoreboard = Scoreboard("scoreboard", self)

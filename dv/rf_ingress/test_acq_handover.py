import random
from collections import deque
from dataclasses import dataclass

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge
from pyuvm import uvm_test

from bitpack import pack, pack_array
from cycle_watchdog import WatchedTest

CONTEXTS = 8
RING_COUNT_BITS = 10
ACQ_FIELDS = [("channels", 8), ("samples", 10), ("cols", 9), ("rows", 9), ("angles", 5),
              ("grid_x0", 16), ("grid_z0", 16), ("grid_dx", 5), ("grid_dz", 5), ("elem_x0", 16),
              ("elem_pitch", 8), ("fnum", 8), ("demod_step", 16), ("sum_shift", 3), ("out_shift", 4)]
ACQ_BITS = sum(width for _, width in ACQ_FIELDS)
FIRE_TIMEOUT = 24


@dataclass
class Record:
    ctx: int
    angle: int
    empty: int
    since: int


class HandoverBench:
    """Scheduler and ingress joined as in the top, with a delay generator that takes tokens at random.

    A firing is work of its context from its fire handshake, and an empty issue record from the cycle it is
    presented, until the delay generator takes its token. In every such cycle the OR of the two busy outputs
    must be set for that context.
    """

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.cfg = [dict(channels=16, samples=64, cols=8, rows=8, angles=1) for _ in range(CONTEXTS)]
        self.weights = [1] * CONTEXTS
        self.quantum = 64
        self.ring_frames = [1000] * CONTEXTS
        self.run = [0] * CONTEXTS
        self.dead = [0] * CONTEXTS
        self.run_set_pending = [0] * CONTEXTS
        self.fire_rate = 1.0
        self.token_rate = 1.0
        self.grants = []
        self.issues = []
        self.in_flight = deque()
        self.gaps = []
        self.checked = [0] * CONTEXTS

    def drive_static(self):
        dut = self.dut
        dut.acq_cfg.value = pack_array([pack(ACQ_FIELDS, cfg) for cfg in self.cfg], ACQ_BITS)
        dut.weight.value = pack_array(self.weights, 8)
        dut.quantum.value = self.quantum
        dut.ring_frames.value = pack_array(self.ring_frames, RING_COUNT_BITS)
        dut.run.value = pack_array(self.run, 1)
        dut.dead.value = pack_array(self.dead, 1)
        dut.fire_timeout.value = FIRE_TIMEOUT

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.run_set.value = 0
        dut.fire_ready.value = 0
        dut.token_ready.value = 0
        self.drive_static()
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def start(self, contexts):
        for context in contexts:
            self.run[context] = 1
            self.run_set_pending[context] = 1

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        # ready for the edge that ends this cycle
        fire_ready = int(self.rng.random() < self.fire_rate)
        token_ready = int(self.rng.random() < self.token_rate)
        dut.fire_ready.value = fire_ready
        dut.token_ready.value = token_ready

        # handshakes of this cycle
        if int(dut.fire_valid.value) and fire_ready:
            grant = Record(int(dut.fire_ctx.value), int(dut.fire_angle.value), 0, self.cycle)
            self.grants.append(grant)
            self.in_flight.append(grant)
        if int(dut.issue_valid.value):
            word = int(dut.issue.value)
            ctx, angle, empty = (word >> 9) & 7, (word >> 5) & 15, (word >> 2) & 1
            self.issues.append(Record(ctx, angle, empty, self.cycle))
            if empty:
                self.in_flight.append(Record(ctx, angle, 1, self.cycle))
        taken = None
        if int(dut.token_valid.value) and token_ready:
            word = int(dut.token.value)
            taken = ((word >> 10) & 7, (word >> 6) & 15)

        # records between the two units
        busy = int(dut.sched_busy.value) | int(dut.ingress_busy.value)
        for record in {r.ctx for r in self.in_flight}:
            self.checked[record] += 1
            if not busy >> record & 1:
                self.gaps.append((self.cycle, record))
        if taken is not None:
            if not self.in_flight:
                raise AssertionError(f"cycle {self.cycle}: token {taken} with no firing or record in flight")
            oldest = self.in_flight.popleft()
            if (oldest.ctx, oldest.angle) != taken:
                raise AssertionError(f"cycle {self.cycle}: token {taken}, oldest in flight {oldest}")

        # inputs for the next edge
        run_set = pack_array(self.run_set_pending, 1)
        self.run_set_pending = [0] * CONTEXTS
        dut.run_set.value = run_set
        self.drive_static()

    async def run_cycles(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, predicate, limit):
        for _ in range(limit):
            await self.step()
            if predicate():
                return
        raise AssertionError(f"condition not reached within {limit} cycles")

    def check(self):
        assert not self.gaps, (f"{len(self.gaps)} cycles with a record in flight and neither unit busy, "
                               f"first at cycle {self.gaps[0][0]} for context {self.gaps[0][1]}")


class HandoverTest(WatchedTest, uvm_test):
    seed_offset = 0

    async def run_phase(self):
        self.raise_objection()
        dut = cocotb.top
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
        bench = HandoverBench(dut, random.Random(cocotb.RANDOM_SEED + self.seed_offset))
        await bench.reset()
        await self.scenario(dut, bench)
        self.drop_objection()


@pyuvm.test()
class RunClearedDuringNeighbourGroup(HandoverTest):
    """Groups of eight angles and of one angle take turns; run of the one-angle context is cleared while the
    other's group is granted, and its admitted group is granted after it."""

    expected_cycles = 970
    seed_offset = 21

    async def scenario(self, dut, bench):
        wide, narrow = 2, 5
        bench.cfg[wide].update(angles=8)
        bench.weights[wide] = 8
        bench.quantum = 64
        bench.fire_rate = 0.8
        bench.token_rate = 0.6
        bench.start([wide, narrow])
        await bench.run_until(lambda: sum(g.ctx == narrow for g in bench.grants) >= 6, 1000)

        # clear in the middle of a wide group
        await bench.run_until(lambda: bench.grants[-1].ctx == wide and bench.grants[-1].angle == 3, 200)
        bench.run[narrow] = 0
        clear_cycle = bench.cycle
        await bench.run_cycles(400)

        late = [g for g in bench.grants if g.ctx == narrow and g.since > clear_cycle]
        assert late, "the admitted group of the cleared context was not granted after the clear"
        assert not [r for r in bench.in_flight if r.ctx == narrow], bench.in_flight
        assert bench.checked[narrow] > 0
        bench.check()


@pyuvm.test()
class KilledAdmittedGroup(HandoverTest):
    """A context is killed with a group admitted behind a four-angle group of a neighbour; its admitted angles
    leave as empty issue records and its run is cleared a few cycles later."""

    expected_cycles = 620
    seed_offset = 22

    async def scenario(self, dut, bench):
        neighbour, victim = 1, 6
        bench.cfg[neighbour].update(angles=4)
        bench.weights[neighbour] = 4
        bench.quantum = 64
        bench.fire_rate = 0.7
        bench.token_rate = 0.5
        bench.start([neighbour, victim])
        await bench.run_until(lambda: sum(g.ctx == victim for g in bench.grants) >= 4, 1000)

        await bench.run_until(lambda: bench.grants[-1].ctx == neighbour and bench.grants[-1].angle == 1, 200)
        bench.dead[victim] = 1
        kill_cycle = bench.cycle
        await bench.run_cycles(5)
        bench.run[victim] = 0
        await bench.run_cycles(400)

        empty = [r for r in bench.issues if r.ctx == victim and r.empty and r.since > kill_cycle]
        assert empty, "no empty issue record for the killed context's admitted group"
        assert not [r for r in bench.in_flight if r.ctx == victim], bench.in_flight
        after_kill = [cycle for cycle, context in bench.gaps if context == victim and cycle > kill_cycle]
        assert not after_kill, (f"{len(after_kill)} cycles after the kill with a record of the killed context in "
                                f"flight and neither unit busy, first at cycle {after_kill[0]}")
        bench.check()


@pyuvm.test()
class RandomTurns(HandoverTest):
    """Four contexts of random group sizes, with random run clears and kills and slow token intake."""

    expected_cycles = 2_250
    seed_offset = 23

    async def scenario(self, dut, bench):
        rng = bench.rng
        contexts = rng.sample(range(CONTEXTS), 4)
        for context in contexts:
            bench.cfg[context].update(angles=rng.choice([1, 2, 3, 4, 8]))
            bench.weights[context] = rng.choice([1, 2, 4, 8])
        bench.quantum = 64
        bench.fire_rate = 0.7
        bench.token_rate = 0.4
        bench.start(contexts)

        # each context stopped once, by a run clear or by a kill and a run clear, since its ring frames never
        # come back here
        for context in rng.sample(contexts, len(contexts)):
            await bench.run_cycles(rng.randint(150, 600))
            if rng.random() < 0.5:
                bench.dead[context] = 1
                await bench.run_cycles(rng.randint(1, 8))
            bench.run[context] = 0
        await bench.run_cycles(600)
        assert not bench.in_flight, bench.in_flight
        assert sum(r.empty for r in bench.issues) + len(bench.grants) > 50
        bench.check()

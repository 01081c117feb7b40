import math
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cocotbext.axi import AxiStreamFrame

from scene import ContextSetup, default_acq
from tb import CLOCK_NS, TopTest
from ysr_model import acq, memory

START_LIMIT = 300
SWITCH_LIMIT = 64
BUSY_TARGET = 0.90
SHARE_TOLERANCE = 0.05
DRR_VISIT_CYCLES = 4
RF_SLOTS = 3
CONTEXTS = 8


def small_acq(cols, rows, angles, channels=16, samples=96):
    cfg = default_acq(channels=channels, samples=samples, cols=cols, rows=rows)
    cfg.angles = (cfg.angles + [acq.AngleEntry(600, -20, 0)])[:angles]
    cfg.grid_x0 = -cfg.grid_dx * cols // 2
    return cfg


def looped(setup):
    # the last descriptor of each program branches back to the first block, so long runs never end a program
    for program in (setup.ring_program, setup.image_program):
        address, count = program.blocks[-1]
        last = address + memory.DESCRIPTOR_BYTES * (count - 1)
        descriptor = memory.Descriptor.from_bytes(program.image[last])
        descriptor.branch = program.command_pointer
        program.image[last] = descriptor.to_bytes()
    return setup


def steady_setup(ctx, cfg, frames, hop, ring_frames, sweeps, weight_acq=1, weight_svd=1, tolerance=None):
    buffers = math.ceil(ring_frames / 2)
    setup = ContextSetup(ctx, cfg, frames=frames, hop=hop, lo=1, hi=frames, ring_frames=ring_frames,
                         ring_buffers=buffers, frames_per_buffer=2, ring_block=8, image_buffers=8, image_block=4,
                         image_irq=False, sweeps=sweeps, weight_acq=weight_acq, weight_svd=weight_svd)
    if tolerance is not None:
        setup.tolerance = tolerance
    return looped(setup)


def group_cost(setup):
    return setup.pixels * setup.acq.angle_count


def drr_wait_bound(ctx, setups, quantum):
    # groups admitted ahead of ctx, each taking its cost in cycles plus the switch allowance
    cost = {c: group_cost(s) for c, s in setups.items()}
    quanta = {c: quantum * s.weight_acq for c, s in setups.items()}
    rounds = math.ceil(cost[ctx] / quanta[ctx])
    per_visit = {c: (quanta[c] + cost[c] - 1) // cost[c] for c in setups}
    ahead = sum(per_visit[c] * (cost[c] + SWITCH_LIMIT) for c in setups if c != ctx)
    largest_group = max(cost.values())
    largest_firing = max(s.pixels for s in setups.values())
    return (rounds * (ahead + DRR_VISIT_CYCLES * CONTEXTS) + 2 * (largest_group + SWITCH_LIMIT)
            + RF_SLOTS * largest_firing)


@dataclass
class Snapshot:
    cycles: int = 0
    bf_busy: int = 0
    svd_busy: int = 0
    contexts: dict = field(default_factory=dict)


CONTEXT_COUNTERS = ("PIXEL_FIRINGS", "SVD_CYCLES", "JOBS_DONE", "FRAMES_WRITTEN", "FRAMES_DROPPED",
                    "FIRINGS_LOST", "PACKETS_DISCARDED", "GROUP_WAIT_MAX", "IMAGES_WRITTEN", "GROUPS_DONE")


async def snapshot(host, contexts, names=CONTEXT_COUNTERS):
    # busy counters first and CYCLES last, so the ratio errs low by the read time
    taken = Snapshot()
    taken.bf_busy = await host.read_global("BF_BUSY")
    taken.svd_busy = await host.read_global("SVD_BUSY")
    for ctx in contexts:
        taken.contexts[ctx] = {name: await host.read_context(ctx, name) for name in names}
    taken.cycles = await host.read_global("CYCLES")
    return taken


def shares(values, weights):
    total = sum(values.values())
    weight_total = sum(weights.values())
    result = {}
    for ctx, value in values.items():
        expected = weights[ctx] / weight_total
        seen = value / total if total else 0.0
        result[ctx] = (seen, expected, seen / expected - 1.0)
    return result


class StreamStall:
    # pauses the stream source after a set number of beats of one TUSER and keeps it paused
    def __init__(self, dut, source, user, beats, armed):
        self.dut = dut
        self.source = source
        self.user = user
        self.beats = beats
        self.armed = armed
        self.seen = 0
        self.stall_cycle = None
        self.cycle = 0

    def start(self):
        cocotb.start_soon(self._watch())

    async def _watch(self):
        # sampled mid-cycle, so the pause is in place before the source looks at it on the next edge
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.stall_cycle is not None or not self.armed():
                continue
            if int(dut.s_axis_rf_tvalid.value) and int(dut.s_axis_rf_tready.value) \
                    and int(dut.s_axis_rf_tuser.value) == self.user:
                self.seen += 1
                if self.seen >= self.beats:
                    self.source.pause = True
                    self.stall_cycle = self.cycle

    def release(self):
        self.source.pause = False

    def arm(self, user, armed):
        # watch for the next packet to stop, after an earlier stall has been released
        self.user = user
        self.armed = armed
        self.seen = 0
        self.stall_cycle = None


class Flood:
    # unsolicited packets queued on the board's stream between its own packets
    def __init__(self, dut, source, users, every, rng):
        self.dut = dut
        self.source = source
        self.users = users
        self.every = every
        self.rng = rng
        self.sent = {}
        self.running = True

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        turn = 0
        while self.running:
            await ClockCycles(self.dut.clk, self.every)
            if not self.running:
                break
            user = self.users[turn % len(self.users)]
            turn += 1
            beats = self.rng.randint(1, 12)
            data = bytes(self.rng.getrandbits(8) for _ in range(64 * beats))
            await self.source.send(AxiStreamFrame(tdata=data, tuser=[user] * beats))
            ctx = user >> 4
            self.sent[ctx] = self.sent.get(ctx, 0) + 1


def user_of(ctx, angle):
    return acq.rf_user(ctx, angle)


class TargetTest(TopTest):
    seed = 41

    async def run_phase(self):
        self.raise_objection()
        try:
            # rst_n falls before the first clock edge, so asynchronous reset flops leave their random start values
            self.dut.rst_n.value = 1
            await Timer(1, unit="ns")
            self._idle_inputs()
            await Timer(1, unit="ns")
            cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
            await self.reset()
            self.board.start()
            self.memory.start()
            cocotb.start_soon(self._watchdog())
            await self.scenario()
        finally:
            self.drop_objection()

    def build_phase(self):
        super().build_phase()
        self.figures = []

    def record(self, text):
        self.figures.append(text)
        self.logger.info(text)

    async def start_all(self, setups):
        for setup in setups:
            self.add_context(setup)
            await self.host.program(setup)
        for setup in setups:
            await self.host.run(setup.ctx)

    async def clear_counters(self):
        await self.host.write_global("COUNTER_CLEAR", 1)

    def groups_granted(self, ctx):
        return len([g for g in self.board.grants if g.ctx == ctx and g.angle == 0])

    async def wait_grants(self, count, what, cycles):
        async def enough():
            return len(self.board.grants) >= count

        await self.wait_for(enough, what, cycles, step=256)

    def check_start_latency(self, first=0, limit=START_LIMIT):
        late = [g for g in self.board.grants[first:] if g.start_cycle >= 0 and g.start_cycle - g.cycle > limit]
        if late:
            worst = max(g.start_cycle - g.cycle for g in late)
            self.errors.append(f"board started {len(late)} firings more than {limit} cycles after their grant "
                               f"(worst {worst}), so the measurement condition was not met")

    def check_wait_bound(self, seen, setups, quantum, contexts=None):
        for ctx in setups:
            bound = drr_wait_bound(ctx, setups, quantum)
            wait = seen.contexts[ctx]["GROUP_WAIT_MAX"]
            self.record(f"context {ctx} GROUP_WAIT_MAX {wait} cycles, bound {bound}")
            if wait > bound and (contexts is None or ctx in contexts):
                self.errors.append(f"context {ctx} GROUP_WAIT_MAX {wait} above the round robin bound {bound}")

    def check_clean(self, seen, names=("FRAMES_DROPPED", "FIRINGS_LOST", "PACKETS_DISCARDED"), contexts=None):
        for ctx, values in seen.contexts.items():
            if contexts is not None and ctx not in contexts:
                self.record(f"context {ctx} " + ", ".join(f"{name} {values[name]}" for name in names))
                continue
            for name in names:
                if values[name]:
                    self.errors.append(f"context {ctx} {name} = {values[name]} in the measurement window")

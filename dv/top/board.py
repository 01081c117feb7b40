import logging
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource
from pyuvm import uvm_component

from ysr_model import acq

START_LIMIT = 300


@dataclass
class Grant:
    ctx: int
    angle: int
    cycle: int
    group: int
    number: int
    fault: str = ""
    start_cycle: int = -1
    end_cycle: int = -1
    sent_beats: int = 0
    offered: int = -1


@dataclass
class FaultPlan:
    # firing faults chosen per grant, and unsolicited packets
    rate: float = 0.0
    kinds: tuple = ("short", "overlong", "misorder")
    contexts: tuple = ()
    flood_every: int = 0
    flood_user: int = -1
    fixed: dict = field(default_factory=dict)


class Board(uvm_component):
    # receive board sequencer: answers the fire port, then sends each firing's packet in grant order
    def __init__(self, name, parent, dut, clock):
        super().__init__(name, parent)
        self.dut = dut
        self.clock = clock
        self.scenes = {}
        self.plan = FaultPlan()
        self.rng = random.Random(1)
        self.max_start_delay = 40
        self.ready_probability = 1.0
        self.stop_after = {}
        # with stop_together the grants stop once every limited context has its groups, so that a context
        # that fires ahead does not starve the others of theirs
        self.stop_together = False
        self.stopped = set()
        self.hold = False
        self.grants = []
        self.pending = []
        self.groups = {}
        self.angle_expected = {}
        self.log_errors = []
        self.cycle = 0
        self.packets_sent = 0
        self.floods_sent = {}
        self.source = None
        self.tasks = []
        self.epoch = 0
        self.fire_timeout = 0x10000
        self.history = []
        self.beats = []
        self.beat_history = []
        self.offer_cycle = -1

    def build_phase(self):
        bus = AxiStreamBus.from_prefix(self.dut, "s_axis_rf")
        self.source = AxiStreamSource(bus, self.clock, self.dut.rst_n, reset_active_level=False)
        self.source.log.setLevel(logging.WARNING)

    def start(self):
        self.tasks = [cocotb.start_soon(self._fire()), cocotb.start_soon(self._send())]

    def reset_state(self, clear_history=False):
        self.epoch += 1
        self.pending.clear()
        self.angle_expected.clear()
        self.hold = False
        self.stopped.clear()
        self.offer_cycle = -1
        if clear_history:
            self.history.extend(self.grants)
            self.grants = []
            self.groups.clear()
            self.beat_history.append(self.beats)
            self.beats = []

    def configs(self, ctx):
        return self.scenes[ctx].setup.acq

    async def _fire(self):
        # one task counts cycles, watches the stream and answers the fire port, so that grants and beats share
        # one cycle number; values are sampled right after the edge and ready is driven for the next cycle
        dut = self.dut
        dut.fire_ready.value = 0
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1
            if not int(dut.rst_n.value):
                if str(dut.fire_valid.value) != "0":
                    self.log_errors.append(f"fire_valid not low in reset at cycle {self.cycle}")
                dut.fire_ready.value = 0
                self.offer_cycle = -1
                continue
            if int(dut.s_axis_rf_tvalid.value) and int(dut.s_axis_rf_tready.value):
                self.beats.append((self.cycle, int(dut.s_axis_rf_tuser.value), int(dut.s_axis_rf_tlast.value)))
            if int(dut.fire_valid.value):
                if self.offer_cycle < 0:
                    self.offer_cycle = self.cycle
                if int(dut.fire_ready.value):
                    self._grant(int(dut.fire_ctx.value), int(dut.fire_angle.value))
                    self.offer_cycle = -1
            ready = not self.hold and self.rng.random() < self.ready_probability
            dut.fire_ready.value = int(ready)

    def _grant(self, ctx, angle):
        scene = self.scenes.get(ctx)
        if scene is None:
            self.log_errors.append(f"grant for unprogrammed context {ctx}")
            return
        angles = scene.setup.acq.angle_count
        if angle >= angles:
            self.log_errors.append(f"context {ctx} granted angle {angle} of {angles}")
            self.grants.append(Grant(ctx, angle, self.cycle, self.groups.get(ctx, 0), len(self.grants),
                                     "invalid", offered=self.offer_cycle))
            return
        expected = self.angle_expected.get(ctx, 0)
        if angle != expected and angle != 0:
            self.log_errors.append(f"context {ctx} granted angle {angle}, expected {expected}")
        if angle == 0:
            self.groups[ctx] = self.groups.get(ctx, -1) + 1
        self.angle_expected[ctx] = (angle + 1) % angles
        group = self.groups.get(ctx, 0)
        grant = Grant(ctx, angle, self.cycle, group, len(self.grants), offered=self.offer_cycle)
        grant.fault = self._choose_fault(grant)
        self.grants.append(grant)
        self.pending.append(grant)
        limit = self.stop_after.get(ctx)
        if limit is not None and group + 1 >= limit and angle == angles - 1:
            self.stopped.add(ctx)
            if not self.stop_together or self.stopped >= set(self.stop_after):
                self.hold = True

    def _choose_fault(self, grant):
        if (grant.ctx, grant.group, grant.angle) in self.plan.fixed:
            return self.plan.fixed[(grant.ctx, grant.group, grant.angle)]
        if self.plan.rate and grant.ctx in self.plan.contexts and self.rng.random() < self.plan.rate:
            return self.rng.choice(self.plan.kinds)
        return ""

    async def _send(self):
        while True:
            await RisingEdge(self.clock)
            if not int(self.dut.rst_n.value) or not self.pending:
                continue
            grant = self.pending.pop(0)
            epoch = self.epoch
            delay = self.rng.randint(0, self.max_start_delay)
            while self.cycle < grant.cycle + delay:
                await RisingEdge(self.clock)
            if epoch != self.epoch:
                continue
            if self.plan.flood_every and self.plan.flood_user >= 0 and grant.number % self.plan.flood_every == 0:
                await self._flood(grant)
            if grant.fault in ("skip", "invalid"):
                continue
            frame = self._packet(grant)
            grant.start_cycle = self.cycle
            await self.source.send(frame)
            await self.source.wait()
            grant.end_cycle = self.cycle
            grant.sent_beats = len(frame.tdata) // 64
            self.packets_sent += 1

    def _packet(self, grant):
        cfg = self.configs(grant.ctx)
        beats = acq.rf_beats(self.scenes[grant.ctx].rf(grant.group, grant.angle), cfg)
        user = acq.rf_user(grant.ctx, grant.angle)
        users = [user] * len(beats)
        if grant.fault == "short":
            beats = beats[:max(1, len(beats) - 1 - self.rng.randint(0, len(beats) // 2))]
            users = users[:len(beats)]
        elif grant.fault == "overlong":
            extra = self.rng.randint(1, 8)
            beats = beats + beats[:extra]
            users = users + [user] * extra
        elif grant.fault == "misorder":
            angles = cfg.angle_count
            users = [acq.rf_user(grant.ctx, (grant.angle + 1) % max(angles, 2))] * len(beats)
        data = b"".join(beat.to_bytes(64, "little") for beat in beats)
        return AxiStreamFrame(tdata=data, tuser=users)

    async def _flood(self, grant):
        ctx = self.plan.flood_user >> 4
        self.floods_sent[ctx] = self.floods_sent.get(ctx, 0) + 1
        beats = self.rng.randint(1, 16)
        data = bytes(self.rng.getrandbits(8) for _ in range(64 * beats))
        await self.source.send(AxiStreamFrame(tdata=data, tuser=self.plan.flood_user))
        await self.source.wait()

    def broken_group(self, ctx, group):
        return any(g.fault for g in self.grants if g.ctx == ctx and g.group == group)

    def complete_groups(self, ctx):
        angles = self.configs(ctx).angle_count
        counts = {}
        for grant in self.grants:
            if grant.ctx == ctx and grant.end_cycle >= 0 and not grant.fault:
                counts[grant.group] = counts.get(grant.group, 0) + 1
        return [group for group, count in sorted(counts.items()) if count == angles]

    def start_latencies(self):
        return [g.start_cycle - g.cycle for g in self.grants if g.start_cycle >= 0]

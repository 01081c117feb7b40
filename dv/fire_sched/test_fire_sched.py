import random
from dataclasses import dataclass

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from pyuvm import ConfigDB, uvm_analysis_port, uvm_component, uvm_env, uvm_subscriber, uvm_test

from bitpack import pack, pack_array, unpack_array
from cycle_watchdog import WatchedTest

CONTEXTS = 8
SLOTS = 3
RING_PORTS = 3
ACQ_FIELDS = [("channels", 8), ("samples", 10), ("cols", 9), ("rows", 9), ("angles", 5),
              ("grid_x0", 16), ("grid_z0", 16), ("grid_dx", 5), ("grid_dz", 5), ("elem_x0", 16),
              ("elem_pitch", 8), ("fnum", 8), ("demod_step", 16), ("sum_shift", 3), ("out_shift", 4)]
ACQ_BITS = sum(width for _, width in ACQ_FIELDS)
RING_COUNT_BITS = 10
RING_RECORD_BITS = 3 + RING_COUNT_BITS


@dataclass
class Issue:
    ctx: int
    angle: int
    first: int
    last: int
    empty: int
    slot: int
    cycle: int


def decode_issue(word, cycle):
    return Issue(ctx=(word >> 9) & 7, angle=(word >> 5) & 15, first=(word >> 4) & 1,
                 last=(word >> 3) & 1, empty=(word >> 2) & 1, slot=word & 3, cycle=cycle)


def drr_order(weights, quantum, costs, active, start, groups):
    """Deficit round robin with every active context backlogged, from pointer start."""
    deficit = [0] * CONTEXTS
    pointer = start
    order = []
    while len(order) < groups:
        context = pointer
        if active[context]:
            deficit[context] += weights[context] * quantum
            while deficit[context] >= costs[context] and len(order) < groups:
                order.append(context)
                deficit[context] -= costs[context]
        else:
            deficit[context] = 0
        pointer = (pointer + 1) % CONTEXTS
    return order


class GroupChecker(uvm_subscriber):
    """Issue records must form whole groups: angles in order, first and last flags, no interleaving."""

    def build_phase(self):
        self.angles_of = None
        self.clear()

    def clear(self):
        self.groups = []
        self.current = None
        self.errors = []

    def write(self, issue):
        group = self.current
        if issue.first:
            if group is not None:
                self.errors.append(f"group of {group['ctx']} not closed before {issue}")
            group = dict(ctx=issue.ctx, angles=[], empty=[], start=issue.cycle)
            self.current = group
        elif group is None or group["ctx"] != issue.ctx:
            self.errors.append(f"issue {issue} outside its group")
            return
        expected_angle = len(group["angles"])
        if issue.angle != expected_angle:
            self.errors.append(f"angle {issue.angle} where {expected_angle} was due")
        group["angles"].append(issue.angle)
        group["empty"].append(issue.empty)
        final = issue.angle == self.angles_of(issue.ctx) - 1
        if issue.last != int(final):
            self.errors.append(f"last flag wrong on {issue}")
        if issue.last:
            group["end"] = issue.cycle
            self.groups.append(group)
            self.current = None


class Bench(uvm_component):
    """Cycle loop at the falling edge: outputs are read, the board and the release ports respond."""

    def build_phase(self):
        self.issue_port = uvm_analysis_port("issue_port", self)
        self.setup(ConfigDB().get(self, "", "DUT"), ConfigDB().get(self, "", "RNG"))

    def setup(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.cfg = [dict(channels=16, samples=64, cols=16, rows=16, angles=1) for _ in range(CONTEXTS)]
        self.weights = [1] * CONTEXTS
        self.quantum = 4096
        self.ring_frames = [8] * CONTEXTS
        self.run = [0] * CONTEXTS
        self.dead = [0] * CONTEXTS
        self.run_set_pending = [0] * CONTEXTS
        self.fire_rate = 1.0
        self.release_delay = (1, 4)
        self.ring_delay = (1, 3)
        self.ring_hold = [False] * CONTEXTS
        self.slot_hold = False
        self.issue_ready_rate = 1.0
        self.issues = []
        self.grants = []
        self.served = [0] * CONTEXTS
        self.held_slots = {}
        self.slot_releases = []
        self.ring_releases = []
        self.ring_waiting = [0] * CONTEXTS
        self.admitted = [0] * CONTEXTS
        self.errors = []
        self.offer_seen = None

    def pixels(self, context):
        return self.cfg[context]["cols"] * self.cfg[context]["rows"]

    def drive_static(self):
        dut = self.dut
        dut.acq_cfg.value = pack_array([pack(ACQ_FIELDS, cfg) for cfg in self.cfg], ACQ_BITS)
        dut.weight.value = pack_array(self.weights, 8)
        dut.quantum.value = self.quantum
        dut.ring_frames.value = pack_array(self.ring_frames, RING_COUNT_BITS)
        dut.run.value = pack_array(self.run, 1)
        dut.dead.value = pack_array(self.dead, 1)

    def idle_inputs(self):
        dut = self.dut
        dut.run_set.value = 0
        dut.counter_clear.value = 0
        dut.fire_ready.value = 0
        dut.issue_ready.value = 0
        dut.ingress_slot_release.value = 0
        dut.bf_slot_release_valid.value = 0
        dut.bf_slot_release_slot.value = 0
        dut.ring_release_valid.value = 0
        dut.ring_release.value = 0
        self.drive_static()

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        self.idle_inputs()
        await ClockCycles(self.dut.clk, cycles)
        assert int(self.dut.fire_valid.value) == 0
        assert int(self.dut.issue_valid.value) == 0
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def start_contexts(self, contexts):
        for context in contexts:
            self.run[context] = 1
            self.run_set_pending[context] = 1

    @property
    def groups(self):
        return self.checker.groups

    @groups.setter
    def groups(self, value):
        self.checker.groups = value

    def record_issue(self, issue):
        self.issues.append(issue)
        self.issue_port.write(issue)
        if self.checker.errors:
            self.errors += [f"cycle {self.cycle}: {error}" for error in self.checker.errors]
            self.checker.errors = []
        if not issue.empty:
            if issue.slot in self.held_slots:
                self.errors.append(f"cycle {self.cycle}: slot {issue.slot} issued while held")
            self.held_slots[issue.slot] = self.cycle
            if not self.slot_hold:
                delay = self.rng.randint(*self.release_delay)
                self.slot_releases.append([self.cycle + delay, issue.slot])
        if issue.last:
            if not self.ring_hold[issue.ctx]:
                self.ring_releases.append([self.cycle + self.rng.randint(*self.ring_delay), issue.ctx])
            else:
                self.ring_waiting[issue.ctx] += 1

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        # outputs of the last edge
        if int(dut.issue_valid.value):
            self.record_issue(decode_issue(int(dut.issue.value), self.cycle))
        if int(dut.served_valid.value):
            context = int(dut.served_ctx.value)
            if int(dut.served_pixels.value) != self.pixels(context):
                self.errors.append(f"cycle {self.cycle}: served amount {int(dut.served_pixels.value)}")
            self.served[context] += int(dut.served_pixels.value)
        fire_valid = int(dut.fire_valid.value)
        in_flight = len(self.held_slots) + fire_valid
        if in_flight > SLOTS:
            self.errors.append(f"cycle {self.cycle}: {in_flight} firings hold slots")

        # receive board
        ready = int(self.rng.random() < self.fire_rate)
        dut.fire_ready.value = ready
        if fire_valid and ready:
            word = int(dut.fire.value)
            self.grants.append(((word >> 4) & 7, word & 15, self.cycle))
        dut.issue_ready.value = int(self.rng.random() < self.issue_ready_rate)

        # slot credits back, split over the two ports
        mask = 0
        bf_valid = 0
        bf_slot = 0
        due = [entry for entry in self.slot_releases if entry[0] <= self.cycle]
        for entry in due:
            slot = entry[1]
            use_bf = self.rng.random() < 0.5
            if use_bf and not bf_valid:
                bf_valid, bf_slot = 1, slot
            elif not (mask >> slot) & 1:
                mask |= 1 << slot
            else:
                continue
            self.slot_releases.remove(entry)
            del self.held_slots[slot]
        dut.ingress_slot_release.value = mask
        dut.bf_slot_release_valid.value = bf_valid
        dut.bf_slot_release_slot.value = bf_slot

        # ring frames back, one per port
        valid = 0
        records = []
        for port in range(RING_PORTS):
            due = [entry for entry in self.ring_releases if entry[0] <= self.cycle]
            if due and self.rng.random() < 0.7:
                entry = due[0]
                self.ring_releases.remove(entry)
                valid |= 1 << port
                records.append((entry[1] << RING_COUNT_BITS) | 1)
            else:
                records.append(0)
        dut.ring_release_valid.value = valid
        dut.ring_release.value = pack_array(records, RING_RECORD_BITS)

        # run set pulses
        pulses = 0
        for context in range(CONTEXTS):
            if self.run_set_pending[context]:
                pulses |= 1 << context
                self.run_set_pending[context] = 0
        dut.run_set.value = pulses
        self.drive_static()

    async def run_cycles(self, cycles):
        for _ in range(cycles):
            await self.step()
        assert not self.errors, self.errors[:5]

    async def run_until_groups(self, groups, limit):
        for _ in range(limit):
            await self.step()
            if len(self.groups) >= groups:
                break
        assert not self.errors, self.errors[:5]
        assert len(self.groups) >= groups, f"only {len(self.groups)} groups in {limit} cycles"


class SchedEnv(uvm_env):
    def build_phase(self):
        self.bench = Bench("bench", self)
        self.checker = GroupChecker("checker", self)

    def connect_phase(self):
        self.bench.issue_port.connect(self.checker.analysis_export)
        self.bench.checker = self.checker
        self.checker.angles_of = lambda ctx: self.bench.cfg[ctx]["angles"]


class SchedTest(WatchedTest, uvm_test):
    seed_offset = 0

    def build_phase(self):
        dut = cocotb.top
        ConfigDB().set(None, "*", "DUT", dut)
        ConfigDB().set(None, "*", "RNG", random.Random(cocotb.RANDOM_SEED + self.seed_offset))
        self.env = SchedEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        dut = cocotb.top
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
        await self.env.bench.reset()
        await self.scenario(dut, self.env.bench)
        self.drop_objection()


@pyuvm.test()
class DrrShares(SchedTest):
    """Weights 1:2:4:8 over many groups: exact deficit round robin order and shares within 5%."""

    expected_cycles = 6_800
    seed_offset = 0

    async def scenario(self, dut, bench):
        rng = bench.rng
        shapes = [(16, 16, 3), (8, 8, 2), (16, 8, 1), (24, 16, 3)]
        rng.shuffle(shapes)
        contexts = rng.sample(range(CONTEXTS), 4)
        weights = [1, 2, 4, 8]
        for context, (cols, rows, angles), weight in zip(contexts, shapes, weights):
            bench.cfg[context].update(cols=cols, rows=rows, angles=angles)
            bench.weights[context] = weight
            bench.ring_frames[context] = 1000
        bench.quantum = 256
        bench.fire_rate = 0.8
        bench.drive_static()
        await ClockCycles(dut.clk, 3)
        bench.start_contexts(contexts)
        run_cycle = bench.cycle
        groups = 1500
        await bench.run_until_groups(groups, 60000)

        observed = [group["ctx"] for group in bench.groups[:groups]]
        costs = [bench.pixels(c) * bench.cfg[c]["angles"] for c in range(CONTEXTS)]
        active = [int(c in contexts) for c in range(CONTEXTS)]
        matches = [start for start in range(CONTEXTS)
                   if drr_order(bench.weights, bench.quantum, costs, active, start, groups) == observed]
        assert matches, f"group order differs from deficit round robin: {observed[:20]}"

        served = [0] * CONTEXTS
        for group in bench.groups[:groups]:
            served[group["ctx"]] += costs[group["ctx"]]
        total = sum(served)
        for context, weight in zip(contexts, weights):
            share = served[context] / total
            target = weight / sum(weights)
            dut._log.info(f"context {context} weight {weight}: share {share:.4f} target {target:.4f}")
            assert abs(share / target - 1) <= 0.05, f"context {context} share {share:.4f} vs {target:.4f}"

        assert sum(bench.served) >= total
        # an admission precedes its group's first issue by at most one group's grant time
        lead = max(group["end"] - group["start"] for group in bench.groups) + 8
        for context in contexts:
            assert abs(bench.served[context] - served[context]) <= costs[context]
            wait = unpack_array(int(dut.wait_max.value), 32, CONTEXTS)[context]
            starts = [run_cycle] + [group["start"] for group in bench.groups if group["ctx"] == context]
            longest = max(b - a for a, b in zip(starts, starts[1:])) + lead
            assert 0 < wait <= longest, f"context {context} wait {wait} beyond {longest}"


@pyuvm.test()
class DrrOrderWideQuantum(SchedTest):
    """Random weights and a QUANTUM that uses all 24 bits, or one far below the group cost."""

    expected_cycles = 3_780
    seed_offset = 7

    async def scenario(self, dut, bench):
        rng = bench.rng
        contexts = rng.sample(range(CONTEXTS), 5)
        for context in contexts:
            bench.cfg[context].update(cols=8 * rng.randint(1, 4), rows=rng.randint(8, 40),
                                      angles=rng.randint(1, 16))
            bench.weights[context] = rng.randint(1, 255)
            bench.ring_frames[context] = 1000
        costs = [bench.pixels(c) * bench.cfg[c]["angles"] for c in range(CONTEXTS)]
        active = [int(c in contexts) for c in range(CONTEXTS)]
        for quantum, groups in [(rng.randint(1 << 12, (1 << 24) - 1), 150), (rng.randint(3, 9), 12)]:
            bench.quantum = quantum
            bench.drive_static()
            await ClockCycles(dut.clk, 4)
            bench.groups = []
            bench.start_contexts(contexts)
            await bench.run_until_groups(groups, 400000)
            observed = [group["ctx"] for group in bench.groups[:groups]]
            assert any(drr_order(bench.weights, quantum, costs, active, start, groups) == observed
                       for start in range(CONTEXTS)), f"quantum {quantum}: order {observed[:20]}"
            # stop, let the groups finish, give the ring frames back
            bench.run = [0] * CONTEXTS
            bench.drive_static()
            await bench.run_cycles(400)
            assert int(dut.busy.value) == 0


@pyuvm.test()
class SlotCreditsOnce(SchedTest):
    """Random and long slot holds: never more than three firings own slots, each slot returned once."""

    expected_cycles = 6_810
    seed_offset = 1

    async def scenario(self, dut, bench):
        contexts = [0, 3, 5]
        for context in contexts:
            bench.cfg[context].update(angles=bench.rng.randint(1, 5), cols=8, rows=8)
            bench.ring_frames[context] = 1000
        bench.quantum = 64
        bench.drive_static()
        bench.start_contexts(contexts)
        for delays in [(1, 3), (20, 80), (1, 40), (0, 1)]:
            bench.release_delay = delays
            await bench.run_cycles(1500)
        # stop returning credits: exactly three grants, then nothing
        bench.slot_hold = True
        await bench.run_cycles(200)
        count = len(bench.grants)
        await bench.run_cycles(300)
        assert len(bench.grants) == count
        assert len(bench.held_slots) + int(dut.fire_valid.value) == SLOTS
        bench.slot_hold = False
        for slot in list(bench.held_slots):
            bench.slot_releases.append([bench.cycle + 1, slot])
        await bench.run_cycles(300)
        assert len(bench.grants) > count + 20


@pyuvm.test()
class RingFullOwnContext(SchedTest):
    """A context whose ring is full waits; the others keep their grants; freed frames admit it again."""

    expected_cycles = 4_010
    seed_offset = 2

    async def scenario(self, dut, bench):
        held, others = 2, [4, 6]
        for context in [held] + others:
            bench.cfg[context].update(angles=2, cols=8, rows=8)
            bench.ring_frames[context] = 50
        bench.ring_frames[held] = 2
        bench.ring_hold[held] = True
        bench.quantum = 128
        bench.drive_static()
        bench.start_contexts([held] + others)
        await bench.run_cycles(3000)
        per_context = [sum(1 for group in bench.groups if group["ctx"] == c) for c in range(CONTEXTS)]
        assert per_context[held] == 2, per_context
        for context in others:
            assert per_context[context] > 100, per_context
        assert int(dut.busy.value) >> held & 1 == 0

        # two frames back, two more groups
        bench.ring_hold[held] = False
        bench.ring_releases.append([bench.cycle + 1, held])
        bench.ring_releases.append([bench.cycle + 2, held])
        bench.ring_hold[held] = True
        await bench.run_cycles(1000)
        per_context = [sum(1 for group in bench.groups if group["ctx"] == c) for c in range(CONTEXTS)]
        assert per_context[held] == 4, per_context


@pyuvm.test()
class DeadMidGroup(SchedTest):
    """A context that dies part way through its group gets empty issues for the angles left."""

    expected_cycles = 710
    seed_offset = 3

    async def scenario(self, dut, bench):
        victim, other = 2, 7
        bench.cfg[victim].update(angles=6, cols=8, rows=8)
        bench.cfg[other].update(angles=2, cols=8, rows=8)
        bench.ring_frames[victim] = 10
        bench.ring_frames[other] = 100
        bench.drive_static()
        bench.slot_hold = True
        bench.start_contexts([victim])
        await bench.run_cycles(100)
        assert len([i for i in bench.issues if i.ctx == victim]) == SLOTS
        bench.dead[victim] = 1
        bench.start_contexts([other])
        bench.slot_hold = False
        for slot in list(bench.held_slots):
            bench.slot_releases.append([bench.cycle + 3, slot])
        await bench.run_cycles(600)
        victim_issues = [i for i in bench.issues if i.ctx == victim]
        victim_grants = [g for g in bench.grants if g[0] == victim]
        first_group = victim_issues[:6]
        assert [i.angle for i in first_group] == list(range(6))
        assert all(i.empty == 0 for i in first_group[:len(victim_grants)])
        assert all(i.empty == 1 for i in first_group[len(victim_grants):])
        assert len(victim_grants) in (SLOTS, SLOTS + 1)
        # a second admitted group, if any, is all empty
        assert all(i.empty == 1 for i in victim_issues[6:])
        assert len(victim_issues) % 6 == 0
        assert sum(1 for group in bench.groups if group["ctx"] == other) > 20
        assert int(dut.busy.value) >> victim & 1 == 0


@pyuvm.test()
class RunSetReloadsRing(SchedTest):
    """Run set loads the free count from RING_FRAMES."""

    expected_cycles = 860
    seed_offset = 4

    async def scenario(self, dut, bench):
        context = 1
        bench.cfg[context].update(angles=1, cols=8, rows=8)
        bench.ring_frames[context] = 3
        bench.ring_hold[context] = True
        bench.drive_static()
        bench.start_contexts([context])
        await bench.run_cycles(400)
        assert len(bench.groups) == 3
        bench.run[context] = 0
        await bench.run_cycles(20)
        for offset in range(bench.ring_waiting[context]):
            bench.ring_releases.append([bench.cycle + 1 + offset, context])
        bench.ring_waiting[context] = 0
        await bench.run_cycles(30)
        assert len(bench.groups) == 3
        bench.ring_frames[context] = 5
        bench.drive_static()
        await bench.run_cycles(5)
        bench.start_contexts([context])
        await bench.run_cycles(400)
        assert len(bench.groups) == 8


@pyuvm.test()
class ResetMidTraffic(SchedTest):
    """Reset while grants are in flight, then a grant taken in the first cycle after reset."""

    expected_cycles = 370
    seed_offset = 5

    async def scenario(self, dut, bench):
        contexts = [0, 1, 2]
        for context in contexts:
            bench.cfg[context].update(angles=3, cols=8, rows=8)
            bench.ring_frames[context] = 100
        bench.drive_static()
        bench.start_contexts(contexts)
        await bench.run_cycles(150 + bench.rng.randint(0, 50))

        dut.rst_n.value = 0
        bench.idle_inputs()
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        assert int(dut.fire_valid.value) == 0 and int(dut.issue_valid.value) == 0
        assert int(dut.busy.value) == 0
        await ClockCycles(dut.clk, 2)

        fresh = bench
        cfg, ring_frames = bench.cfg, bench.ring_frames
        fresh.setup(dut, bench.rng)
        fresh.checker.clear()
        fresh.cfg, fresh.ring_frames = cfg, ring_frames
        fresh.run = [int(c in contexts) for c in range(CONTEXTS)]
        fresh.run_set_pending = list(fresh.run)
        fresh.drive_static()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.fire_ready.value = 1
        dut.issue_ready.value = 1
        dut.run_set.value = pack_array(fresh.run, 1)
        fresh.run_set_pending = [0] * CONTEXTS
        await fresh.run_until_groups(30, 3000)
        assert fresh.groups[0]["angles"] == [0, 1, 2]


@pyuvm.test()
class IssueBackpressure(SchedTest):
    """Issue ready low holds grants and empty issues; order and counts stay whole."""

    expected_cycles = 1_510
    seed_offset = 6

    async def scenario(self, dut, bench):
        contexts = [3, 4]
        for context in contexts:
            bench.cfg[context].update(angles=4, cols=8, rows=8)
            bench.ring_frames[context] = 200
        bench.issue_ready_rate = 0.3
        bench.drive_static()
        bench.start_contexts(contexts)
        await bench.run_cycles(1500)
        bench.fire_rate = 0.0
        await bench.run_cycles(4)
        assert len(bench.groups) > 20
        assert len(bench.grants) == sum(1 for i in bench.issues if not i.empty)


@pyuvm.test()
class CreditTurnaround(SchedTest):
    """A returned slot credit is in a grant two cycles later, and group boundaries add no cycles."""

    expected_cycles = 690
    seed_offset = 8

    async def scenario(self, dut, bench):
        contexts = [1, 6]
        for context in contexts:
            bench.cfg[context].update(angles=4, cols=8, rows=8)
            bench.ring_frames[context] = 500
        bench.drive_static()
        bench.slot_hold = True
        bench.start_contexts(contexts)
        await bench.run_cycles(60)
        assert len(bench.held_slots) == SLOTS and int(dut.fire_valid.value) == 0
        for _ in range(5):
            slot = bench.rng.choice(sorted(bench.held_slots))
            bench.slot_releases.append([bench.cycle + 1, slot])
            count = len(bench.grants)
            await bench.run_cycles(1)
            released = bench.cycle
            await bench.run_cycles(4)
            assert len(bench.grants) == count + 1
            assert bench.grants[-1][2] == released + 2, f"grant at {bench.grants[-1][2]}, release {released}"

        # a quick board: credits come back two cycles after each issue record
        bench.slot_hold = False
        bench.release_delay = (2, 2)
        for slot in list(bench.held_slots):
            bench.slot_releases.append([bench.cycle + 1, slot])
        start = len(bench.grants)
        await bench.run_cycles(600)
        grants = bench.grants[start + 8:]
        inside = [b[2] - a[2] for a, b in zip(grants, grants[1:]) if b[1] != 0]
        across = [b[2] - a[2] for a, b in zip(grants, grants[1:]) if b[1] == 0]
        assert len(across) > 20 and set(b[0] for b in grants) == set(contexts)
        assert max(across) <= max(inside), f"group boundary gap {max(across)}, within groups {max(inside)}"

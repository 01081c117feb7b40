import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from regmap import REGMAP
from scene import ContextSetup, default_acq
from tb import TopTest
from ysr_model import acq

FIRE_TIMEOUT = 1500
SAMPLES = 32
# cycles left after the last full firing of a group before its last firing is lost, so that no earlier token
# is still in the delay generator; the first full group of each three-angle run must write its frame within it
SETTLE = 1000
CLOSE_LIMIT = 50
START_LIMIT = 150
# context of the stray packet that ends a short packet by a TUSER change; it never runs
STRAY_CTX = 7
FRAME_CLASS = 2


class ReadMonitor:
    # register port handshakes, numbered like the board's grants and beats once aligned
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.offset = 0
        self.requests = []
        self.responses = []

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                self.requests.append((self.cycle + self.offset, int(dut.s_axil_araddr.value)))
            if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
                self.responses.append((self.cycle + self.offset, int(dut.s_axil_rdata.value)))


class GroupCloseTest(TopTest):
    angles = 3
    cases = ()

    def context_setup(self, channels):
        raise NotImplementedError

    async def scenario(self):
        # packets are driven here beat by beat, so the board only answers the fire port and logs the stream
        self.board.tasks[1].cancel()
        self.board.hold = True
        self.board.fire_timeout = FIRE_TIMEOUT
        self.reads = ReadMonitor(self.dut)
        cocotb.start_soon(self.reads.run())
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        self.reads.offset = self.board.cycle - self.reads.cycle
        await RisingEdge(self.dut.clk)

        _, channels = await self.build_sizes()
        await self.host.write_global("FIRE_TIMEOUT", FIRE_TIMEOUT)
        self.setup = self.context_setup(channels)
        self.ctx = self.setup.ctx
        self.count = self.setup.acq.channels // 16 * SAMPLES
        await self.start_context(self.setup)
        self.results = []

        await self.before_cases()
        for kind in self.cases:
            await self.run_case(kind)

        await ClockCycles(self.dut.clk, 2 * FIRE_TIMEOUT)
        for kind, lower, upper, limit in self.results:
            span = "not seen" if upper is None else f"{lower} to {upper}"
            self.logger.info(f"{self.angles}-angle group, last firing {kind}: GROUPS_DONE counted {span} cycles "
                             f"after the retire (limit {limit})")
        await self.final_checks()

    async def before_cases(self):
        pass

    # stimulus

    async def drive(self, beats):
        dut = self.dut
        for data, user, last in beats:
            dut.s_axis_rf_tdata.value = data
            dut.s_axis_rf_tuser.value = user
            dut.s_axis_rf_tlast.value = int(last)
            dut.s_axis_rf_tvalid.value = 1
            await RisingEdge(dut.clk)
            if not int(dut.s_axis_rf_tready.value):
                self.errors.append(f"TREADY low at cycle {self.board.cycle}")
        dut.s_axis_rf_tvalid.value = 0
        dut.s_axis_rf_tlast.value = 0

    def firing(self, group, angle, user=None):
        rf = self.scenes[self.ctx].rf(group, angle)
        data = acq.rf_beats(rf, self.setup.acq)
        user = acq.rf_user(self.ctx, angle) if user is None else user
        return [(beat, user, False) for beat in data]

    async def send_full(self, grant, user=None):
        beats = self.firing(grant.group, grant.angle, user)
        beats[-1] = beats[-1][:2] + (True,)
        grant.start_cycle = self.board.cycle
        await self.drive(beats)
        grant.end_cycle = self.board.cycle

    async def grant_group(self, limit=None):
        group = self.board.groups.get(self.ctx, -1) + 1
        self.board.stop_after[self.ctx] = group + 1 if limit is None else limit
        self.board.hold = False
        while not self.board.hold:
            await RisingEdge(self.dut.clk)
        return [g for g in self.board.grants if g.ctx == self.ctx and g.group == group]

    async def lose(self, grant, kind):
        # the last firing of the group is lost in the way named by kind
        beats = self.firing(grant.group, grant.angle)
        if kind == "short":
            beats = beats[:-8]
            beats[-1] = beats[-1][:2] + (True,)
        elif kind == "short_user":
            beats = beats[:-8] + [(0, acq.rf_user(STRAY_CTX, 0), False), (0, acq.rf_user(STRAY_CTX, 0), True)]
        elif kind == "overlong":
            beats = beats + beats[:4]
            beats[-1] = beats[-1][:2] + (True,)
        elif kind == "stall":
            beats = beats[:10]
        elif kind == "unmatched":
            # an angle beyond ANGLES matches no grant, so the grant is left to time out
            beats = [(data, acq.rf_user(self.ctx, self.angles), last) for data, _, last in beats]
            beats[-1] = beats[-1][:2] + (True,)
        elif kind == "timeout":
            beats = []
        else:
            raise ValueError(kind)
        await self.drive(beats)

    # measurement

    async def poll(self, stop):
        # reads of GROUPS_DONE kept queued, so the port takes one as soon as it can
        address = REGMAP.context_address(self.ctx, "GROUPS_DONE")
        first_request = len(self.reads.requests)
        first_response = len(self.reads.responses)
        queued = []
        while self.board.cycle < stop:
            while len(queued) < 3:
                queued.append(cocotb.start_soon(self.host.read(address)))
            await queued.pop(0)
        for task in queued:
            await task
        requests = self.reads.requests[first_request:]
        responses = self.reads.responses[first_response:]
        if len(requests) != len(responses) or any(a != address for _, a in requests):
            self.errors.append(f"{len(requests)} read handshakes and {len(responses)} responses while polling")
        return [(cycle, value) for (cycle, _), (_, value) in zip(requests, responses)]

    def retire_cycle(self, grant):
        result = self.ingress()
        record = next(r for r in result.grants if r.key is grant)
        if record.outcome != "lost":
            self.errors.append(f"group {grant.group} angle {grant.angle}: ingress model gives {record.outcome}, "
                               f"not a lost firing")
        return record.done

    async def measure(self, kind, grant, base, reads, limit):
        # a read taken in cycle a samples the register in cycle a + 1, so it sees an increment asserted in
        # cycle a or earlier
        retire = self.retire_cycle(grant)
        old = [cycle for cycle, value in reads if value == base]
        new = [(cycle, value) for cycle, value in reads if value != base]
        label = f"{self.angles}-angle group {grant.group}, last firing {kind}, retired in cycle {retire}"
        if not new:
            late = await self.eventual_count(base)
            self.results.append((kind, None, None, limit))
            self.errors.append(f"{label}: GROUPS_DONE still {base} at the read of cycle {old[-1]} "
                               f"({old[-1] - retire} cycles after the retire), expected within {limit}; {late}")
            return
        seen, value = new[0]
        before = [cycle for cycle in old if cycle < seen]
        lower = (before[-1] + 1 if before else seen) - retire
        upper = seen - retire
        self.results.append((kind, lower, upper, limit))
        if value != base + 1:
            self.errors.append(f"{label}: GROUPS_DONE went from {base} to {value}")
        if any(cycle > seen for cycle in old):
            self.errors.append(f"{label}: GROUPS_DONE read {base} again after {value}")
        if upper < 0:
            self.errors.append(f"{label}: counted by the read of cycle {seen}, before the retire")
        elif upper > limit:
            verdict = "after" if lower > limit else "not shown within"
            self.errors.append(f"{label}: counted {lower} to {upper} cycles after the retire, {verdict} the "
                               f"limit of {limit}")

    async def eventual_count(self, base):
        for _ in range(300):
            value = await self.host.read_context(self.ctx, "GROUPS_DONE")
            if value != base:
                return f"read {value} at cycle {self.board.cycle}"
            await ClockCycles(self.dut.clk, 64)
        return f"still {base} at cycle {self.board.cycle}"

    async def watch_loss(self, kind, grant, limit):
        base = await self.host.read_context(self.ctx, "GROUPS_DONE")
        if kind in ("timeout", "unmatched"):
            start = grant.cycle + FIRE_TIMEOUT - 40
            if kind == "unmatched":
                await self.lose(grant, kind)
            while self.board.cycle < start:
                await RisingEdge(self.dut.clk)
            stop = grant.cycle + FIRE_TIMEOUT + limit + 100
        else:
            span = {"stall": 10 + FIRE_TIMEOUT}.get(kind, self.count + 4)
            stop = self.board.cycle + span + limit + 100
        poller = cocotb.start_soon(self.poll(stop))
        if kind not in ("timeout", "unmatched"):
            await self.lose(grant, kind)
        reads = await poller
        await self.measure(kind, grant, base, reads, limit)
        if kind == "stall":
            # the open packet keeps the beats of its TUSER until it has seen none for FIRE_TIMEOUT cycles
            await ClockCycles(self.dut.clk, FIRE_TIMEOUT + 100)

    # checks

    async def final_checks(self):
        result = self.check_credits([self.ctx])
        self.check_model_frames(self.setup, result)
        expected = len(self.model_frames(self.ctx, result))
        await self.check_ingress_counters(result, sorted({self.ctx, STRAY_CTX}))
        await self.check_counters(self.ctx, frames_written=expected, frames_dropped=0)
        await self.check_group_counters(self.ctx)
        writes = len(self.memory.requests_of(self.ctx, write=True, traffic_class=FRAME_CLASS))
        bursts = expected * len(range(0, 4 * -(-self.setup.pixels // 64), 4))
        if writes != bursts:
            self.errors.append(f"{writes} frame write bursts for {expected} intact groups, expected {bursts}")


@pyuvm.test()
class GroupCloseThreeAngles(GroupCloseTest):
    expected_cycles = 16_300
    angles = 3
    cases = ("short", "short_user", "overlong", "timeout", "stall", "superseded")

    def context_setup(self, channels):
        cfg = default_acq(channels=channels, samples=SAMPLES, cols=8, rows=8)
        return ContextSetup(0, cfg, frames=4, hop=4, lo=1, hi=4, ring_frames=8)

    async def before_cases(self):
        # one intact group shows how long the front end takes to turn a firing into a frame
        grants = await self.grant_group()
        for grant in grants:
            await self.send_full(grant)
        last = self.board.cycle
        await ClockCycles(self.dut.clk, SETTLE)
        writes = self.memory.requests_of(self.ctx, write=True, traffic_class=FRAME_CLASS)
        if not writes:
            self.errors.append(f"no frame write within {SETTLE} cycles of the last beat of an intact group")
        else:
            self.logger.info(f"first frame write {writes[0].cycle - last} cycles after the group's last beat")

    async def run_case(self, kind):
        grants = await self.grant_group()
        for grant in grants[:-1]:
            await self.send_full(grant)
        await ClockCycles(self.dut.clk, SETTLE)
        if kind != "superseded":
            await self.watch_loss(kind, grants[-1], CLOSE_LIMIT)
            return

        # a packet of angle 0 takes the next group's grant and retires the older grant of angle 2
        group = grants[-1].group
        self.board.stop_after[self.ctx] = group + 2
        self.board.hold = False
        while not any(g.ctx == self.ctx and g.group == group + 1 for g in self.board.grants):
            await RisingEdge(self.dut.clk)
        newer = next(g for g in self.board.grants if g.ctx == self.ctx and g.group == group + 1)
        base = await self.host.read_context(self.ctx, "GROUPS_DONE")
        poller = cocotb.start_soon(self.poll(self.board.cycle + self.count + CLOSE_LIMIT + 100))
        await self.send_full(newer)
        while not self.board.hold:
            await RisingEdge(self.dut.clk)
        for grant in [g for g in self.board.grants if g.ctx == self.ctx and g.group == group + 1][1:]:
            await self.send_full(grant)
        reads = await poller
        await self.measure(kind, grants[-1], base, reads, CLOSE_LIMIT)
        await self.wait_frames(self.setup, 2, cycles=20_000)


@pyuvm.test()
class GroupCloseOneAngle(GroupCloseTest):
    expected_cycles = 17_400
    angles = 1
    # a one-angle context has no newer grant of another angle, so a packet of a wrong angle matches nothing and
    # the grant times out
    cases = ("short", "short_user", "overlong", "timeout", "stall", "unmatched")

    def context_setup(self, channels):
        cfg = default_acq(channels=channels, samples=SAMPLES, cols=8, rows=8)
        cfg.angles = cfg.angles[:1]
        return ContextSetup(1, cfg, frames=2, hop=2, lo=1, hi=2, ring_frames=4)

    async def run_case(self, kind):
        grants = await self.grant_group()
        await ClockCycles(self.dut.clk, 40)
        await self.watch_loss(kind, grants[0], START_LIMIT)
        await ClockCycles(self.dut.clk, SETTLE)

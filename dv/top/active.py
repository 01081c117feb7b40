from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from regmap import ACTIVE_BIT, IRQ_STOPPED, REGMAP, RUN_BIT

# a register read reports the state of the cycle of its address handshake, and the other ports are sampled
# right after the edge, so events this many cycles either side of a sample are not ordered against it
SLACK = 2
CONTROL_OFFSETS = (REGMAP.context["CONTROL_SET"].offset, REGMAP.context["CONTROL_CLEAR"].offset)
CONFIG_OFFSETS = {register.offset for register in REGMAP.context.values() if register.cfg}
CONFIG_TABLES = [(table.offset, table.offset + table.entries * table.stride) for table in REGMAP.tables.values()]
CLASS_NAMES = {0: "descriptor read", 1: "status write", 2: "frame write", 3: "tile read", 4: "image write",
               5: "filtered write", 6: "save write", 7: "restore read"}


@dataclass
class Sample:
    cycle: int
    active: bool
    run: bool


@dataclass
class ConfigWrite:
    cycle: int
    address: int
    data: int
    resp: int


def split_address(address):
    # context and offset of a context register address, or None outside the context space
    relative = address - REGMAP.context_base
    if relative < 0 or relative >= REGMAP.context_stride * REGMAP.context_count:
        return None, None
    return relative // REGMAP.context_stride, relative % REGMAP.context_stride


def is_config(offset):
    return offset in CONFIG_OFFSETS or any(low <= offset < high for low, high in CONFIG_TABLES)


class ActiveMonitor:
    # watches ACTIVE, the stopped cause, the bus and the fire port of the given contexts at the ports
    def __init__(self, test, contexts):
        self.test = test
        self.dut = test.dut
        self.contexts = list(contexts)
        self.cycle = 0
        self.samples = {ctx: [] for ctx in self.contexts}
        self.run_sets = {ctx: [] for ctx in self.contexts}
        self.stops = {ctx: [] for ctx in self.contexts}
        self.config = {ctx: [] for ctx in self.contexts}
        self.presented = {ctx: [] for ctx in self.contexts}
        self.responses = {ctx: [] for ctx in self.contexts}
        self.irq_rises = []
        self.clear_delay = 0
        self.polling = True
        self.tasks = []

    def start(self):
        self.tasks = [cocotb.start_soon(self._ports()), cocotb.start_soon(self._poll())]

    # port sampling

    async def _ports(self):
        dut = self.dut
        lite_aw = deque()
        lite_w = deque()
        lite_writes = deque()
        lite_reads = deque()
        channel_open = {"aw": False, "ar": False, "w": False, "fire": False}
        beat_start = 0
        bursts = deque()
        beats = deque()
        irq_before = 0
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            if not int(dut.rst_n.value):
                continue

            # register port
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                lite_aw.append(int(dut.s_axil_awaddr.value))
            if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                lite_w.append(int(dut.s_axil_wdata.value))
            while lite_aw and lite_w:
                lite_writes.append((cycle, lite_aw.popleft(), lite_w.popleft()))
            if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value) and lite_writes:
                self._lite_write(*lite_writes.popleft(), int(dut.s_axil_bresp.value))
            if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                lite_reads.append((cycle, int(dut.s_axil_araddr.value)))
            if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value) and lite_reads:
                self._lite_read(*lite_reads.popleft(), int(dut.s_axil_rdata.value))

            # irq
            irq = int(dut.irq.value)
            if irq and not irq_before:
                self.irq_rises.append(cycle)
            irq_before = irq

            # address channels, from the cycle a request is first presented
            for channel in ("aw", "ar"):
                valid = int(getattr(dut, f"m_axi_{channel}valid").value)
                if valid and not channel_open[channel]:
                    ident = int(getattr(dut, f"m_axi_{channel}id").value)
                    address = int(getattr(dut, f"m_axi_{channel}addr").value)
                    self._present(cycle, ident >> 3, CLASS_NAMES[ident & 7], address)
                channel_open[channel] = bool(valid and not int(getattr(dut, f"m_axi_{channel}ready").value))
                if channel == "aw" and valid and int(dut.m_axi_awready.value):
                    bursts.append([int(dut.m_axi_awid.value), int(dut.m_axi_awlen.value) + 1,
                                   int(dut.m_axi_awaddr.value)])

            # write beats belong to the bursts in address order, which may come after the beat
            wvalid = int(dut.m_axi_wvalid.value)
            if wvalid and not channel_open["w"]:
                beat_start = cycle
            if wvalid and int(dut.m_axi_wready.value):
                beats.append(beat_start)
            channel_open["w"] = bool(wvalid and not int(dut.m_axi_wready.value))
            while beats and bursts:
                ident, _, address = bursts[0]
                self._present(beats.popleft(), ident >> 3, "write beat of " + CLASS_NAMES[ident & 7], address)
                bursts[0][1] -= 1
                if bursts[0][1] == 0:
                    bursts.popleft()

            # responses
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self._respond(cycle, int(dut.m_axi_bid.value), "write response")
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                self._respond(cycle, int(dut.m_axi_rid.value), "read data")

            # fire port
            fire = int(dut.fire_valid.value)
            if fire and not channel_open["fire"]:
                self._present(cycle, int(dut.fire_ctx.value), "grant", int(dut.fire_angle.value))
            channel_open["fire"] = bool(fire and not int(dut.fire_ready.value))

    def _lite_write(self, cycle, address, data, resp):
        ctx, offset = split_address(address)
        if ctx not in self.samples:
            return
        if offset == REGMAP.context["CONTROL_SET"].offset and data & RUN_BIT and resp == 0:
            self.run_sets[ctx].append(cycle)
        elif is_config(offset):
            self.config[ctx].append(ConfigWrite(cycle, address, data, resp))

    def _lite_read(self, cycle, address, data):
        ctx, offset = split_address(address)
        if ctx in self.samples and offset in CONTROL_OFFSETS:
            self.samples[ctx].append(Sample(cycle, bool(data & ACTIVE_BIT), bool(data & RUN_BIT)))

    def _present(self, cycle, ctx, kind, detail):
        if ctx in self.presented:
            self.presented[ctx].append((cycle, kind, detail))

    def _respond(self, cycle, ident, kind):
        if ident >> 3 in self.responses:
            self.responses[ident >> 3].append((cycle, f"{kind} of {CLASS_NAMES[ident & 7]}"))

    # register polling

    async def _poll(self):
        host = self.test.host
        while True:
            if not self.polling:
                await RisingEdge(self.dut.clk)
                continue
            for ctx in self.contexts:
                await host.read_context(ctx, "CONTROL_SET")
            if int(self.dut.irq.value):
                await self._take_stops()

    async def _take_stops(self):
        # the stopped cause is cleared once seen, so that a second one for the same fall shows as a new rise
        seen = self.cycle
        status = await self.test.host.read_global("IRQ_STATUS")
        rises = [cycle for cycle in self.irq_rises if cycle <= seen]
        for ctx in self.contexts:
            if not status >> ctx & 1:
                continue
            cause = await self.test.host.read_context(ctx, "IRQ_CAUSE")
            if not cause & IRQ_STOPPED:
                continue
            earlier = self.stops[ctx][-1][1] if self.stops[ctx] else 0
            fresh = [cycle for cycle in rises if cycle > earlier]
            self.stops[ctx].append((fresh[-1] if fresh else seen, self.cycle))
            if self.clear_delay:
                await ClockCycles(self.dut.clk, self.clear_delay)
            await self.test.host.write_context(ctx, "IRQ_CAUSE", IRQ_STOPPED)

    # queries for the tests

    def active(self, ctx):
        return self.samples[ctx][-1].active if self.samples[ctx] else None

    def fall(self, ctx, since=0):
        # cycle of the first sample after since that reads ACTIVE clear behind one that reads it set
        before = False
        for sample in self.samples[ctx]:
            if sample.cycle > since and before and not sample.active:
                return sample.cycle
            before = sample.active
        return None

    async def wait_fall(self, ctx, since, cycles=50_000):
        waited = 0
        while self.fall(ctx, since) is None:
            if waited >= cycles:
                raise AssertionError(f"watchdog: ACTIVE of context {ctx} still set {cycles} cycles after cycle "
                                     f"{since}")
            await ClockCycles(self.dut.clk, 16)
            waited += 16
        return self.fall(ctx, since)

    async def wait_stop(self, ctx, since, cycles=2_000):
        waited = 0
        while not [stop for stop in self.stops[ctx] if stop[0] > since]:
            if waited >= cycles:
                return None
            await ClockCycles(self.dut.clk, 8)
            waited += 8
        return [stop for stop in self.stops[ctx] if stop[0] > since][0][0]

    # checks

    def epochs(self, ctx):
        bounds = self.run_sets[ctx] + [self.cycle + 1]
        return [(bounds[index], bounds[index + 1]) for index in range(len(bounds) - 1)]

    def summary(self, ctx):
        # per run: the stopped causes and the last event and response of the context before the next run set
        lines = []
        for start, end in self.epochs(ctx):
            stops = [stop for stop, _ in self.stops[ctx] if start < stop < end]
            events = [event for event in self.presented[ctx] if start < event[0] < end]
            answers = [event for event in self.responses[ctx] if start < event[0] < end]
            lines.append(f"run set {start}: stopped {stops}, last {events[-1][1] if events else 'event'} at "
                         f"{events[-1][0] if events else None}, last response at "
                         f"{answers[-1][0] if answers else None}")
        return lines

    def check(self, settle=200):
        errors = []
        for ctx in self.contexts:
            for start, end in self.epochs(ctx):
                errors += self._check_epoch(ctx, start, end, settle)
        return errors

    def _check_epoch(self, ctx, start, end, settle):
        errors = []
        where = f"context {ctx}, run set at cycle {start}"
        samples = [s for s in self.samples[ctx] if start + SLACK < s.cycle < end]
        fall = None
        last_set = None
        for sample in samples:
            if sample.active and fall is None:
                last_set = sample.cycle
            elif not sample.active and last_set is not None and fall is None:
                fall = sample.cycle
            elif sample.active and fall is not None:
                errors.append(f"{where}: ACTIVE read set at cycle {sample.cycle} after it read clear at cycle {fall}")
                break
        # with one context every rise of irq is its stopped cause, which also shows causes that a clear of the
        # test took before the polling saw them
        if len(self.contexts) == 1:
            stops = [rise for rise in self.irq_rises if start < rise < end]
        else:
            stops = [stop for stop, _ in self.stops[ctx] if start < stop < end]
        if len(stops) > 1:
            errors.append(f"{where}: stopped cause set {len(stops)} times, at cycles {stops}")
        if fall is not None and not stops and end - fall > settle:
            errors.append(f"{where}: ACTIVE read clear at cycle {fall} and the stopped cause was never set")
        if last_set is not None and stops and stops[0] < last_set - SLACK:
            errors.append(f"{where}: stopped cause set at cycle {stops[0]} while ACTIVE still read set at cycle "
                          f"{last_set}")
        # the stopped cause gives the fall to the cycle, where the samples give it only to the polling gap
        if stops:
            edge = stops[0] + 1
            seen = f"the stopped cause at cycle {stops[0]}"
        elif fall is not None:
            edge = fall + SLACK + 1
            seen = f"ACTIVE read clear at cycle {fall}"
        else:
            edge = None
        if edge is not None:
            late = [event for event in self.presented[ctx] if edge <= event[0] < end]
            if late:
                cycle, kind, detail = late[0]
                errors.append(f"{where}: {kind} ({detail:#x}) presented at cycle {cycle} after {seen}, "
                              f"{len(late)} such events")
            answers = [event for event in self.responses[ctx] if edge <= event[0] < end]
            if answers:
                errors.append(f"{where}: {answers[0][1]} at cycle {answers[0][0]} after {seen}, so a transaction "
                              f"was outstanding")
        writes = [write for write in self.config[ctx] if start < write.cycle < end]
        taken = None
        for write in writes:
            if write.resp == 0 and taken is None:
                taken = write
            elif write.resp != 0 and taken is not None:
                errors.append(f"{where}: configuration write {write.address:#06x} refused at cycle {write.cycle} "
                              f"after one taken at cycle {taken.cycle}")
                break
        # a write executes in the cycle after its handshake, so one taken two or more cycles before the rise of
        # the stopped cause, or refused after it, met ACTIVE in the wrong state
        if taken is not None and last_set is not None and taken.cycle < last_set - SLACK:
            errors.append(f"{where}: configuration write {taken.address:#06x} taken at cycle {taken.cycle} while "
                          f"ACTIVE still read set at cycle {last_set}")
        if taken is not None and stops and taken.cycle < stops[0] - 2:
            errors.append(f"{where}: configuration write {taken.address:#06x} taken at cycle {taken.cycle} before "
                          f"the stopped cause at cycle {stops[0]}")
        refused = [write for write in writes if write.resp != 0]
        if refused and edge is not None and refused[-1].cycle >= edge:
            errors.append(f"{where}: configuration write {refused[-1].address:#06x} refused at cycle "
                          f"{refused[-1].cycle} after {seen}")
        return errors

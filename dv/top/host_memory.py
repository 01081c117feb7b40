import logging
import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiBus, AxiRam, AxiResp
from pyuvm import uvm_component

from ysr_model import memory

TRAFFIC_CLASSES = {0: "descriptor", 1: "status", 2: "frame", 3: "tile", 4: "image", 5: "filtered"}
MEMORY_SIZE = 1 << 24


@dataclass
class BusRequest:
    cycle: int
    write: bool
    ident: int
    address: int
    length: int
    size: int
    data: bytes = b""
    cache: int = 0
    prot: int = 0
    # cycle in which the request's valid rose; the bus holds it there until ready
    presented: int = 0

    @property
    def ctx(self):
        return self.ident >> 3

    @property
    def traffic_class(self):
        return self.ident & 7

    @property
    def bytes(self):
        return (self.length + 1) << self.size


class HostMemory(uvm_component):
    # AxiRam with random latency, backpressure, error ranges and a window monitor on every request
    def __init__(self, name, parent, dut, clock):
        super().__init__(name, parent)
        self.dut = dut
        self.clock = clock
        self.rng = random.Random(2)
        self.windows = {}
        self.error_ranges = []
        self.latency_probability = 0.0
        self.latency_max = 0
        self.requests = []
        self.violations = []
        self.beat_masks = {}
        self.rewritten = set()
        self.cycle = 0
        self.ram = None
        self.slow_reads = []
        self.slow_responses = []
        self.slow_writes = []
        self.last_write = 0
        self.responses = {}
        self.delayed = {"read": 0, "response": 0}
        self.outstanding = {}
        self.most_outstanding = {}
        self.write_responses = []
        self.presented = {"aw": None, "ar": None}
        self.traffic_classes = dict(TRAFFIC_CLASSES)

    def build_phase(self):
        bus = AxiBus.from_prefix(self.dut, "m_axi")
        self.ram = AxiRam(bus, self.clock, self.dut.rst_n, reset_active_level=False, size=MEMORY_SIZE)
        for part in (self.ram.write_if, self.ram.read_if):
            part.log.setLevel(logging.WARNING)
        write_original = self.ram.write_if._write
        read_original = self.ram.read_if._read

        async def write(address, data):
            self.last_write = address
            await self._delay()
            stall = self._slow(self.slow_writes, address)
            if stall:
                await ClockCycles(self.clock, stall)
            if self._error(address, len(data), "write"):
                raise IOError("injected write error")
            self._mark(address, len(data))
            await write_original(address, data)

        async def read(address, length):
            await self._delay()
            if self._error(address, length, "read"):
                raise IOError("injected read error")
            return await read_original(address, length)

        self.ram.write_if._write = write
        self.ram.read_if._read = read

        respond_original = self.ram.write_if.b_channel.send

        async def respond(response):
            if not self.slow_responses:
                await respond_original(response)
                return
            delay = self._slow(self.slow_responses, self.last_write)
            self.delayed["response"] += bool(delay)
            due = self.cycle + delay
            self.responses.setdefault(int(response.bid), deque()).append((due, response))

        self.respond_original = respond_original
        self.ram.write_if.b_channel.send = respond

    def start(self):
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._release_responses())

    def slow_down(self, reads=(), responses=(), writes=()):
        # slow ranges are served out of order across IDs, as an interconnect with a slow target would, so a
        # slow range delays only the IDs that use it; a slow write range instead holds every write beat behind
        # it, because the memory takes one write at a time
        self.slow_reads = list(reads)
        self.slow_responses = list(responses)
        self.slow_writes = list(writes)
        if self.slow_reads:
            read_if = self.ram.read_if
            if read_if._process_read_cr is not None:
                read_if._process_read_cr.kill()
            read_if._process_read = self._reordering_reads
            read_if._process_read_cr = cocotb.start_soon(self._reordering_reads())

    @staticmethod
    def _slow(ranges, address):
        return max([cycles for low, high, cycles in ranges if low <= address < high], default=0)

    async def _release_responses(self):
        while True:
            await RisingEdge(self.clock)
            if not int(self.dut.rst_n.value):
                self.responses.clear()
                continue
            for queue in self.responses.values():
                while queue and queue[0][0] <= self.cycle:
                    await self.respond_original(queue.popleft()[1])

    async def _reordering_reads(self):
        read_if = self.ram.read_if
        lanes = read_if.byte_lanes
        queues = {}
        turn = 0
        while True:
            while not read_if.ar_channel.empty():
                request = read_if.ar_channel.recv_nowait()
                ident = int(request.arid)
                address = int(request.araddr)
                size = 1 << int(request.arsize)
                beats = []
                current = address - address % size
                for number in range(int(request.arlen) + 1):
                    beat = read_if.r_channel._transaction_obj()
                    beat.rid = ident
                    beat.rlast = number == int(request.arlen)
                    beat.rresp = AxiResp.OKAY
                    try:
                        data = await read_if._read(current - current % lanes, lanes)
                    except IOError:
                        data = bytes(lanes)
                        beat.rresp = AxiResp.SLVERR
                    beat.rdata = int.from_bytes(data, "little")
                    beats.append(beat)
                    current += size
                delay = self._slow(self.slow_reads, address)
                self.delayed["read"] += bool(delay)
                due = self.cycle + delay
                queues.setdefault(ident, deque()).append((due, beats))
            ready = sorted(ident for ident, queue in queues.items() if queue and queue[0][0] <= self.cycle)
            if not ready:
                await RisingEdge(self.clock)
                continue
            ident = next((i for i in ready if i > turn), ready[0])
            turn = ident
            for beat in queues[ident].popleft()[1]:
                await read_if.r_channel.send(beat)

    def set_backpressure(self, probability):
        def generator():
            while True:
                yield self.rng.random() < probability

        self.ram.write_if.aw_channel.set_pause_generator(generator())
        self.ram.write_if.w_channel.set_pause_generator(generator())
        self.ram.write_if.b_channel.set_pause_generator(generator())
        self.ram.read_if.ar_channel.set_pause_generator(generator())
        self.ram.read_if.r_channel.set_pause_generator(generator())

    def set_latency(self, probability, most):
        self.latency_probability = probability
        self.latency_max = most

    async def _delay(self):
        if self.latency_max and self.rng.random() < self.latency_probability:
            await ClockCycles(self.clock, self.rng.randint(1, self.latency_max))

    def errored(self, request):
        return self._error(request.address, request.bytes, "write" if request.write else "read")

    def _error(self, address, length, kind):
        return any(kind == error_kind and address < high and address + length > low
                   for low, high, error_kind in self.error_ranges)

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1
            if not int(dut.rst_n.value):
                self.outstanding.clear()
                self.presented = {"aw": None, "ar": None}
                for name in ("m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready", "m_axi_rready"):
                    if str(getattr(dut, name).value) != "0":
                        self.violations.append(f"{name} not low in reset at cycle {self.cycle}")
                continue
            for channel in ("aw", "ar"):
                if int(getattr(dut, f"m_axi_{channel}valid").value) and self.presented[channel] is None:
                    self.presented[channel] = self.cycle
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self._record(True, dut.m_axi_awid, dut.m_axi_awaddr, dut.m_axi_awlen, dut.m_axi_awsize,
                             dut.m_axi_awburst, dut.m_axi_awcache, dut.m_axi_awprot)
                self._count(True, int(dut.m_axi_awid.value) >> 3, 1)
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self._record(False, dut.m_axi_arid, dut.m_axi_araddr, dut.m_axi_arlen, dut.m_axi_arsize,
                             dut.m_axi_arburst, dut.m_axi_arcache, dut.m_axi_arprot)
                self._count(False, int(dut.m_axi_arid.value) >> 3, 1)
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self._count(True, int(dut.m_axi_bid.value) >> 3, -1)
                self.write_responses.append((self.cycle, int(dut.m_axi_bid.value), int(dut.m_axi_bresp.value)))
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
                self._count(False, int(dut.m_axi_rid.value) >> 3, -1)

    def _count(self, write, ctx, change):
        # requests issued and not yet answered, per context and direction
        key = (ctx, write)
        self.outstanding[key] = self.outstanding.get(key, 0) + change
        self.most_outstanding[key] = max(self.most_outstanding.get(key, 0), self.outstanding[key])

    def _record(self, write, ident, address, length, size, burst, cache, prot):
        channel = "aw" if write else "ar"
        request = BusRequest(self.cycle, write, int(ident.value), int(address.value), int(length.value),
                             int(size.value), cache=int(cache.value), prot=int(prot.value),
                             presented=self.presented[channel])
        self.presented[channel] = None
        self.requests.append(request)
        if not write and request.traffic_class == 0:
            request.data = self.ram.read(request.address, request.bytes)
        kind = "write" if write else "read"
        window = self.windows.get(request.ctx)
        if window is None:
            self.violations.append(f"{kind} from context {request.ctx} with no window: {request}")
        elif not memory.in_window(request.address, request.bytes, *window):
            self.violations.append(f"{kind} outside window {window[0]:#x}..{window[1]:#x}: {request}")
        if request.traffic_class not in self.traffic_classes:
            self.violations.append(f"unknown traffic class: {request}")
        if int(burst.value) != 1:
            self.violations.append(f"burst type not INCR: {request}")
        if (request.address & 0xFFF) + request.bytes > 0x1000:
            self.violations.append(f"burst crosses 4 KB: {request}")

    def write_bytes(self, address, data):
        self.ram.write(address, data)

    def read_bytes(self, address, length):
        return self.ram.read(address, length)

    def read_word(self, address):
        return int.from_bytes(self.ram.read(address, 4), "little")

    def _mark(self, address, length):
        while length > 0:
            beat = address & ~63
            count = min(length, beat + 64 - address)
            mask = ((1 << count) - 1) << (address - beat)
            if self.beat_masks.get(beat, 0) & mask:
                self.rewritten.add(beat)
            self.beat_masks[beat] = self.beat_masks.get(beat, 0) | mask
            address += count
            length -= count

    def forget(self, address, length):
        for beat in range(address & ~63, address + length, 64):
            self.beat_masks.pop(beat, None)
            self.rewritten.discard(beat)

    def region_written(self, address, length):
        full = (1 << 64) - 1
        return all(self.beat_masks.get(beat, 0) == full for beat in range(address & ~63, address + length, 64))

    def region_touched(self, address, length):
        return any(self.beat_masks.get(beat, 0) for beat in range(address & ~63, address + length, 64))

    def region_rewritten(self, address, length):
        return any(beat in self.rewritten for beat in range(address & ~63, address + length, 64))

    def responses_of(self, ctx, traffic_class, since=0):
        # write responses of one ID, which come back in the order of its requests
        ident = (ctx << 3) | traffic_class
        return [(cycle, resp) for cycle, number, resp in self.write_responses if number == ident and cycle >= since]

    def presented_after(self, ctx, cycle):
        # A request whose valid rose before the context died stays on the bus until it is accepted, so only
        # requests presented after the cycle count against a dead context.
        return [r for r in self.requests if r.ctx == ctx and r.presented > cycle]

    def requests_of(self, ctx, write=None, traffic_class=None):
        return [r for r in self.requests if r.ctx == ctx and (write is None or r.write == write)
                and (traffic_class is None or r.traffic_class == traffic_class)]

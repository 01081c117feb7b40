import logging
import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiBus, AxiRam
from pyuvm import uvm_component

from ysr_model import memory

TRAFFIC_CLASSES = {0: "descriptor", 1: "status", 2: "frame", 3: "tile", 4: "image"}
MEMORY_SIZE = 1 << 24


@dataclass
class BusRequest:
    cycle: int
    write: bool
    ident: int
    address: int
    length: int
    size: int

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

    def build_phase(self):
        bus = AxiBus.from_prefix(self.dut, "m_axi")
        self.ram = AxiRam(bus, self.clock, self.dut.rst_n, reset_active_level=False, size=MEMORY_SIZE)
        for part in (self.ram.write_if, self.ram.read_if):
            part.log.setLevel(logging.WARNING)
        write_original = self.ram.write_if._write
        read_original = self.ram.read_if._read

        async def write(address, data):
            await self._delay()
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

    def start(self):
        cocotb.start_soon(self._monitor())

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

    def _error(self, address, length, kind):
        return any(kind == error_kind and address < high and address + length > low
                   for low, high, error_kind in self.error_ranges)

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1
            if not int(dut.rst_n.value):
                for name in ("m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready", "m_axi_rready"):
                    if str(getattr(dut, name).value) != "0":
                        self.violations.append(f"{name} not low in reset at cycle {self.cycle}")
                continue
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self._record(True, dut.m_axi_awid, dut.m_axi_awaddr, dut.m_axi_awlen, dut.m_axi_awsize,
                             dut.m_axi_awburst)
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self._record(False, dut.m_axi_arid, dut.m_axi_araddr, dut.m_axi_arlen, dut.m_axi_arsize,
                             dut.m_axi_arburst)

    def _record(self, write, ident, address, length, size, burst):
        request = BusRequest(self.cycle, write, int(ident.value), int(address.value), int(length.value),
                             int(size.value))
        self.requests.append(request)
        kind = "write" if write else "read"
        window = self.windows.get(request.ctx)
        if window is None:
            self.violations.append(f"{kind} from context {request.ctx} with no window: {request}")
        elif not memory.in_window(request.address, request.bytes, *window):
            self.violations.append(f"{kind} outside window {window[0]:#x}..{window[1]:#x}: {request}")
        if request.traffic_class not in TRAFFIC_CLASSES:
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

    def region_rewritten(self, address, length):
        return any(beat in self.rewritten for beat in range(address & ~63, address + length, 64))

    def requests_of(self, ctx, write=None, traffic_class=None):
        return [r for r in self.requests if r.ctx == ctx and (write is None or r.write == write)
                and (traffic_class is None or r.traffic_class == traffic_class)]

import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiRamWrite
from cocotbext.axi.memory import Memory

CONTEXTS = 8
MEMORY_SIZE = 1 << 24
BEAT_BYTES = 64
TILE_BYTES = 256

DESCRIPTOR, STATUS, FRAME, TILE, IMAGE, FILTERED = range(6)

EVENTS = {
    "none": 0, "descriptor_read": 1, "data_read": 2, "data_write": 3, "status_write": 4,
    "window": 5, "program": 6,
}

PULSES = ("frames_written", "frames_dropped", "images_written", "images_dropped",
          "irq_image_done", "irq_frame_dropped", "irq_image_dropped", "velocities_skipped", "blocks_written",
          "blocks_dropped", "irq_filter_done", "irq_block_dropped", "irq_velocity_skipped", "irq_record_skipped")


def window_of(ctx):
    base = 0x100000 * (ctx + 1)
    return base, base + 0x80000


@dataclass
class Transfer:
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


class ReadResponder:
    """AXI read slave over the shared memory that interleaves bursts of different IDs."""

    def __init__(self, dut, ram, rng):
        self.dut = dut
        self.ram = ram
        self.rng = rng
        self.pending = []
        self.error_ranges = []
        self.slow_ranges = []
        self.ready_probability = 1.0
        self.latency = (1, 1)
        self.interleave = True
        self.current = None
        self.cycle = 0

    def reset(self):
        self.pending = []
        self.current = None
        self.dut.m_axi_arready.value = 0
        self.dut.m_axi_rvalid.value = 0

    def _error(self, address):
        return any(low <= address < high for low, high in self.error_ranges)

    def _delay(self, address):
        for low, high, latency in self.slow_ranges:
            if low <= address < high:
                return self.rng.randint(*latency)
        return self.rng.randint(*self.latency)

    async def run(self):
        dut = self.dut
        self.reset()
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                self.reset()
                continue
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                length = int(dut.m_axi_arlen.value) + 1
                address = int(dut.m_axi_araddr.value)
                size = int(dut.m_axi_arsize.value)
                delay = self._delay(address)
                self.pending.append(dict(ident=int(dut.m_axi_arid.value), address=address & ~((1 << size) - 1),
                                         size=size, left=length, due=self.cycle + delay))
            if self.current is not None and int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                burst = self.current
                burst["left"] -= 1
                burst["address"] += 1 << burst["size"]
                if burst["left"] == 0:
                    self.pending.remove(burst)
                self.current = None
            dut.m_axi_arready.value = int(self.rng.random() < self.ready_probability)
            if self.current is None:
                heads = {}
                for burst in self.pending:
                    heads.setdefault(burst["ident"], burst)
                ready = [burst for burst in heads.values() if burst["due"] <= self.cycle]
                if ready and not self.interleave:
                    ready = [min(ready, key=lambda burst: burst["due"])]
                if ready and self.rng.random() < 0.9:
                    burst = self.rng.choice(ready)
                    self.current = burst
                    word = burst["address"] & ~(BEAT_BYTES - 1)
                    dut.m_axi_rid.value = burst["ident"]
                    dut.m_axi_rdata.value = int.from_bytes(self.ram.read(word, BEAT_BYTES), "little")
                    dut.m_axi_rresp.value = 2 if self._error(burst["address"]) else 0
                    dut.m_axi_rlast.value = int(burst["left"] == 1)
            dut.m_axi_rvalid.value = int(self.current is not None)


class WriteResponder:
    """AXI write slave over the shared memory. Write responses of a burst whose address lies in a slow range
    are returned after that range's latency, and responses of different IDs may pass each other."""

    def __init__(self, dut, ram, rng, error_ranges):
        self.dut = dut
        self.ram = ram
        self.rng = rng
        self.error_ranges = error_ranges
        self.slow_ranges = []
        self.latency = (1, 4)
        self.ready_probability = 1.0
        self.w_period = 1
        self.addresses = []
        self.responses = []
        self.current = None
        self.cycle = 0

    def reset(self):
        self.addresses = []
        self.responses = []
        self.current = None
        self.dut.m_axi_awready.value = 0
        self.dut.m_axi_wready.value = 0
        self.dut.m_axi_bvalid.value = 0

    def _delay(self, address):
        for low, high, latency in self.slow_ranges:
            if low <= address < high:
                return self.rng.randint(*latency)
        return self.rng.randint(*self.latency)

    async def run(self):
        dut = self.dut
        self.reset()
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                self.reset()
                continue
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.addresses.append(dict(ident=int(dut.m_axi_awid.value), address=int(dut.m_axi_awaddr.value),
                                           size=int(dut.m_axi_awsize.value), error=False))
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                burst = self.addresses[0]
                word = burst["address"] & ~(BEAT_BYTES - 1)
                strobe = int(dut.m_axi_wstrb.value)
                data = int(dut.m_axi_wdata.value).to_bytes(BEAT_BYTES, "little")
                if any(low <= burst["address"] < high for low, high in self.error_ranges):
                    burst["error"] = True
                else:
                    for lane in range(BEAT_BYTES):
                        if (strobe >> lane) & 1:
                            self.ram.write(word + lane, data[lane:lane + 1])
                burst["address"] = word + BEAT_BYTES
                if int(dut.m_axi_wlast.value):
                    self.addresses.pop(0)
                    earlier = [entry["due"] for entry in self.responses if entry["ident"] == burst["ident"]]
                    due = max([self.cycle + self._delay(word)] + earlier)
                    self.responses.append(dict(ident=burst["ident"], due=due, error=burst["error"]))
            if self.current is not None and int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.responses.remove(self.current)
                self.current = None
            dut.m_axi_awready.value = int(self.rng.random() < self.ready_probability)
            # one W beat in w_period cycles
            dut.m_axi_wready.value = int(bool(self.addresses) and self.rng.random() < self.ready_probability and
                                         self.cycle % self.w_period == 0)
            if self.current is None:
                heads = {}
                for entry in self.responses:
                    heads.setdefault(entry["ident"], entry)
                ready = [entry for entry in heads.values() if entry["due"] <= self.cycle]
                if ready:
                    self.current = self.rng.choice(ready)
                    dut.m_axi_bid.value = self.current["ident"]
                    dut.m_axi_bresp.value = 2 if self.current["error"] else 0
            dut.m_axi_bvalid.value = int(self.current is not None)


class Environment:
    def __init__(self, dut, seed=1, per_id_writes=False):
        self.dut = dut
        self.rng = random.Random(seed * 1000 + cocotb.RANDOM_SEED)
        self.cycle = 0
        self.write_error_ranges = []
        self.writer = None
        if per_id_writes:
            self.ram = Memory(size=MEMORY_SIZE)
            self.writer = WriteResponder(dut, self.ram, self.rng, self.write_error_ranges)
        else:
            self.ram = AxiRamWrite(AxiBus.from_prefix(dut, "m_axi").write, dut.clk, dut.rst_n,
                                   reset_active_level=False, size=MEMORY_SIZE)
            self.ram.log.setLevel("WARNING")
            original_write = self.ram._write

            async def write(address, data):
                if any(low <= address < high for low, high in self.write_error_ranges):
                    raise IOError("injected write error")
                await original_write(address, data)

            self.ram._write = write
        self.reader = ReadResponder(dut, self.ram, self.rng)
        self.settings = {name: [0] * CONTEXTS for name in (
            "ring_cmdptr", "image_cmdptr", "filter_cmdptr", "window_base", "window_limit", "read_limit", "write_limit",
            "ring_frames", "grid_cols", "grid_rows", "save_base")}
        self.widths = dict(ring_cmdptr=32, image_cmdptr=32, filter_cmdptr=32, window_base=32, window_limit=32, read_limit=5,
                           write_limit=5, ring_frames=10, grid_cols=9, grid_rows=9, save_base=32)
        self.run = 0
        self.dead = 0
        self.clear_logs()

    def clear_logs(self):
        self.transfers = []
        self.responses = []
        self.frame_events = []
        self.releases = []
        self.kills = []
        self.tile_responses = []
        self.tile_accepts = []
        self.pulses = {name: [0] * CONTEXTS for name in PULSES}
        self.irq_cycles = []
        self.outstanding_reads = [0] * CONTEXTS
        self.outstanding_writes = [0] * CONTEXTS
        self.most_reads = [0] * CONTEXTS
        self.most_writes = [0] * CONTEXTS
        self.write_queue = {}
        self.violations = []

    # setup
    async def start(self):
        dut = self.dut
        dut.clk.value = 0
        for name in ("frame_valid", "image_valid", "image_start_valid", "image_abort_valid", "tile_req_valid",
                     "run", "dead", "run_set", "wake", "frame_ctx", "frame_data", "frame_last", "frame_drop",
                     "image_ctx", "image_data", "image_last", "image_start_ctx", "image_abort_ctx", "tile_ctx",
                     "tile_tag", "tile_ring_index", "tile_row", "tile_index", "image_velocity",
                     "image_start_velocity", "image_record", "image_start_record", "image_start_record_beats",
                     "filt_valid", "filt_ctx", "filt_data", "filt_block_last", "filt_last",
                     "filt_start_valid", "filt_start_ctx", "filt_start_frames", "filt_abort_valid",
                     "filt_abort_ctx", "save_start_valid", "save_start_ctx", "save_valid", "save_ctx", "save_data",
                     "save_last", "save_abort_valid", "save_abort_ctx", "header_kill_valid", "header_kill_ctx",
                     "tile_restore"):
            getattr(dut, name).value = 0
        self.apply_settings()
        # a falling edge asserts the asynchronous reset before the first clock edge
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        cocotb.start_soon(self.reader.run())
        if self.writer is not None:
            cocotb.start_soon(self.writer.run())
        cocotb.start_soon(self.monitor())
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 3)

    def set_memory_latency(self, ready_probability, latency, write_pause=0.0):
        self.reader.ready_probability = ready_probability
        self.reader.latency = latency

        def pauses():
            while True:
                yield self.rng.random() < write_pause

        if self.writer is not None:
            self.writer.ready_probability = 1.0 - write_pause
            return
        for channel in (self.ram.aw_channel, self.ram.w_channel, self.ram.b_channel):
            channel.set_pause_generator(pauses())

    def apply_settings(self):
        for name, values in self.settings.items():
            width = self.widths[name]
            packed = 0
            for ctx, value in enumerate(values):
                packed |= (value & ((1 << width) - 1)) << (ctx * width)
            getattr(self.dut, name).value = packed

    def configure(self, ctx, ring_cmdptr=0, image_cmdptr=0, cols=16, rows=16, ring_frames=16, read_limit=8,
                  write_limit=8, window=None, filter_cmdptr=0):
        base, limit = window or window_of(ctx)
        for name, value in (("ring_cmdptr", ring_cmdptr), ("image_cmdptr", image_cmdptr),
                            ("filter_cmdptr", filter_cmdptr), ("window_base", base),
                            ("window_limit", limit), ("read_limit", read_limit), ("write_limit", write_limit),
                            ("ring_frames", ring_frames), ("grid_cols", cols), ("grid_rows", rows)):
            self.settings[name][ctx] = value
        self.apply_settings()

    async def pulse(self, name, ctx):
        signal = getattr(self.dut, name)
        await RisingEdge(self.dut.clk)
        signal.value = 1 << ctx
        await RisingEdge(self.dut.clk)
        signal.value = 0

    async def run_context(self, ctx):
        # settings are stable for a few cycles before run, as the registers keep them
        await ClockCycles(self.dut.clk, 4)
        self.run |= 1 << ctx
        self.dead &= ~(1 << ctx)
        self.dut.run.value = self.run
        self.dut.dead.value = self.dead
        await self.pulse("run_set", ctx)

    async def clear_run(self, ctx):
        await RisingEdge(self.dut.clk)
        self.run &= ~(1 << ctx)
        self.dut.run.value = self.run

    async def wake(self, ctx):
        await self.pulse("wake", ctx)

    # memory helpers
    def write_word(self, address, value):
        self.ram.write(address, value.to_bytes(4, "little"))

    def read_word(self, address):
        return int.from_bytes(self.ram.read(address, 4), "little")

    def write_block(self, address, buffers, branch=(0, 0)):
        """buffers: list of (req_count, data address, irq); branch: (next block address, Z)."""
        for index, (count, data, irq) in enumerate(buffers):
            words = [count | (irq << 28), data, 0, 0]
            if index == len(buffers) - 1:
                words[2] = (branch[0] & ~0xF) | branch[1]
            for offset, word in enumerate(words):
                self.write_word(address + 16 * index + 4 * offset, word)

    def set_branch(self, block, z, branch):
        self.write_word(block + 16 * (z - 1) + 8, (branch[0] & ~0xF) | branch[1])

    def status(self, block, index):
        return self.read_word(block + 16 * index + 12)

    def busy(self, ctx):
        return (int(self.dut.busy.value) >> ctx) & 1

    def cmdptr_readback(self, ctx, image=False, filtered=False):
        port = self.dut.filter_cmdptr_rb if filtered else (self.dut.image_cmdptr_rb if image else
                                                           self.dut.ring_cmdptr_rb)
        value = int(port.value)
        return (value >> (32 * ctx)) & 0xFFFFFFFF

    async def settle(self, ctx=None, limit=20000):
        contexts = range(CONTEXTS) if ctx is None else [ctx]
        quiet = 0
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if all(not self.busy(c) for c in contexts):
                quiet += 1
                if quiet >= 8:
                    return
            else:
                quiet = 0
        raise AssertionError(f"busy did not fall within {limit} cycles")

    # monitor
    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                for name in ("m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready", "m_axi_rready",
                             "frame_ready", "image_ready", "filt_ready", "tile_req_ready", "tile_rsp_valid",
                             "frame_event_valid", "ring_release_valid", "kill_valid"):
                    if str(getattr(dut, name).value) not in ("0",):
                        self.violations.append(f"{name} not low in reset at cycle {self.cycle}")
                self.outstanding_reads = [0] * CONTEXTS
                self.outstanding_writes = [0] * CONTEXTS
                self.write_queue = {}
                continue
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self._record(True, dut.m_axi_awid, dut.m_axi_awaddr, dut.m_axi_awlen, dut.m_axi_awsize)
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self._record(False, dut.m_axi_arid, dut.m_axi_araddr, dut.m_axi_arlen, dut.m_axi_arsize)
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                ident = int(dut.m_axi_bid.value)
                queue = self.write_queue.get(ident, [])
                request = queue.pop(0) if queue else None
                self.responses.append((self.cycle, ident, int(dut.m_axi_bresp.value), request))
                self.outstanding_writes[ident >> 3] -= 1
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
                self.outstanding_reads[int(dut.m_axi_rid.value) >> 3] -= 1
            if int(dut.frame_event_valid.value):
                self.frame_events.append((self.cycle, int(dut.frame_event_ctx.value),
                                          int(dut.frame_event_index.value)))
            if int(dut.ring_release_valid.value):
                self.releases.append((self.cycle, int(dut.ring_release_ctx.value),
                                      int(dut.ring_release_count.value)))
            if int(dut.kill_valid.value):
                self.kills.append((self.cycle, int(dut.kill_ctx.value), int(dut.kill_event.value)))
            if int(dut.tile_req_valid.value) and int(dut.tile_req_ready.value):
                self.tile_accepts.append((self.cycle, int(dut.tile_ctx.value), int(dut.tile_row.value)))
            if int(dut.tile_rsp_valid.value):
                self.tile_responses.append(dict(
                    cycle=self.cycle, tag=int(dut.tile_rsp_tag.value), row=int(dut.tile_rsp_row.value),
                    beat=int(dut.tile_rsp_beat.value), flushed=int(dut.tile_rsp_flushed.value),
                    data=int(dut.tile_rsp_data.value)))
            for name in PULSES:
                value = int(getattr(dut, name).value)
                if value:
                    for ctx in range(CONTEXTS):
                        if (value >> ctx) & 1:
                            self.pulses[name][ctx] += 1
                            if name == "irq_image_done":
                                self.irq_cycles.append((self.cycle, ctx))

    def _record(self, write, ident, address, length, size):
        transfer = Transfer(self.cycle, write, int(ident.value), int(address.value), int(length.value),
                            int(size.value))
        self.transfers.append(transfer)
        ctx = transfer.ctx
        if write:
            self.write_queue.setdefault(transfer.ident, []).append(transfer)
            self.outstanding_writes[ctx] += 1
            self.most_writes[ctx] = max(self.most_writes[ctx], self.outstanding_writes[ctx])
        else:
            self.outstanding_reads[ctx] += 1
            self.most_reads[ctx] = max(self.most_reads[ctx], self.outstanding_reads[ctx])
        base = self.settings["window_base"][ctx]
        limit = self.settings["window_limit"][ctx]
        if not (base <= transfer.address and transfer.address + transfer.bytes <= limit):
            self.violations.append(f"request outside the window: {transfer}")
        if (transfer.address & 0xFFF) + transfer.bytes > 0x1000:
            self.violations.append(f"burst crosses 4 KB: {transfer}")

    def transfers_of(self, ctx, write=None, traffic_class=None):
        return [t for t in self.transfers if t.ctx == ctx and (write is None or t.write == write)
                and (traffic_class is None or t.traffic_class == traffic_class)]

    def check_clean(self):
        assert not self.violations, self.violations[:5]

    # streams
    async def send_frame(self, ctx, beats, drop=False, gaps=0.0):
        dut = self.dut
        for index, data in enumerate(beats):
            while gaps and self.rng.random() < gaps:
                dut.frame_valid.value = 0
                await RisingEdge(dut.clk)
            dut.frame_valid.value = 1
            dut.frame_ctx.value = ctx
            dut.frame_data.value = data
            dut.frame_last.value = int(index == len(beats) - 1)
            dut.frame_drop.value = int(drop)
            while True:
                await RisingEdge(dut.clk)
                if int(dut.frame_ready.value):
                    break
        dut.frame_valid.value = 0

    async def send_timed(self, stream, ctx, beats):
        """Sends a frame or an image at one beat per cycle; returns the cycles in which a beat was offered and
        not taken."""
        dut = self.dut
        valid, ready = getattr(dut, f"{stream}_valid"), getattr(dut, f"{stream}_ready")
        held = 0
        for index, data in enumerate(beats):
            valid.value = 1
            getattr(dut, f"{stream}_ctx").value = ctx
            getattr(dut, f"{stream}_data").value = data
            getattr(dut, f"{stream}_last").value = int(index == len(beats) - 1)
            if stream == "frame":
                dut.frame_drop.value = 0
            while True:
                await RisingEdge(dut.clk)
                if int(ready.value):
                    break
                held += 1
        valid.value = 0
        return held

    async def send_frame_timed(self, ctx, beats):
        return await self.send_timed("frame", ctx, beats)

    async def send_image(self, ctx, beats, gaps=0.0, ends=True, velocity=None):
        """velocity, when given, marks each beat as a power beat (0), a velocity beat (1) or a beat of the cutoff
        record (2)."""
        dut = self.dut
        for index, data in enumerate(beats):
            while gaps and self.rng.random() < gaps:
                dut.image_valid.value = 0
                await RisingEdge(dut.clk)
            dut.image_valid.value = 1
            dut.image_ctx.value = ctx
            dut.image_data.value = data
            dut.image_velocity.value = int(bool(velocity) and velocity[index] == 1)
            dut.image_record.value = int(bool(velocity) and velocity[index] == 2)
            dut.image_last.value = int(ends and index == len(beats) - 1)
            while True:
                await RisingEdge(dut.clk)
                if int(dut.image_ready.value):
                    break
        dut.image_valid.value = 0
        dut.image_velocity.value = 0
        dut.image_record.value = 0

    async def image_start(self, ctx, velocity=False, record_beats=0):
        await RisingEdge(self.dut.clk)
        self.dut.image_start_valid.value = 1
        self.dut.image_start_ctx.value = ctx
        self.dut.image_start_velocity.value = int(velocity)
        self.dut.image_start_record.value = int(record_beats != 0)
        self.dut.image_start_record_beats.value = record_beats
        await RisingEdge(self.dut.clk)
        self.dut.image_start_valid.value = 0
        self.dut.image_start_velocity.value = 0
        self.dut.image_start_record.value = 0
        self.dut.image_start_record_beats.value = 0

    async def filt_start(self, ctx, frames):
        await RisingEdge(self.dut.clk)
        self.dut.filt_start_valid.value = 1
        self.dut.filt_start_ctx.value = ctx
        self.dut.filt_start_frames.value = frames
        await RisingEdge(self.dut.clk)
        self.dut.filt_start_valid.value = 0

    async def filt_abort(self, ctx):
        self.dut.filt_valid.value = 0
        self.dut.filt_abort_valid.value = 1
        self.dut.filt_abort_ctx.value = ctx
        await RisingEdge(self.dut.clk)
        self.dut.filt_abort_valid.value = 0

    async def send_block(self, ctx, beats, job_last=False, interval=1, count=None):
        """Sends the first count beats of a block, a beat offered every interval cycles at most; returns the cycles
        in which a beat was offered and not taken."""
        dut = self.dut
        held = 0
        count = len(beats) if count is None else count
        for index, data in enumerate(beats[:count]):
            dut.filt_valid.value = 1
            dut.filt_ctx.value = ctx
            dut.filt_data.value = data
            dut.filt_block_last.value = int(index == len(beats) - 1)
            dut.filt_last.value = int(job_last and index == len(beats) - 1)
            while True:
                await RisingEdge(dut.clk)
                if int(dut.filt_ready.value):
                    break
                held += 1
            if interval > 1:
                dut.filt_valid.value = 0
                await ClockCycles(dut.clk, interval - 1)
        dut.filt_valid.value = 0
        return held

    async def tile_read(self, ctx, tag, ring_index, row, tile):
        dut = self.dut
        dut.tile_req_valid.value = 1
        dut.tile_ctx.value = ctx
        dut.tile_tag.value = tag
        dut.tile_ring_index.value = ring_index
        dut.tile_row.value = row
        dut.tile_index.value = tile
        while True:
            await RisingEdge(dut.clk)
            if int(dut.tile_req_ready.value):
                break
        dut.tile_req_valid.value = 0
        return self.cycle

    def random_beats(self, count):
        return [self.rng.getrandbits(512) for _ in range(count)]


def frame_tiles(cols, rows):
    return (cols * rows + 63) // 64


def beats_to_bytes(beats):
    return b"".join(beat.to_bytes(BEAT_BYTES, "little") for beat in beats)

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cycle_watchdog import watched
from dma_env import Environment, beats_to_bytes, frame_tiles, window_of
from dma_model import Program, RingModel

COLS, ROWS = 16, 12
TILES = frame_tiles(COLS, ROWS)
FRAME_BEATS = TILES * 4
FRAME_BYTES = TILES * 256
HELD = 300
QUIET = 100


class BusyTrace:
    """Samples the busy output of one context and the last read beats of its descriptor reads every cycle."""

    def __init__(self, env, ctx):
        self.env = env
        self.ctx = ctx
        self.samples = []
        self.read_ends = []
        self.task = cocotb.start_soon(self._sample())

    async def _sample(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            self.samples.append(self.env.busy(self.ctx))
            if (int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value)
                    and int(dut.m_axi_rid.value) == self.ctx << 3):
                self.read_ends.append(len(self.samples) - 1)

    def stop(self):
        self.task.cancel()

    def check(self, start, label):
        """busy is set from start on, falls exactly once after the last descriptor read and then stays clear."""
        trace = self.samples[start:]
        falls = [index for index in range(1, len(trace)) if trace[index - 1] and not trace[index]]
        assert trace and trace[0], f"{label}: busy clear when the run was cleared"
        assert len(falls) == 1, f"{label}: busy fell {len(falls)} times, at {[start + f for f in falls]}"
        last_read = max(self.read_ends)
        assert start + falls[0] > last_read, f"{label}: busy fell at {start + falls[0]}, read ended {last_read}"
        assert len(trace) - falls[0] >= QUIET, f"{label}: only {len(trace) - falls[0]} quiet cycles sampled"


async def setup(dut, seed):
    env = Environment(dut, seed)
    env.set_memory_latency(1.0, (2, 6))
    await env.start()
    return env


async def held_first_read(env, ctx, kind):
    dut = env.dut
    base, _ = window_of(ctx)
    block = base + 0x100
    buffers = [(FRAME_BYTES, base + 0x10000 + 0x1000 * index, 0) for index in range(3)]
    env.write_block(block, buffers)
    env.reader.slow_ranges.append((block, block + 0x40, (HELD, HELD)))
    pointers = dict(ring_cmdptr=0, image_cmdptr=0, filter_cmdptr=0)
    pointers[kind] = block | len(buffers)
    env.configure(ctx, cols=COLS, rows=ROWS, **pointers)
    trace = BusyTrace(env, ctx)
    await env.run_context(ctx)
    await ClockCycles(dut.clk, 20)
    assert not trace.read_ends, f"{kind}: descriptor read answered before the run was cleared"
    await env.clear_run(ctx)
    start = len(trace.samples)
    await ClockCycles(dut.clk, HELD + QUIET)
    trace.stop()
    assert trace.read_ends, f"{kind}: descriptor read never answered"
    trace.check(start, kind)
    model = Program(env.read_word, block | len(buffers))
    assert model.current()["desc"] == block
    readback = env.cmdptr_readback(ctx, image=(kind == "image_cmdptr"), filtered=(kind == "filter_cmdptr"))
    assert readback == block | len(buffers), f"{kind}: readback {readback:#x}"
    env.reader.slow_ranges.clear()


@cocotb.test()
@watched(1700)
async def test_busy_over_held_descriptor_read(dut):
    """The first descriptor read of each program kind is held past a run clear. busy stays set through the read
    and the head load and then falls once."""
    env = await setup(dut, seed=71)
    for ctx, kind in ((2, "ring_cmdptr"), (5, "image_cmdptr"), (6, "filter_cmdptr")):
        await held_first_read(env, ctx, kind)
    env.check_clean()


@cocotb.test()
@watched(1300)
async def test_busy_over_retire_and_prefetch(dut):
    """A frame that spans a run clear retires the last buffer of a block whose branch has been prefetched. busy
    stays set until the next block's head load and then falls once."""
    env = await setup(dut, seed=72)
    ctx = 4
    base, _ = window_of(ctx)
    first = base + 0x100
    second = base + 0x200
    env.write_block(first, [(FRAME_BYTES, base + 0x10000, 0)], branch=(second, 2))
    env.write_block(second, [(FRAME_BYTES, base + 0x11000, 0), (FRAME_BYTES, base + 0x12000, 0)])
    env.configure(ctx, ring_cmdptr=first | 1, cols=COLS, rows=ROWS)
    model = RingModel(Program(env.read_word, first | 1), TILES, 16)
    trace = BusyTrace(env, ctx)
    await env.run_context(ctx)
    await env.settle(ctx)
    reads = len(trace.read_ends)
    assert reads == 2, f"{reads} descriptor reads before the frame"

    beats = env.random_beats(FRAME_BEATS)
    entry = model.frame()
    sender = cocotb.start_soon(env.send_frame(ctx, beats))
    await ClockCycles(dut.clk, FRAME_BEATS // 2)
    await env.clear_run(ctx)
    start = len(trace.samples)
    await sender
    await ClockCycles(dut.clk, 400)
    trace.stop()
    trace.check(start, "retire")
    assert env.ram.read(entry["address"], FRAME_BYTES) == beats_to_bytes(beats)
    for desc, word in model.statuses.items():
        assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
    assert env.cmdptr_readback(ctx) == second | 2, hex(env.cmdptr_readback(ctx))
    assert env.pulses["frames_written"][ctx] == 1
    env.check_clean()

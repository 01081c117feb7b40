import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cycle_watchdog import watched
from dma_env import STATUS, TILE_BYTES, Environment, frame_tiles
from dma_model import FilteredModel, Program
from test_dma import HOLD_LIMIT, check_status_after_data, layout
from test_dma_filtered import check_filtered, filtered_area, filtered_blocks, send_job

SMALL_COLS, SMALL_ROWS = 8, 8
SMALL_TILES = frame_tiles(SMALL_COLS, SMALL_ROWS)


async def slow_writes(dut, seed, latency):
    env = Environment(dut, seed, per_id_writes=True)
    env.set_memory_latency(1.0, (2, 12))
    env.writer.latency = latency
    await env.start()
    return env


class BusyTrace:
    """Samples the busy output of one context and the status write responses of that context every cycle."""

    def __init__(self, env, ctx):
        self.env = env
        self.ctx = ctx
        self.samples = []
        self.running = True
        self.task = cocotb.start_soon(self._sample())

    async def _sample(self):
        dut = self.env.dut
        status_id = (self.ctx << 3) | STATUS
        while self.running:
            await RisingEdge(dut.clk)
            answered = bool(int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value) and
                            int(dut.m_axi_bid.value) == status_id)
            self.samples.append((self.env.busy(self.ctx), answered))

    def mark(self):
        return len(self.samples)

    def stop(self):
        self.running = False

    def check(self, start, expected):
        """From sample start on, busy is set in every cycle in which one of the expected status words is
        unanswered, falls exactly once and stays clear."""
        answered = sum(hit for _, hit in self.samples[:start])
        falls = []
        for index in range(start, len(self.samples)):
            busy, hit = self.samples[index]
            assert busy or answered >= expected, (
                f"busy clear at sample {index} with {expected - answered} status words unanswered")
            if index > start and self.samples[index - 1][0] and not busy:
                falls.append(index)
            if index > start and not self.samples[index - 1][0] and busy:
                raise AssertionError(f"busy set again at sample {index} after falling at {falls}")
            answered += hit
        assert answered == expected, (answered, expected)
        assert len(falls) == 1, falls
        assert not self.samples[-1][0]


async def clear_in_last_job(env, ctx, jobs):
    """Runs a program of filtered buffers of one or two blocks, sends jobs back to back and clears run inside the
    block of the last one. Checks busy from the first cycle without run on."""
    dut = env.dut
    area, block = filtered_area(ctx), filtered_blocks(ctx)
    frames = 4
    size = frames * TILE_BYTES
    buffers = [((1 + index % 2) * size, area + 0x1000 * index, 1) for index in range(6)]
    env.write_block(block, buffers)
    env.configure(ctx, filter_cmdptr=block | len(buffers), cols=SMALL_COLS, rows=SMALL_ROWS)
    await env.run_context(ctx)
    model = FilteredModel(Program(env.read_word, block | len(buffers)))
    await env.settle(ctx)
    written = []

    # one job with the context settled, so that the later jobs find no status word of it
    await send_job(env, ctx, frames, SMALL_TILES, model, written=written)
    await env.settle(ctx)
    before = len(model.statuses)
    trace = BusyTrace(env, ctx)
    for _ in range(jobs - 1):
        await send_job(env, ctx, frames, SMALL_TILES, model, written=written)

    async def clear_inside_block():
        await ClockCycles(dut.clk, 6)
        await env.clear_run(ctx)
        await RisingEdge(dut.clk)
        return trace.mark()

    clear = cocotb.start_soon(clear_inside_block())
    await send_job(env, ctx, frames, SMALL_TILES, model, written=written, interval=2)
    start = await clear
    await env.settle(ctx)
    await ClockCycles(dut.clk, 200)
    trace.stop()
    await RisingEdge(dut.clk)

    assert len(model.statuses) - before == jobs
    trace.check(start, jobs)
    check_filtered(env, ctx, model, written)
    assert model.drops == 0


@cocotb.test()
@watched(1_760)
async def test_status_busy_after_run_clear(dut):
    """Run is cleared inside a job's block while write responses take 40 to 140 cycles, once with the context
    idle before the job and once behind two jobs whose status words are still queued. Busy stays set until the
    status word of every retired buffer has been answered, then falls once."""
    env = await slow_writes(dut, 71, (40, 140))
    await clear_in_last_job(env, 4, 1)
    await clear_in_last_job(env, 5, 3)
    check_status_after_data(env)
    env.check_clean()


def small_program(env, ctx, count, per_block):
    """A filtered program of count 256-byte descriptors in blocks of per_block; every third raises an interrupt.
    Returns the command pointer."""
    area = filtered_area(ctx)
    base = layout(ctx)["base"] + 0x2000
    starts = list(range(0, count, per_block))
    for number, first in enumerate(starts):
        buffers = [(TILE_BYTES, area + TILE_BYTES * index, int(index % 3 == 0))
                   for index in range(first, min(first + per_block, count))]
        branch = (0, 0)
        if number + 1 < len(starts):
            branch = (base + 0x100 * (number + 1), min(per_block, count - starts[number + 1]))
        env.write_block(base + 0x100 * number, buffers, branch)
    return base | min(per_block, count)


class WalkedModel(FilteredModel):
    def walk(self, count):
        """Retires count buffers too small for the block, as a block does before it is held out."""
        for _ in range(count):
            buffer = self.program.current()
            assert buffer is not None and self.fill + self.block_bytes > buffer["count"], buffer
            self._retire()


@cocotb.test()
@watched(2_060)
async def test_status_small_buffers(dut):
    """Jobs of one block walk a filtered program of 60 descriptors of 256 bytes, in blocks of eight, with blocks
    of 4 and of 8 frames and write responses of 30 to 60 cycles. Every buffer is retired empty with its status
    word, and every status response is counted against its own word. A block that waits for status room past
    the hold limit is dropped, and the next job's block walks on."""
    env = await slow_writes(dut, 72, (30, 60))
    for ctx, frames in ((3, 4), (6, 8)):
        cmdptr = small_program(env, ctx, 60, 8)
        env.configure(ctx, filter_cmdptr=cmdptr, cols=SMALL_COLS, rows=SMALL_ROWS)
        await env.run_context(ctx)
        model = WalkedModel(Program(env.read_word, cmdptr))
        await env.settle(ctx)
        for _ in range(8):
            before = len(env.transfers_of(ctx, True, STATUS))
            held = await send_job(env, ctx, frames, SMALL_TILES)
            await env.settle(ctx)
            retired = len(env.transfers_of(ctx, True, STATUS)) - before
            dut._log.info(f"context {ctx}: block held {held} cycles, {retired} buffers retired")
            # a block left with a buffer was held out, which takes at least the hold limit
            model.start(frames)
            model.walk(retired)
            if model.program.current() is not None:
                assert held[0] >= HOLD_LIMIT, held
            assert model.block(held_out=model.program.current() is not None) is None
            model.end()
            if model.program.current() is None:
                break
        assert len(model.statuses) == 60, len(model.statuses)
        check_filtered(env, ctx, model, [])
        statuses = env.transfers_of(ctx, True, STATUS)
        assert len(statuses) == 60, len(statuses)
        answered = [entry for entry in env.responses if entry[3] is not None and entry[3].ctx == ctx and
                    entry[3].traffic_class == STATUS]
        assert len(answered) == 60 and all(resp == 0 for _, _, resp, _ in answered)
        for name in ("images_written", "irq_image_done", "velocities_skipped", "irq_record_skipped"):
            assert env.pulses[name][ctx] == 0, (name, env.pulses[name][ctx])
        assert env.cmdptr_readback(ctx, filtered=True) == 0, hex(env.cmdptr_readback(ctx, filtered=True))
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()

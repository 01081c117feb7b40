import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cycle_watchdog import watched
from dma_env import (DESCRIPTOR, EVENTS, FILTERED, FRAME, STATUS, TILE_BYTES, Environment, beats_to_bytes,
                     frame_tiles, window_of)
from dma_model import FilteredModel, ImageModel, Program, RingModel, record_bytes, status_word, velocity_bytes
from test_dma import (COLS, FRAME_BEATS, FRAME_BYTES, HOLD_LIMIT, ROWS, TILE_BEATS, TILES, Scoreboard,
                      check_status_after_data, kill_case, layout, setup)


# a block head waits for the intake's decision, and a held block is let go a few register stages after its
# 256th counted cycle, so four cycles are allowed for either
HOLD_SLACK = 4


def filtered_area(ctx):
    return layout(ctx)["base"] + 0x60000


def filtered_blocks(ctx):
    return layout(ctx)["blocks"] + 0xC00


async def send_job(env, ctx, frames, tiles, model=None, interval=1, written=None, before_block=None):
    """Sends one job of tiles blocks of frames x 4 beats. The model places each block as it is sent, and written
    collects (address, beats) of the blocks it places. Returns the cycles each block was held."""
    await env.filt_start(ctx, frames)
    if model is not None:
        model.start(frames)
    held = []
    for tile in range(tiles):
        if before_block is not None:
            await before_block(tile)
        beats = env.random_beats(TILE_BEATS * frames)
        if model is not None:
            address = model.block()
            if address is not None and written is not None:
                written.append((address, beats))
        held.append(await env.send_block(ctx, beats, job_last=tile == tiles - 1, interval=interval))
    if model is not None:
        model.end()
    return held


def check_filtered(env, ctx, model, written):
    for address, beats in written:
        assert env.ram.read(address, len(beats) * 64) == beats_to_bytes(beats), f"block at {address:#x} differs"
    for desc, word in model.statuses.items():
        assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
    assert env.pulses["blocks_written"][ctx] == len(model.written), (env.pulses["blocks_written"][ctx],
                                                                      len(model.written))
    assert env.pulses["blocks_dropped"][ctx] == model.drops, (env.pulses["blocks_dropped"][ctx], model.drops)
    assert env.pulses["irq_block_dropped"][ctx] == model.drops
    assert env.pulses["irq_filter_done"][ctx] == model.irqs, (env.pulses["irq_filter_done"][ctx], model.irqs)
    # status words of the program in buffer order
    order = [t.address - 12 for t in env.transfers_of(ctx, True, STATUS) if t.address - 12 in model.statuses]
    assert order == list(model.statuses), ([hex(a) for a in order], [hex(a) for a in model.statuses])


@cocotb.test()
@watched(510)
async def test_filtered_buffer_fill(dut):
    """Blocks fill filtered buffers across two descriptor blocks, a buffer too small for one block is retired
    empty, every job starts in a new buffer, and a job that finds the program ended drops its blocks."""
    env = await setup(dut, seed=61)
    ctx = 2
    lay = layout(ctx)
    area, block_a = filtered_area(ctx), filtered_blocks(ctx)
    block_b = block_a + 0x100
    frames = 4
    size = frames * TILE_BYTES
    env.write_block(block_a, [(2 * size, area, 1), (size + 512, area + 0x1000, 0), (512, area + 0x2000, 1)],
                    branch=(block_b, 2))
    env.write_block(block_b, [(4 * size, area + 0x3000, 1), (3 * size, area + 0x5000, 0)])
    env.write_block(lay["blocks"], [(2 * FRAME_BYTES, lay["ring"], 0), (2 * FRAME_BYTES, lay["ring"] + 0x1000, 1)])
    env.configure(ctx, ring_cmdptr=lay["blocks"] | 2, filter_cmdptr=block_a | 3, cols=COLS, rows=ROWS,
                  ring_frames=8)
    await env.run_context(ctx)
    model = FilteredModel(Program(env.read_word, block_a | 3))
    ring = RingModel(Program(env.read_word, lay["blocks"] | 2), TILES, 8)
    await env.settle(ctx)
    written, sent = [], []

    async def frames_beside():
        for _ in range(4):
            beats = env.random_beats(FRAME_BEATS)
            ring.frame()
            sent.append(beats)
            await env.send_frame(ctx, beats, gaps=0.3)

    task = cocotb.start_soon(frames_beside())
    for _ in range(4):
        await send_job(env, ctx, frames, TILES, model, written=written)
        await env.settle(ctx)
    await task
    await env.settle(ctx)
    assert model.drops == TILES, model.drops
    check_filtered(env, ctx, model, written)
    Scoreboard("scoreboard", None, env).check_frames(ctx, ring, sent)
    assert env.cmdptr_readback(ctx, filtered=True) == 0, hex(env.cmdptr_readback(ctx, filtered=True))
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(470)
async def test_filtered_end_and_wake(dut):
    """A job that finds the program ended drops the rest of its blocks, a wake in the middle of a job takes effect
    at the next job, which starts at tile 0 in the new buffer, and the image and ring programs go on."""
    env = await setup(dut, seed=62)
    ctx = 5
    lay = layout(ctx)
    area, block_a = filtered_area(ctx), filtered_blocks(ctx)
    block_b = block_a + 0x100
    frames = 4
    size = frames * TILE_BYTES
    env.write_block(block_a, [(2 * size, area, 0)])
    image_block = lay["blocks"] + 0x800
    env.write_block(image_block, [(FRAME_BYTES, lay["images"] + 0x1000 * i, 1) for i in range(3)])
    env.write_block(lay["blocks"], [(4 * FRAME_BYTES, lay["ring"], 0)])
    env.configure(ctx, ring_cmdptr=lay["blocks"] | 1, image_cmdptr=image_block | 3, filter_cmdptr=block_a | 1,
                  cols=COLS, rows=ROWS, ring_frames=8)
    await env.run_context(ctx)
    model = FilteredModel(Program(env.read_word, block_a | 1))
    images = ImageModel(Program(env.read_word, image_block | 3), TILES)
    ring = RingModel(Program(env.read_word, lay["blocks"] | 1), TILES, 8)
    await env.settle(ctx)
    written, sent, shown = [], [], []

    async def image_and_frames():
        beats = env.random_beats(FRAME_BEATS)
        shown.append((images.image(False), beats))
        await env.image_start(ctx)
        await env.send_image(ctx, beats, gaps=0.3)
        for _ in range(2):
            beats = env.random_beats(FRAME_BEATS)
            ring.frame()
            sent.append(beats)
            await env.send_frame(ctx, beats, gaps=0.3)

    # first job: two blocks fill the only buffer, the third finds the program ended
    task = cocotb.start_soon(image_and_frames())
    await send_job(env, ctx, frames, TILES, model, written=written)
    await task
    await env.settle(ctx)
    assert model.drops == 1
    assert env.cmdptr_readback(ctx, filtered=True) == 0

    # a block is appended, and the wake comes after the second job's first block was dropped
    env.write_block(block_b, [(4 * size, area + 0x2000, 1)])
    env.set_branch(block_a, 1, (block_b, 1))

    async def wake_after_first(tile):
        if tile == 1:
            await env.wake(ctx)
            model.program.wake()
            await env.settle(ctx)

    await send_job(env, ctx, frames, TILES, model, written=written, before_block=wake_after_first)
    await env.settle(ctx)
    assert model.drops == 1 + TILES
    assert env.cmdptr_readback(ctx, filtered=True) == block_b | 1, hex(env.cmdptr_readback(ctx, filtered=True))
    task = cocotb.start_soon(image_and_frames())
    before = len(written)
    await send_job(env, ctx, frames, TILES, model, written=written)
    await task
    await env.settle(ctx)
    assert [address for address, _ in written[before:]] == [area + 0x2000 + size * tile for tile in range(TILES)]
    check_filtered(env, ctx, model, written)
    assert env.read_word(block_b + 12) & (1 << 25), "drop-before missing after the dropped blocks"
    for address, beats in shown:
        assert env.ram.read(address, FRAME_BYTES) == beats_to_bytes(beats)
    for desc, word in images.statuses.items():
        assert env.read_word(desc + 12) == word
    assert env.pulses["images_written"][ctx] == 2 and env.pulses["images_dropped"][ctx] == 0
    Scoreboard("scoreboard", None, env).check_frames(ctx, ring, sent)
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(190)
async def test_filtered_wake_stale(dut):
    """Wake after a stale prefetch: the filtered program finds the block appended after the prefetched one."""
    env = await setup(dut, seed=63)
    ctx = 3
    area, a = filtered_area(ctx), filtered_blocks(ctx)
    b, c = a + 0x100, a + 0x200
    frames = 4
    size = frames * TILE_BYTES
    env.write_block(a, [(size, area, 0)], branch=(b, 1))
    env.write_block(b, [(size, area + 0x1000, 0)])
    env.write_block(c, [(2 * size, area + 0x2000, 1)])
    env.configure(ctx, filter_cmdptr=a | 1, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    model = FilteredModel(Program(env.read_word, a | 1))
    await env.settle(ctx)
    fetched = [t.address for t in env.transfers_of(ctx, False, DESCRIPTOR)]
    assert (b & ~63) in fetched, "block B was not prefetched"
    env.set_branch(b, 1, (c, 1))
    await env.wake(ctx)
    model.program.wake()
    written = []
    await send_job(env, ctx, frames, TILES, model, written=written)
    await env.settle(ctx)
    assert model.drops == 0 and len(written) == TILES
    assert written[-1][0] == area + 0x2000
    check_filtered(env, ctx, model, written)
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(800)
async def test_filtered_hold_limit(dut):
    """Slow write responses at a write limit of 1 make a filtered block hold the stream for the limit. The block
    is cut, the rest of its job is dropped, its buffer is retired at the job's end, the next job is written in
    full, and the frames of another context keep their pace."""
    env = Environment(dut, 64, per_id_writes=True)
    env.set_memory_latency(1.0, (2, 12))
    await env.start()
    slow, fast = 0, 1
    area, block = filtered_area(slow), filtered_blocks(slow)
    frames = 16
    size = frames * TILE_BYTES
    env.write_block(block, [(TILES * size, area, 1), (TILES * size, area + 0x4000, 1)])
    env.configure(slow, filter_cmdptr=block | 2, cols=COLS, rows=ROWS, write_limit=1)
    lay = layout(fast)
    env.write_block(lay["blocks"], [(8 * FRAME_BYTES, lay["ring"], 0)])
    env.configure(fast, ring_cmdptr=lay["blocks"] | 1, cols=COLS, rows=ROWS, ring_frames=16)
    for ctx in (slow, fast):
        await env.run_context(ctx)
    model = FilteredModel(Program(env.read_word, block | 2))
    ring = RingModel(Program(env.read_word, lay["blocks"] | 1), TILES, 16)
    await env.settle()
    env.writer.slow_ranges.append((area, area + 0x4000, (300, 400)))

    sent, solo, beside = [], [], []
    for _ in range(2):
        beats = env.random_beats(FRAME_BEATS)
        ring.frame()
        sent.append(beats)
        solo.append(await env.send_frame_timed(fast, beats))

    async def frames_beside():
        for _ in range(6):
            beats = env.random_beats(FRAME_BEATS)
            ring.frame()
            sent.append(beats)
            beside.append(await env.send_frame_timed(fast, beats))
            await ClockCycles(dut.clk, 40)

    task = cocotb.start_soon(frames_beside())
    blocks = []
    await env.filt_start(slow, frames)
    held = []
    for tile in range(TILES):
        beats = env.random_beats(TILE_BEATS * frames)
        blocks.append(beats)
        held.append(await env.send_block(slow, beats, job_last=tile == TILES - 1))
    await task
    await env.settle(limit=60000)

    # the first block took its buffer and was cut, so the model places and cuts it
    model.start(frames)
    landed = env.ram.read(area, size) == beats_to_bytes(blocks[0])
    assert not landed, "the first block was written in full"
    assert held[0] >= HOLD_LIMIT, held
    model.block(cut=True)
    for _ in range(1, TILES):
        assert model.block() is None
    model.end()
    dut._log.info(f"filtered blocks held {held} cycles, frames beside held {beside}, alone {solo}")
    assert env.most_writes[slow] <= 1

    env.writer.slow_ranges.clear()
    env.configure(slow, filter_cmdptr=block | 2, cols=COLS, rows=ROWS, write_limit=8)
    written = []
    await send_job(env, slow, frames, TILES, model, written=written)
    await env.settle(limit=60000)
    assert [address for address, _ in written] == [area + 0x4000 + size * tile for tile in range(TILES)]
    check_filtered(env, slow, model, written)
    assert env.read_word(block + 12) == status_word(TILES * size, False, True)
    Scoreboard("scoreboard", None, env).check_frames(fast, ring, sent)
    assert max(beside) <= max(solo) + 2 * TILE_BEATS, (solo, beside)
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(1_850)
async def test_filtered_hold_fetch(dut):
    """A filtered block that waits for its program's next descriptor block, fetched at a read latency far above
    the hold limit, is dropped at the limit with the rest of its job. The stream is then taken at full rate,
    another context's frames and image keep their pace, and the next job starts in the fetched buffer."""
    env = await setup(dut, seed=71, ready=1.0, write_pause=0.0)
    slow, fast = 6, 3
    area, block_a = filtered_area(slow), filtered_blocks(slow)
    block_b = block_a + 0x100
    frames = 4
    size = frames * TILE_BYTES
    fetch_latency = (1500, 1600)
    env.write_block(block_a, [(TILES * size, area, 0), (TILES * size, area + 0x1000, 0)], branch=(block_b, 1))
    env.write_block(block_b, [(TILES * size, area + 0x2000, 1)])
    env.reader.slow_ranges.append((block_b, block_b + 64, fetch_latency))
    env.configure(slow, filter_cmdptr=block_a | 2, cols=COLS, rows=ROWS)
    lay = layout(fast)
    image_block = lay["blocks"] + 0x800
    env.write_block(lay["blocks"], [(8 * FRAME_BYTES, lay["ring"], 0)])
    env.write_block(image_block, [(FRAME_BYTES, lay["images"] + 0x1000 * i, 1) for i in range(2)])
    env.configure(fast, ring_cmdptr=lay["blocks"] | 1, image_cmdptr=image_block | 2, cols=COLS, rows=ROWS,
                  ring_frames=16)
    for ctx in (slow, fast):
        await env.run_context(ctx)
    model = FilteredModel(Program(env.read_word, block_a | 2))
    ring = RingModel(Program(env.read_word, lay["blocks"] | 1), TILES, 16)
    images = ImageModel(Program(env.read_word, image_block | 2), TILES)
    await env.settle()

    # pace of the other context alone
    sent, shown = [], []
    solo = []
    for _ in range(2):
        beats = env.random_beats(FRAME_BEATS)
        ring.frame()
        sent.append(beats)
        solo.append(await env.send_frame_timed(fast, beats))
    beats = env.random_beats(FRAME_BEATS)
    shown.append((images.image(False), beats))
    await env.image_start(fast)
    solo.append(await env.send_timed("image", fast, beats))

    # two jobs fill block A, and retiring its first buffer starts the slow fetch of block B
    written = []
    for _ in range(2):
        await send_job(env, slow, frames, TILES, model, written=written)
    assert [address for address, _ in written] == [area + size * tile for tile in range(TILES)] + \
        [area + 0x1000 + size * tile for tile in range(TILES)], [hex(address) for address, _ in written]
    fetches = [t for t in env.transfers_of(slow, False, DESCRIPTOR) if t.address == block_b]
    assert len(fetches) == 1, [hex(t.address) for t in env.transfers_of(slow, False, DESCRIPTOR)]
    while env.pulses["blocks_written"][slow] < 2 * TILES:
        await RisingEdge(dut.clk)
        assert env.cycle - fetches[0].cycle < fetch_latency[0] // 2, "job of block A outlasted the fetch"

    # the third job meets the fetch in flight, with the other context's streams beside it
    beside = []

    async def streams_beside():
        for _ in range(3):
            beats = env.random_beats(FRAME_BEATS)
            ring.frame()
            sent.append(beats)
            beside.append(await env.send_frame_timed(fast, beats))
        beats = env.random_beats(FRAME_BEATS)
        shown.append((images.image(False), beats))
        await env.image_start(fast)
        beside.append(await env.send_timed("image", fast, beats))

    task = cocotb.start_soon(streams_beside())
    start = env.cycle
    held = await send_job(env, slow, frames, TILES)
    span = env.cycle - start
    in_flight = env.cycle - fetches[0].cycle
    await task
    dut._log.info(f"blocks held {held} cycles, job took {span} cycles, fetch {in_flight} cycles old at its end, "
                  f"other context held {beside} beside and {solo} alone")
    assert HOLD_LIMIT <= held[0] <= HOLD_LIMIT + HOLD_SLACK, held
    assert in_flight < fetch_latency[0], "the fetch of block B returned before the job ended"
    assert max(held[1:]) <= HOLD_SLACK, held
    assert span <= HOLD_LIMIT + TILES * (TILE_BEATS * frames + HOLD_SLACK) + 2, span
    assert max(beside) <= max(solo) + 2 * TILE_BEATS, (solo, beside)
    assert env.pulses["blocks_dropped"][slow] == TILES, env.pulses["blocks_dropped"][slow]
    assert not [t for t in env.transfers_of(slow, True, FILTERED) if t.address >= area + 0x2000]
    model.start(frames)
    assert model.block(held_out=True) is None
    for _ in range(1, TILES):
        assert model.block() is None
    model.end()

    # the fetch returns, and the next job starts in block B's buffer
    await env.settle(limit=60000)
    before = len(written)
    await send_job(env, slow, frames, TILES, model, written=written)
    await env.settle()
    assert [address for address, _ in written[before:]] == [area + 0x2000 + size * tile for tile in range(TILES)]
    assert model.drops == TILES, model.drops
    check_filtered(env, slow, model, written)
    assert env.read_word(block_b + 12) == status_word(0, True, True), hex(env.read_word(block_b + 12))
    Scoreboard("scoreboard", None, env).check_frames(fast, ring, sent)
    for address, beats in shown:
        assert env.ram.read(address, FRAME_BYTES) == beats_to_bytes(beats)
    for desc, word in images.statuses.items():
        assert env.read_word(desc + 12) == word
    assert env.pulses["images_written"][fast] == 2 and env.pulses["images_dropped"][fast] == 0
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(880)
async def test_filtered_hold_record_room(dut):
    """Write responses far slower than the hold limit leave a context with three blocks due, well below its write
    limit. The first block of the next job waits for record room, is dropped at the limit with the rest of its
    job, another context's frames keep their pace, and the job after that starts in a new buffer."""
    env = Environment(dut, 72, per_id_writes=True)
    env.set_memory_latency(1.0, (2, 12))
    await env.start()
    slow, fast = 5, 2
    area, block = filtered_area(slow), filtered_blocks(slow)
    frames = 1
    size = frames * TILE_BYTES
    response_latency = (600, 700)
    env.write_block(block, [(4 * size, area, 0), (4 * size, area + 0x1000, 1)])
    env.configure(slow, filter_cmdptr=block | 2, cols=COLS, rows=ROWS, write_limit=8)
    lay = layout(fast)
    env.write_block(lay["blocks"], [(8 * FRAME_BYTES, lay["ring"], 0)])
    env.configure(fast, ring_cmdptr=lay["blocks"] | 1, cols=COLS, rows=ROWS, ring_frames=16)
    for ctx in (slow, fast):
        await env.run_context(ctx)
    model = FilteredModel(Program(env.read_word, block | 2))
    ring = RingModel(Program(env.read_word, lay["blocks"] | 1), TILES, 16)
    await env.settle()
    env.writer.slow_ranges.append((area, area + 0x1000, response_latency))

    sent, solo, beside = [], [], []
    for _ in range(2):
        beats = env.random_beats(FRAME_BEATS)
        ring.frame()
        sent.append(beats)
        solo.append(await env.send_frame_timed(fast, beats))

    # first job, three blocks whose responses stay due
    written = []
    first = await send_job(env, slow, frames, TILES, model, written=written)
    assert [address for address, _ in written] == [area + size * tile for tile in range(TILES)]
    assert max(first) <= HOLD_SLACK, first

    async def frames_beside():
        for _ in range(3):
            beats = env.random_beats(FRAME_BEATS)
            ring.frame()
            sent.append(beats)
            beside.append(await env.send_frame_timed(fast, beats))

    # second job waits for record room
    task = cocotb.start_soon(frames_beside())
    start = env.cycle
    held = await send_job(env, slow, frames, TILES)
    span = env.cycle - start
    due = env.pulses["blocks_written"][slow]
    await task
    dut._log.info(f"blocks held {held} cycles, job took {span} cycles with {due} blocks answered, other context "
                  f"held {beside} beside and {solo} alone, at most {env.most_writes[slow]} writes outstanding")
    assert HOLD_LIMIT <= held[0] <= HOLD_LIMIT + HOLD_SLACK, held
    assert max(held[1:]) <= HOLD_SLACK, held
    assert due == 0, "the first job's blocks were answered before the second job ended"
    assert env.most_writes[slow] < 8
    assert span <= HOLD_LIMIT + TILES * (TILE_BEATS * frames + HOLD_SLACK) + 2, span
    assert max(beside) <= max(solo) + 2 * TILE_BEATS, (solo, beside)
    assert env.pulses["blocks_dropped"][slow] == TILES, env.pulses["blocks_dropped"][slow]
    model.start(frames)
    assert model.block(held_out=True) is None
    for _ in range(1, TILES):
        assert model.block() is None
    model.end()

    # third job in the next buffer once the responses are in
    await env.settle(limit=60000)
    before = len(written)
    await send_job(env, slow, frames, TILES, model, written=written)
    await env.settle()
    assert [address for address, _ in written[before:]] == [area + 0x1000 + size * tile for tile in range(TILES)]
    assert model.drops == TILES, model.drops
    check_filtered(env, slow, model, written)
    assert env.read_word(block + 12) == status_word(size, True, False), hex(env.read_word(block + 12))
    assert env.read_word(block + 28) == status_word(size, True, True), hex(env.read_word(block + 28))
    Scoreboard("scoreboard", None, env).check_frames(fast, ring, sent)
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(16_500)
async def test_filtered_pace_low_limit(dut):
    """Small blocks (N = 32) at one beat in 16 cycles, a write limit of 2 and ordinary write latency: nothing
    is dropped and no block holds the stream."""
    env = await setup(dut, seed=65)
    ctx = 4
    cols, rows = 16, 16
    tiles = frame_tiles(cols, rows)
    area, block = filtered_area(ctx), filtered_blocks(ctx)
    frames = 32
    size = frames * TILE_BYTES
    env.write_block(block, [(2 * size, area + 2 * size * i, i & 1) for i in range(4)])
    env.configure(ctx, filter_cmdptr=block | 4, cols=cols, rows=rows, write_limit=2)
    await env.run_context(ctx)
    model = FilteredModel(Program(env.read_word, block | 4))
    await env.settle(ctx)
    written = []
    held = []
    for _ in range(2):
        held += await send_job(env, ctx, frames, tiles, model, interval=16, written=written)
    await env.settle(ctx)
    dut._log.info(f"blocks held the stream at most {max(held)} cycles")
    assert model.drops == 0 and len(written) == 2 * tiles
    assert max(held) < 16, held
    check_filtered(env, ctx, model, written)
    assert env.most_writes[ctx] <= 2
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(1_620)
async def test_filtered_slow_w_channel(dut):
    """A W channel that takes one beat in 64 cycles refuses filtered blocks for longer than the hold limit while
    their context is at a write limit of 2. Most of these cycles pass with no burst of the block waiting to be
    issued, so they are the bus's and no block is dropped."""
    env = Environment(dut, 67, per_id_writes=True)
    env.set_memory_latency(1.0, (2, 12))
    await env.start()
    ctx = 6
    area, block = filtered_area(ctx), filtered_blocks(ctx)
    frames = 2
    env.write_block(block, [(TILES * frames * TILE_BYTES, area, 1)])
    env.configure(ctx, filter_cmdptr=block | 1, cols=COLS, rows=ROWS, write_limit=2)
    await env.run_context(ctx)
    model = FilteredModel(Program(env.read_word, block | 1))
    await env.settle(ctx)

    env.writer.w_period = 64
    written = []
    refused = await send_job(env, ctx, frames, TILES, model, written=written)
    await env.settle(ctx)
    dut._log.info(f"filtered blocks refused behind the W channel for {refused} cycles")
    assert env.pulses["blocks_dropped"][ctx] == 0, refused
    assert min(refused[1:]) > HOLD_LIMIT, refused
    assert model.drops == 0 and len(written) == TILES
    check_filtered(env, ctx, model, written)
    assert env.most_writes[ctx] <= 2
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(300)
async def test_filtered_bus_error_and_window(dut):
    """An error response to a filtered write and a filtered burst past the window kill their contexts. The rest of
    the job is taken at full rate, no status is written for the open buffer, and another context's frames are
    all written."""
    env = await setup(dut, seed=66)
    frames = 4
    size = frames * TILE_BYTES
    other = 7
    lay = layout(other)
    env.write_block(lay["blocks"], [(8 * FRAME_BYTES, lay["ring"], 0)])
    env.configure(other, ring_cmdptr=lay["blocks"] | 1, cols=COLS, rows=ROWS, ring_frames=16)
    await env.run_context(other)
    ring = RingModel(Program(env.read_word, lay["blocks"] | 1), TILES, 16)
    sent = []

    async def frames_beside(count):
        for _ in range(count):
            beats = env.random_beats(FRAME_BEATS)
            ring.frame()
            sent.append(beats)
            await env.send_frame(other, beats, gaps=0.3)

    # error response in the second block
    ctx = 6
    area, block = filtered_area(ctx), filtered_blocks(ctx)
    env.write_block(block, [(4 * size, area, 1)])
    env.configure(ctx, filter_cmdptr=block | 1, cols=COLS, rows=ROWS)
    env.write_error_ranges.append((area + size + 64, area + size + 128))
    await env.run_context(ctx)
    await env.settle(ctx)
    task = cocotb.start_soon(frames_beside(4))
    await env.filt_start(ctx, frames)
    first = env.random_beats(TILE_BEATS * frames)
    await env.send_block(ctx, first)
    await env.send_block(ctx, env.random_beats(TILE_BEATS * frames))
    await kill_case(env, ctx, "data_write")
    start = env.cycle
    held = await env.send_block(ctx, env.random_beats(TILE_BEATS * frames), job_last=True)
    assert held <= 1 and env.cycle - start <= TILE_BEATS * frames + 2, (held, env.cycle - start)
    await task
    await env.settle()
    assert env.read_word(block + 12) == 0, "status written for the buffer of a killed job"
    assert env.ram.read(area, size) == beats_to_bytes(first)
    assert env.pulses["blocks_written"][ctx] <= 1 and env.pulses["blocks_dropped"][ctx] == 0
    assert env.pulses["irq_filter_done"][ctx] == 0

    # a buffer whose first block ends past the window limit
    ctx = 3
    lay3 = layout(ctx)
    block = filtered_blocks(ctx)
    env.write_block(block, [(4 * size, lay3["limit"] - 512, 0)])
    env.configure(ctx, filter_cmdptr=block | 1, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    await env.settle(ctx)
    env.kills.clear()
    task = cocotb.start_soon(frames_beside(3))
    await env.filt_start(ctx, frames)
    await env.send_block(ctx, env.random_beats(TILE_BEATS * frames))
    await kill_case(env, ctx, "window")
    for tile in range(1, TILES):
        start = env.cycle
        await env.send_block(ctx, env.random_beats(TILE_BEATS * frames), job_last=tile == TILES - 1)
        assert env.cycle - start <= TILE_BEATS * frames + 2
    await task
    await env.settle()
    assert len(env.transfers_of(ctx, True, FILTERED)) == 2
    assert env.read_word(block + 12) == 0
    Scoreboard("scoreboard", None, env).check_frames(other, ring, sent)
    assert not env.violations, env.violations[:3]


@cocotb.test()
@watched(730)
async def test_filtered_abort(dut):
    """An abort in the middle of a block ends the job without a status, and the next job writes the same buffer
    from its start."""
    env = await setup(dut, seed=67)
    ctx = 1
    area, block = filtered_area(ctx), filtered_blocks(ctx)
    frames = 4
    size = frames * TILE_BYTES
    env.write_block(block, [(4 * size, area, 1), (4 * size, area + 0x2000, 1)])
    env.configure(ctx, filter_cmdptr=block | 2, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    model = FilteredModel(Program(env.read_word, block | 2))
    await env.settle(ctx)
    await env.filt_start(ctx, frames)
    model.start(frames)
    beats = env.random_beats(TILE_BEATS * frames)
    assert model.block() == area
    await env.send_block(ctx, beats)
    partial = env.random_beats(TILE_BEATS * frames)
    await env.send_block(ctx, partial, count=9)
    await env.filt_abort(ctx)
    model.abort()
    await env.settle(ctx)
    assert env.read_word(block + 12) == 0
    assert env.pulses["blocks_written"][ctx] == 1
    written = []
    await send_job(env, ctx, frames, TILES, model, written=written)
    await env.settle(ctx)
    assert [address for address, _ in written] == [area + size * tile for tile in range(TILES)]
    check_filtered(env, ctx, model, written)

    # an abort while the first block waits for a slow descriptor fetch
    ctx = 2
    area, block = filtered_area(ctx), filtered_blocks(ctx)
    env.write_block(block, [(4 * size, area, 1)])
    env.reader.slow_ranges.append((block, block + 64, (300, 400)))
    env.configure(ctx, filter_cmdptr=block | 1, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    model = FilteredModel(Program(env.read_word, block | 1))
    await env.filt_start(ctx, frames)
    dut.filt_valid.value = 1
    dut.filt_ctx.value = ctx
    dut.filt_data.value = 0
    dut.filt_block_last.value = 0
    dut.filt_last.value = 0
    await ClockCycles(dut.clk, 40)
    assert not int(dut.filt_ready.value), "a block was taken before its buffer arrived"
    await env.filt_abort(ctx)
    await env.settle(ctx)
    written = []
    await send_job(env, ctx, frames, TILES, model, written=written)
    await env.settle(ctx)
    assert [address for address, _ in written] == [area + size * tile for tile in range(TILES)]
    check_filtered(env, ctx, model, written)
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(810)
async def test_filtered_abort_beside_fast(dut):
    """A block of a context at a write limit of 1, with write responses slower than the hold limit, is aborted
    with bursts still queued. The next job of a fast context waits at most the hold limit for them and is
    written in full, and the slow context's next job writes its buffer from the start."""
    env = Environment(dut, 71, per_id_writes=True)
    env.set_memory_latency(1.0, (2, 12))
    await env.start()
    slow, fast = 0, 3
    frames = 16
    size = frames * TILE_BYTES
    models = {}
    for ctx in (slow, fast):
        area, block = filtered_area(ctx), filtered_blocks(ctx)
        env.write_block(block, [(TILES * size, area, 1), (TILES * size, area + 0x4000, 1)])
        env.configure(ctx, filter_cmdptr=block | 2, cols=COLS, rows=ROWS, write_limit=1 if ctx == slow else 8)
        await env.run_context(ctx)
        models[ctx] = FilteredModel(Program(env.read_word, block | 2))
    await env.settle()
    slow_area = filtered_area(slow)
    env.writer.slow_ranges.append((slow_area, slow_area + 0x8000, (300, 400)))

    # the first burst is issued and the next two wait in the packer for the slow context's write limit
    await env.filt_start(slow, frames)
    models[slow].start(frames)
    await env.send_block(slow, env.random_beats(TILE_BEATS * frames), count=10)
    await env.filt_abort(slow)
    models[slow].abort()

    written = []
    held = await send_job(env, fast, frames, TILES, models[fast], written=written)
    await env.settle(limit=60000)
    dut._log.info(f"fast blocks held {held} cycles behind the aborted block")
    assert max(held) <= HOLD_LIMIT + HOLD_SLACK + TILE_BEATS * frames, held
    check_filtered(env, fast, models[fast], written)
    assert env.read_word(filtered_blocks(slow) + 12) == 0
    assert env.pulses["blocks_written"][slow] == 0
    assert env.pulses["blocks_dropped"][slow] == 0

    assert env.most_writes[slow] <= 1

    env.writer.slow_ranges.clear()
    env.configure(slow, filter_cmdptr=filtered_blocks(slow) | 2, cols=COLS, rows=ROWS, write_limit=8)
    written = []
    await send_job(env, slow, frames, TILES, models[slow], written=written)
    await env.settle(limit=60000)
    assert [address for address, _ in written] == [slow_area + size * tile for tile in range(TILES)]
    check_filtered(env, slow, models[slow], written)
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(520)
async def test_filtered_abort_in_drain(dut):
    """A job of one-frame blocks is aborted while its second block waits for the write limit. The next job's
    first beat waits until that block is cut at the hold limit, and the job is then written from the start of
    the same buffer."""
    env = Environment(dut, 79, per_id_writes=True)
    env.set_memory_latency(1.0, (2, 12))
    await env.start()
    ctx = 2
    area, block = filtered_area(ctx), filtered_blocks(ctx)
    env.write_block(block, [(4 * TILE_BYTES, area, 1), (4 * TILE_BYTES, area + 0x2000, 1)])
    env.configure(ctx, filter_cmdptr=block | 2, cols=COLS, rows=ROWS, write_limit=1)
    await env.run_context(ctx)
    model = FilteredModel(Program(env.read_word, block | 2))
    await env.settle()

    # the first block's response comes well after the cut of the second, which is then discarded
    env.writer.slow_ranges.append((area, area + TILE_BYTES, (340, 400)))
    await env.filt_start(ctx, 1)
    model.start(1)
    for _ in range(2):
        model.block()
        await env.send_block(ctx, env.random_beats(TILE_BEATS))
    model.written.pop()
    await env.filt_abort(ctx)
    model.abort()
    while not env.writer.responses:
        await RisingEdge(dut.clk)
    env.writer.slow_ranges.clear()

    written = []
    held = await send_job(env, ctx, 1, TILES, model, written=written)
    await env.settle(limit=20000)
    dut._log.info(f"next job's blocks held {held} cycles")
    assert held[0] >= HOLD_LIMIT, held
    assert [address for address, _ in written] == [area + TILE_BYTES * tile for tile in range(TILES)]
    check_filtered(env, ctx, model, written)
    assert env.read_word(block + 12) == status_word(TILE_BYTES, True, False)
    assert env.most_writes[ctx] <= 1
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(510)
async def test_filtered_cut_last_block(dut):
    """The last block of a job waits in its drain for the write limit while the context's next job starts, and is
    cut at the hold limit. Only that block is dropped, and the next job is written in full in a new buffer."""
    env = Environment(dut, 83, per_id_writes=True)
    env.set_memory_latency(1.0, (2, 12))
    await env.start()
    ctx = 2
    area, block = filtered_area(ctx), filtered_blocks(ctx)
    env.write_block(block, [(4 * TILE_BYTES, area, 1), (4 * TILE_BYTES, area + 0x2000, 1)])
    env.configure(ctx, filter_cmdptr=block | 2, cols=COLS, rows=ROWS, write_limit=1)
    await env.run_context(ctx)
    model = FilteredModel(Program(env.read_word, block | 2))
    await env.settle()

    # the first block's response comes after the cut of the second
    env.writer.slow_ranges.append((area, area + TILE_BYTES, (340, 400)))
    written = []
    await env.filt_start(ctx, 1)
    model.start(1)
    beats = env.random_beats(TILE_BEATS)
    written.append((model.block(), beats))
    await env.send_block(ctx, beats)
    model.block(cut=True)
    await env.send_block(ctx, env.random_beats(TILE_BEATS), job_last=True)
    model.end()

    held = await send_job(env, ctx, 1, TILES, model, written=written)
    env.writer.slow_ranges.clear()
    await env.settle(limit=20000)
    dut._log.info(f"next job's blocks held {held} cycles")
    assert held[0] >= HOLD_LIMIT, held
    assert [address for address, _ in written] == [area] + [area + 0x2000 + TILE_BYTES * tile
                                                            for tile in range(TILES)]
    check_filtered(env, ctx, model, written)
    assert env.read_word(block + 12) == status_word(3 * TILE_BYTES, True, True)
    assert env.most_writes[ctx] <= 1
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(340)
async def test_filtered_abort_after_last_block(dut):
    """The next job of a context starts and is aborted while the previous job's last block waits in its drain for
    the write limit. The previous job's buffer still gets its status word, and the job after the abort is written
    in a new buffer."""
    env = Environment(dut, 89, per_id_writes=True)
    env.set_memory_latency(1.0, (2, 12))
    await env.start()
    ctx = 5
    area, block = filtered_area(ctx), filtered_blocks(ctx)
    env.write_block(block, [(4 * TILE_BYTES, area, 1), (4 * TILE_BYTES, area + 0x2000, 1)])
    env.configure(ctx, filter_cmdptr=block | 2, cols=COLS, rows=ROWS, write_limit=1)
    await env.run_context(ctx)
    model = FilteredModel(Program(env.read_word, block | 2))
    await env.settle()

    # the first block's response is slow, so the last block waits for the write limit; no beat is offered
    # meanwhile, so the wait is not charged to the hold limit
    env.writer.slow_ranges.append((area, area + TILE_BYTES, (150, 200)))
    written = []
    await env.filt_start(ctx, 1)
    model.start(1)
    for tile in range(2):
        beats = env.random_beats(TILE_BEATS)
        written.append((model.block(), beats))
        await env.send_block(ctx, beats, job_last=tile == 1)
    model.end()

    await env.filt_start(ctx, 1)
    model.start(1)
    await env.filt_abort(ctx)
    model.abort()
    assert len(env.transfers_of(ctx, True, FILTERED)) == 1, "the last block left before the abort"
    env.writer.slow_ranges.clear()

    await send_job(env, ctx, 1, TILES, model, written=written)
    await env.settle(limit=20000)
    assert [address for address, _ in written] == [area, area + TILE_BYTES] + [area + 0x2000 + TILE_BYTES * tile
                                                                             for tile in range(TILES)]
    check_filtered(env, ctx, model, written)
    assert env.read_word(block + 12) == status_word(2 * TILE_BYTES, True, False)
    assert env.most_writes[ctx] <= 1
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(330)
async def test_velocity_image(dut):
    """Velocity beats go behind the power image in their own order. A buffer with room for the power image only
    takes it with status bit 27 and counts the skip, and a buffer too small for the power image drops both."""
    env = await setup(dut, seed=68)
    ctx = 4
    lay = layout(ctx)
    pixels = COLS * ROWS
    velocity = velocity_bytes(pixels)
    velocity_beats = velocity // 64
    image_block = lay["blocks"] + 0x800
    sizes = [FRAME_BYTES + velocity, FRAME_BYTES + 256, 512, FRAME_BYTES + velocity + 0x300, FRAME_BYTES + 256]
    env.write_block(image_block, [(count, lay["images"] + 0x1000 * i, i & 1) for i, count in enumerate(sizes)])
    env.configure(ctx, image_cmdptr=image_block | len(sizes), cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    model = ImageModel(Program(env.read_word, image_block | len(sizes)), TILES, pixels)
    await env.settle(ctx)
    placed = []
    for number, with_velocity in enumerate([True, True, True, True, False]):
        power = env.random_beats(FRAME_BEATS)
        phases = env.random_beats(velocity_beats) if with_velocity else []
        # four-beat groups of each kind in random order, each kind in its own order
        groups = [(0, power[i:i + 4]) for i in range(0, len(power), 4)]
        groups += [(1, phases[i:i + 4]) for i in range(0, len(phases), 4)]
        order = sorted(range(len(groups)), key=lambda _: env.rng.random())
        queues = {0: [g for g in groups if g[0] == 0], 1: [g for g in groups if g[0] == 1]}
        beats, kinds = [], []
        for index in order:
            kind = groups[index][0]
            chunk = queues[kind].pop(0)[1]
            beats += chunk
            kinds += [kind] * len(chunk)
        address = model.image(False, velocity=with_velocity)
        placed.append((address, model.velocity_address, power, phases))
        await env.image_start(ctx, velocity=with_velocity)
        await env.send_image(ctx, beats, gaps=0.2, velocity=kinds)
        await env.settle(ctx)
    for address, velocity_address, power, phases in placed:
        if address is None:
            continue
        assert env.ram.read(address, FRAME_BYTES) == beats_to_bytes(power)
        if velocity_address is not None:
            assert env.ram.read(velocity_address, velocity) == beats_to_bytes(phases)
        else:
            assert env.ram.read(address + FRAME_BYTES, 256) == bytes(256), "skipped velocity image was written"
    for desc, word in model.statuses.items():
        assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
    assert model.skipped == 1 and model.drops == 1
    assert env.pulses["velocities_skipped"][ctx] == model.skipped
    assert env.pulses["irq_velocity_skipped"][ctx] == model.skipped
    assert env.pulses["images_written"][ctx] == len(model.written)
    assert env.pulses["images_dropped"][ctx] == model.drops
    check_status_after_data(env)
    env.check_clean()


def cutoff_image_beats(env, power, phases, entries):
    """Power and velocity in four-beat groups of random order, each kind in its own order, then the record."""
    groups = [(0, power[i:i + 4]) for i in range(0, len(power), 4)]
    groups += [(1, phases[i:i + 4]) for i in range(0, len(phases), 4)]
    order = sorted(range(len(groups)), key=lambda _: env.rng.random())
    queues = {0: [g for g in groups if g[0] == 0], 1: [g for g in groups if g[0] == 1]}
    beats, kinds = [], []
    for index in order:
        kind = groups[index][0]
        chunk = queues[kind].pop(0)[1]
        beats += chunk
        kinds += [kind] * len(chunk)
    return beats + entries, kinds + [2] * len(entries)


@cocotb.test()
@watched(470)
async def test_cutoff_record(dut):
    """A cutoff record follows the power and velocity images in a buffer with room for it. A buffer without that
    room takes the images with status bit 28 and counts the skip, a skipped velocity image takes the record with
    it, and a buffer too small for the power image drops the image and its record."""
    env = await setup(dut, seed=73)
    ctx = 6
    lay = layout(ctx)
    pixels = COLS * ROWS
    velocity = velocity_bytes(pixels)
    record = record_bytes(32)
    image_block = lay["blocks"] + 0x800
    # velocity, record, buffer size
    cases = [(True, True, FRAME_BYTES + velocity + record), (True, True, FRAME_BYTES + velocity + 256),
             (True, True, FRAME_BYTES + 256), (True, True, 512), (False, True, FRAME_BYTES + record + 0x300),
             (False, True, FRAME_BYTES + 256), (True, False, FRAME_BYTES + velocity)]
    env.write_block(image_block, [(size, lay["images"] + 0x1000 * i, 1) for i, (_, _, size) in enumerate(cases)])
    env.configure(ctx, image_cmdptr=image_block | len(cases), cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    model = ImageModel(Program(env.read_word, image_block | len(cases)), TILES, pixels)
    await env.settle(ctx)
    placed = []
    for with_velocity, with_record, size in cases:
        power = env.random_beats(FRAME_BEATS)
        phases = env.random_beats(velocity // 64) if with_velocity else []
        entries = env.random_beats(record // 64) if with_record else []
        beats, kinds = cutoff_image_beats(env, power, phases, entries)
        address = model.image(False, velocity=with_velocity, record=record if with_record else 0)
        placed.append((address, size, model.velocity_address, model.record_address, power, phases, entries))
        await env.image_start(ctx, velocity=with_velocity, record_beats=len(entries))
        await env.send_image(ctx, beats, gaps=0.2, velocity=kinds)
        await env.settle(ctx)
    for address, size, velocity_address, record_address, power, phases, entries in placed:
        if address is None:
            continue
        assert env.ram.read(address, FRAME_BYTES) == beats_to_bytes(power)
        end = FRAME_BYTES
        if velocity_address is not None:
            assert env.ram.read(velocity_address, velocity) == beats_to_bytes(phases)
            end += velocity
        if record_address is not None:
            assert record_address == address + end
            assert env.ram.read(record_address, record) == beats_to_bytes(entries)
            end += record
        assert env.ram.read(address + end, size - end) == bytes(size - end), "beats written past the images"
    for desc, word in model.statuses.items():
        assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
    assert model.records_skipped == 3 and model.skipped == 1 and model.drops == 1
    assert env.pulses["irq_record_skipped"][ctx] == model.records_skipped
    assert env.pulses["irq_velocity_skipped"][ctx] == model.skipped
    assert env.pulses["images_written"][ctx] == len(model.written)
    assert env.pulses["images_dropped"][ctx] == model.drops
    check_status_after_data(env)
    env.check_clean()


async def run_cutoff_images(env, ctx, cols, rows, frames, sizes):
    """Sends one image with velocity and a record of frames ranks into each buffer of sizes, and checks every
    placement, status and count against the model. Returns the model."""
    lay = layout(ctx)
    pixels = cols * rows
    tiles = frame_tiles(cols, rows)
    frame_bytes = tiles * 256
    velocity = velocity_bytes(pixels)
    record = record_bytes(frames)
    image_block = lay["blocks"] + 0x800
    env.write_block(image_block, [(size, lay["images"] + 0x1000 * i, 1) for i, size in enumerate(sizes)])
    env.configure(ctx, image_cmdptr=image_block | len(sizes), cols=cols, rows=rows)
    await env.run_context(ctx)
    model = ImageModel(Program(env.read_word, image_block | len(sizes)), tiles, pixels)
    await env.settle(ctx)
    placed = []
    for size in sizes:
        power = env.random_beats(tiles * TILE_BEATS)
        phases = env.random_beats(velocity // 64)
        entries = env.random_beats(record // 64)
        beats, kinds = cutoff_image_beats(env, power, phases, entries)
        address = model.image(False, velocity=True, record=record)
        placed.append((address, size, model.velocity_address, model.record_address, power, phases, entries))
        await env.image_start(ctx, velocity=True, record_beats=len(entries))
        await env.send_image(ctx, beats, gaps=0.2, velocity=kinds)
        await env.settle(ctx)
    for address, size, velocity_address, record_address, power, phases, entries in placed:
        if address is None:
            continue
        assert env.ram.read(address, frame_bytes) == beats_to_bytes(power)
        end = frame_bytes
        if velocity_address is not None:
            assert env.ram.read(velocity_address, velocity) == beats_to_bytes(phases)
            end += velocity
        if record_address is not None:
            assert record_address == address + frame_bytes + velocity
            assert env.ram.read(record_address, record) == beats_to_bytes(entries), \
                f"record of the buffer at {address:#x} not found at offset {end:#x}"
            end += record
        assert env.ram.read(address + end, size - end) == bytes(size - end), "beats written past the images"
    for desc, word in model.statuses.items():
        assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
    assert env.pulses["irq_record_skipped"][ctx] == model.records_skipped
    assert env.pulses["irq_velocity_skipped"][ctx] == model.skipped
    assert env.pulses["images_written"][ctx] == len(model.written)
    assert env.pulses["images_dropped"][ctx] == model.drops
    return model


@cocotb.test()
@watched(340)
async def test_cutoff_record_velocity(dut):
    """With velocity on, the record lands at frame_bytes + velocity_bytes in buffers of exactly the images and
    the record, for two images in a row on a one-tile grid and on a 16 x 16 grid."""
    env = await setup(dut, seed=79)
    for ctx, cols, rows, frames in ((3, 8, 8, 8), (4, 16, 16, 16)):
        size = frame_tiles(cols, rows) * 256 + velocity_bytes(cols * rows) + record_bytes(frames)
        model = await run_cutoff_images(env, ctx, cols, rows, frames, [size, size])
        assert model.records_skipped == 0 and model.skipped == 0 and len(model.written) == 2
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(380)
async def test_cutoff_record_skipped_beats(dut):
    """Buffers that take everything, the images but not the record, the power image alone and less, at N = 8
    on a 16 x 16 grid: the beats of every record that is not written are taken and discarded, so each image
    leaves the stream and the next one is placed."""
    env = await setup(dut, seed=83)
    ctx = 5
    power = frame_tiles(16, 16) * 256
    velocity = velocity_bytes(256)
    record = record_bytes(8)
    sizes = [power + velocity + record, power + velocity + record - 256, power + velocity, power + 256,
             power - 256]
    model = await run_cutoff_images(env, ctx, 16, 16, 8, sizes)
    assert model.records_skipped == 3 and model.skipped == 1 and model.drops == 1 and len(model.written) == 4
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(1_030)
async def test_write_round_robin(dut):
    """Frames keep their pace while the filtered stream, with a job of the same context and then one of another
    context, offers a beat in every cycle, and the filtered blocks are all written."""
    env = await setup(dut, seed=69, latency=(2, 6), ready=1.0, write_pause=0.0)
    ctx, other = 1, 2
    frames = 32
    size = frames * TILE_BYTES
    models, blocks_written = {}, {}
    lay = layout(ctx)
    env.write_block(lay["blocks"], [(16 * FRAME_BYTES, lay["ring"], 0)])
    for c in (ctx, other):
        area, block = filtered_area(c), filtered_blocks(c)
        env.write_block(block, [(TILES * size, area, 0)])
        env.configure(c, ring_cmdptr=lay["blocks"] | 1 if c == ctx else 0, filter_cmdptr=block | 1, cols=COLS,
                      rows=ROWS, ring_frames=16)
        await env.run_context(c)
        models[c] = FilteredModel(Program(env.read_word, block | 1))
        blocks_written[c] = []
    ring = RingModel(Program(env.read_word, lay["blocks"] | 1), TILES, 16)
    await env.settle()

    async def frame_pace(count):
        """Frames one after another at a beat per cycle; returns the cycles from each frame's first beat to its
        last burst on AW."""
        spans = []
        for _ in range(count):
            beats = env.random_beats(FRAME_BEATS)
            ring.frame()
            sent.append(beats)
            start = env.cycle
            await env.send_frame(ctx, beats)
            while len(env.transfers_of(ctx, True, FRAME)) < len(sent) * TILES:
                await RisingEdge(dut.clk)
            spans.append(env.transfers_of(ctx, True, FRAME)[-1].cycle - start)
        return spans

    sent = []
    solo = await frame_pace(3)
    await env.settle()
    async def jobs():
        for c in (ctx, other):
            await send_job(env, c, frames, TILES, models[c], written=blocks_written[c])

    task = cocotb.start_soon(jobs())
    await ClockCycles(dut.clk, 30)
    beside = await frame_pace(6)
    await task
    await env.settle(limit=60000)
    dut._log.info(f"frame from first beat to last AW: alone {solo}, beside two filtered streams {beside}")
    # each frame burst waits at most one filtered burst
    assert max(beside) <= max(solo) + TILES * TILE_BEATS + TILE_BEATS, (solo, beside)
    Scoreboard("scoreboard", None, env).check_frames(ctx, ring, sent)
    for c in (ctx, other):
        check_filtered(env, c, models[c], blocks_written[c])
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(1_340)
async def test_filtered_random_traffic(dut):
    """Three contexts with frames, images with and without velocity and filtered jobs of random N at random
    latency and backpressure, checked against the model."""
    env = await setup(dut, seed=70, latency=(1, 30), ready=0.7, write_pause=0.3)
    contexts = [1, 4, 6]
    pixels = COLS * ROWS
    rings, images, filters = {}, {}, {}
    sent = {ctx: [] for ctx in contexts}
    shown = {ctx: [] for ctx in contexts}
    blocks_sent = {ctx: [] for ctx in contexts}
    for ctx in contexts:
        lay = layout(ctx)
        env.write_block(lay["blocks"], [(env.rng.randint(1, 3) * FRAME_BYTES, lay["ring"] + 0x1000 * i,
                                         env.rng.randint(0, 1)) for i in range(8)])
        image_block = lay["blocks"] + 0x800
        image_sizes = [FRAME_BYTES, FRAME_BYTES + 256, FRAME_BYTES + velocity_bytes(pixels),
                       FRAME_BYTES + velocity_bytes(pixels) + 0x200, 512]
        env.write_block(image_block, [(env.rng.choice(image_sizes), lay["images"] + 0x1000 * i,
                                       env.rng.randint(0, 1)) for i in range(8)])
        area, first = filtered_area(ctx), filtered_blocks(ctx)
        second = first + 0x100
        address = area
        buffers = []
        for _ in range(12):
            count = 256 * env.rng.randint(1, 16)
            buffers.append((count, address, env.rng.randint(0, 1)))
            address += count + 256 * env.rng.randint(0, 2)
        env.write_block(first, buffers[:6], branch=(second, 6))
        env.write_block(second, buffers[6:])
        env.configure(ctx, ring_cmdptr=lay["blocks"] | 8, image_cmdptr=image_block | 8, filter_cmdptr=first | 6,
                      cols=COLS, rows=ROWS, ring_frames=64, read_limit=env.rng.randint(1, 16),
                      write_limit=env.rng.randint(2, 8))
        await env.run_context(ctx)
        rings[ctx] = RingModel(Program(env.read_word, lay["blocks"] | 8), TILES, 64)
        images[ctx] = ImageModel(Program(env.read_word, image_block | 8), TILES, pixels)
        filters[ctx] = FilteredModel(Program(env.read_word, first | 6))
    await env.settle()

    async def frame_stream():
        for _ in range(24):
            ctx = env.rng.choice(contexts)
            beats = env.random_beats(FRAME_BEATS)
            if rings[ctx].frame() is not None:
                sent[ctx].append(beats)
            await env.send_frame(ctx, beats, gaps=0.2)

    async def image_stream():
        for _ in range(10):
            ctx = env.rng.choice(contexts)
            with_velocity = env.rng.random() < 0.7
            power = env.random_beats(FRAME_BEATS)
            phases = env.random_beats(velocity_bytes(pixels) // 64) if with_velocity else []
            address = images[ctx].image(False, velocity=with_velocity)
            shown[ctx].append((address, images[ctx].velocity_address, power, phases))
            # the velocity image after the power image, as the reconstruction of the last tile ends it
            await env.image_start(ctx, velocity=with_velocity)
            await env.send_image(ctx, power + phases, gaps=0.3, velocity=[0] * len(power) + [1] * len(phases))

    async def filtered_stream():
        for _ in range(9):
            ctx = env.rng.choice(contexts)
            await send_job(env, ctx, env.rng.randint(1, 6), TILES, filters[ctx], interval=env.rng.randint(1, 3),
                           written=blocks_sent[ctx])

    tasks = [cocotb.start_soon(stream()) for stream in (frame_stream, image_stream, filtered_stream)]
    for task in tasks:
        await task
    await env.settle()
    for ctx in contexts:
        Scoreboard("scoreboard", None, env).check_frames(ctx, rings[ctx], sent[ctx])
        for address, velocity_address, power, phases in shown[ctx]:
            if address is not None:
                assert env.ram.read(address, FRAME_BYTES) == beats_to_bytes(power)
            if velocity_address is not None:
                assert env.ram.read(velocity_address, len(phases) * 64) == beats_to_bytes(phases)
        for desc, word in images[ctx].statuses.items():
            assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
        assert env.pulses["velocities_skipped"][ctx] == images[ctx].skipped
        check_filtered(env, ctx, filters[ctx], blocks_sent[ctx])
    written = sum(len(filters[ctx].written) for ctx in contexts)
    dut._log.info(f"{len(env.frame_events)} frames, {sum(len(v) for v in shown.values())} images, {written} "
                  f"filtered blocks, {sum(f.drops for f in filters.values())} dropped, {len(env.transfers)} requests")
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from pyuvm import uvm_component

from cycle_watchdog import watched
from dma_env import (DESCRIPTOR, EVENTS, FILTERED, FRAME, IMAGE, STATUS, TILE, Environment, beats_to_bytes,
                     frame_tiles, window_of)
from dma_model import ImageModel, Program, RingModel, ensemble_gap, status_word

COLS, ROWS = 16, 12
TILES = frame_tiles(COLS, ROWS)
TILE_BEATS = 4
FRAME_BEATS = TILES * TILE_BEATS
FRAME_BYTES = TILES * 256


class Scoreboard(uvm_component):
    count = 0

    def __init__(self, name, parent, environment):
        Scoreboard.count += 1
        super().__init__(f"{name}{Scoreboard.count}", parent)
        self.environment = environment

    def check_frames(self, ctx, model, sent):
        env = self.environment
        written = list(model.frames)
        events = [(c, index) for _, c, index in env.frame_events if c == ctx]
        assert events == [(ctx, entry["ring_index"]) for entry in written], (events, written)
        for entry, beats in zip(written, sent):
            data = env.ram.read(entry["address"], FRAME_BYTES)
            assert data == beats_to_bytes(beats), f"frame {entry['number']} differs in memory"
        for desc, word in model.statuses.items():
            assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
        responses = {request.address: cycle for cycle, _, _, request in env.responses
                     if request is not None and request.traffic_class == FRAME}
        cycles = [cycle for cycle, c, _ in env.frame_events if c == ctx]
        for entry, cycle in zip(written, cycles):
            last_burst = entry["address"] + FRAME_BYTES - 256
            assert responses[last_burst] < cycle, f"frame event before the last write response: {entry}"
        assert env.pulses["frames_written"][ctx] == len(written)
        assert env.pulses["frames_dropped"][ctx] == model.drops


def layout(ctx):
    base, limit = window_of(ctx)
    return dict(base=base, limit=limit, blocks=base, ring=base + 0x10000, images=base + 0x40000)


async def setup(dut, seed=1, latency=(2, 12), ready=0.8, write_pause=0.2):
    env = Environment(dut, seed)
    env.set_memory_latency(ready, latency, write_pause)
    await env.start()
    return env


async def send_frames(env, ctx, count, model, sent, gaps=0.3):
    for _ in range(count):
        beats = env.random_beats(FRAME_BEATS)
        entry = model.frame() if model is not None else None
        await env.send_frame(ctx, beats, gaps=gaps)
        if entry is not None:
            sent.append(beats)


@cocotb.test()
@watched(280)
async def test_buffer_fill(dut):
    """Frames fill ring buffers across two blocks, statuses after data, then the program ends."""
    env = await setup(dut, seed=11)
    ctx = 2
    lay = layout(ctx)
    # block B straddles a 4 KB line, so its fetch takes two bursts
    block_a, block_b = lay["blocks"], lay["blocks"] + 0xFF0
    env.write_block(block_a, [(2 * FRAME_BYTES, lay["ring"], 0), (2 * FRAME_BYTES, lay["ring"] + 0x2000, 1),
                              (FRAME_BYTES, lay["ring"] + 0x4000, 0)], branch=(block_b, 2))
    env.write_block(block_b, [(3 * FRAME_BYTES, lay["ring"] + 0x6000, 0), (FRAME_BYTES, lay["ring"] + 0x9000, 1)])
    env.configure(ctx, ring_cmdptr=block_a | 3, cols=COLS, rows=ROWS, ring_frames=6)
    await env.run_context(ctx)
    model = RingModel(Program(env.read_word, block_a | 3), TILES, 6)
    sent = []
    await send_frames(env, ctx, 11, model, sent)
    await env.settle(ctx)
    Scoreboard("scoreboard", None, env).check_frames(ctx, model, sent)
    env.dut._log.info(f"cycles {env.cycle} transfers {len(env.transfers)} events {len(env.frame_events)}")
    assert model.drops == 2
    assert sum(count for _, c, count in env.releases if c == ctx) == 2
    assert env.pulses["irq_frame_dropped"][ctx] == 2
    assert env.pulses["irq_image_done"][ctx] == 2, env.pulses["irq_image_done"]
    assert not env.kills
    fetches = [(t.address, t.length) for t in env.transfers_of(ctx, False, DESCRIPTOR)]
    assert (block_b & ~63, 0) in fetches and (block_b + 16, 0) in fetches, fetches
    check_status_after_data(env)
    env.check_clean()


def check_status_after_data(env):
    """Every status write is issued after the write responses of all data of its buffer."""
    data_done = {}
    for cycle, ident, resp, request in env.responses:
        if request is not None and request.traffic_class in (FRAME, IMAGE, FILTERED):
            data_done[request.address] = cycle
    statuses = [t for t in env.transfers if t.write and t.traffic_class == STATUS]
    for status in statuses:
        desc = status.address - 12
        count = env.read_word(desc) & 0xFFFFFF
        data = env.read_word(desc + 4)
        word = env.read_word(desc + 12)
        used = count - (word & 0xFFFFFF)
        for address in range(data, data + used, 256):
            if address in data_done:
                assert data_done[address] < status.cycle, (hex(address), data_done[address], status.cycle)
            else:
                assert not (word >> 24) & 1, f"status of {desc:#x} written without data at {address:#x}"
    status_responses = sorted((cycle, ident >> 3) for cycle, ident, resp, request in env.responses
                              if request is not None and request.traffic_class == STATUS and resp == 0)
    for cycle, ctx in env.irq_cycles:
        earlier = [entry for entry in status_responses if entry[1] == ctx and entry[0] < cycle]
        assert earlier, f"interrupt cause at cycle {cycle} before any status response of context {ctx}"
        status_responses.remove(earlier[0])


@cocotb.test()
@watched(260)
async def test_end_and_wake(dut):
    """A program that has ended drops frames; an appended block and a wake resume it with drop-before."""
    env = await setup(dut, seed=12)
    ctx = 5
    lay = layout(ctx)
    block_a, block_b = lay["blocks"], lay["blocks"] + 0x200
    env.write_block(block_a, [(FRAME_BYTES, lay["ring"], 0), (FRAME_BYTES, lay["ring"] + 0x1000, 0)])
    env.configure(ctx, ring_cmdptr=block_a | 2, cols=COLS, rows=ROWS, ring_frames=8)
    await env.run_context(ctx)
    model = RingModel(Program(env.read_word, block_a | 2), TILES, 8)
    sent = []
    await send_frames(env, ctx, 4, model, sent)
    await env.settle(ctx)
    assert env.cmdptr_readback(ctx) == 0, hex(env.cmdptr_readback(ctx))
    env.write_block(block_b, [(2 * FRAME_BYTES, lay["ring"] + 0x3000, 0)])
    env.set_branch(block_a, 2, (block_b, 1))
    await send_frames(env, ctx, 1, model, sent)
    await env.settle(ctx)
    assert model.drops == 3
    await env.wake(ctx)
    model.program.wake()
    await send_frames(env, ctx, 3, model, sent)
    await env.settle(ctx)
    Scoreboard("scoreboard", None, env).check_frames(ctx, model, sent)
    assert env.read_word(block_b + 12) & (1 << 25), "drop-before missing after the drops"
    assert model.frames[2]["gap"]
    check_status_after_data(env)
    env.check_clean()


async def stale_prefetch_case(env, ctx, kinds):
    """Block A (Z=1) then B (Z=1, branch 0); B is fetched while A is current; C is appended after B."""
    lay = layout(ctx)
    programs = {}
    blocks = {}
    for kind in kinds:
        offset = 0x0 if kind == "ring" else 0x800
        a, b, c = lay["blocks"] + offset, lay["blocks"] + offset + 0x100, lay["blocks"] + offset + 0x200
        target = lay["ring"] if kind == "ring" else lay["images"]
        env.write_block(a, [(FRAME_BYTES, target, 0)], branch=(b, 1))
        env.write_block(b, [(FRAME_BYTES, target + 0x1000, 0)])
        env.write_block(c, [(FRAME_BYTES, target + 0x2000, 1)])
        blocks[kind] = (a, b, c)
    env.configure(ctx, ring_cmdptr=blocks["ring"][0] | 1 if "ring" in kinds else 0,
                  image_cmdptr=blocks["image"][0] | 1 if "image" in kinds else 0, cols=COLS, rows=ROWS,
                  ring_frames=8)
    await env.run_context(ctx)
    for kind in kinds:
        programs[kind] = Program(env.read_word, blocks[kind][0] | 1)
    await env.settle(ctx)
    for kind in kinds:
        fetched = [t.address for t in env.transfers_of(ctx, False, DESCRIPTOR)]
        assert (blocks[kind][1] & ~63) in fetched, f"{kind} block B was not prefetched"
    return lay, programs, blocks


@cocotb.test()
@watched(170)
async def test_wake_stale_ring(dut):
    """Wake after a stale prefetch: the ring program finds the block appended after B."""
    env = await setup(dut, seed=13)
    ctx = 1
    lay, programs, blocks = await stale_prefetch_case(env, ctx, ["ring"])
    a, b, c = blocks["ring"]
    env.set_branch(b, 1, (c, 1))
    await env.wake(ctx)
    programs["ring"].wake()
    model = RingModel(programs["ring"], TILES, 8)
    sent = []
    await send_frames(env, ctx, 4, model, sent)
    await env.settle(ctx)
    assert model.drops == 1
    Scoreboard("scoreboard", None, env).check_frames(ctx, model, sent)
    assert model.frames[2]["address"] == lay["ring"] + 0x2000
    env.check_clean()


@cocotb.test()
@watched(280)
async def test_wake_stale_image(dut):
    """Wake after a stale prefetch: the image program finds the block appended after B."""
    env = await setup(dut, seed=14)
    ctx = 3
    lay, programs, blocks = await stale_prefetch_case(env, ctx, ["image"])
    a, b, c = blocks["image"]
    env.set_branch(b, 1, (c, 1))
    await env.wake(ctx)
    programs["image"].wake()
    model = ImageModel(programs["image"], TILES)
    for _ in range(4):
        beats = env.random_beats(FRAME_BEATS)
        address = model.image(False)
        await env.image_start(ctx)
        await env.send_image(ctx, beats, gaps=0.2)
        await env.settle(ctx)
        if address is not None:
            assert env.ram.read(address, FRAME_BYTES) == beats_to_bytes(beats)
    for desc, word in model.statuses.items():
        assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
    assert env.pulses["images_written"][ctx] == 3
    assert env.pulses["images_dropped"][ctx] == 1
    assert env.pulses["irq_image_done"][ctx] == 1
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(400)
async def test_wake_both_programs(dut):
    """One wake serves a waiting ring program and an image program holding a stale block."""
    env = await setup(dut, seed=15)
    ctx = 6
    lay, programs, blocks = await stale_prefetch_case(env, ctx, ["ring", "image"])
    ring = RingModel(programs["ring"], TILES, 8)
    sent = []
    await send_frames(env, ctx, 3, ring, sent)
    await env.settle(ctx)
    assert ring.drops == 1
    images = ImageModel(programs["image"], TILES)
    for kind in ("ring", "image"):
        a, b, c = blocks[kind]
        env.set_branch(b, 1, (c, 1))
    await env.wake(ctx)
    programs["ring"].wake()
    programs["image"].wake()
    await send_frames(env, ctx, 1, ring, sent)
    for _ in range(3):
        beats = env.random_beats(FRAME_BEATS)
        address = images.image(False)
        await env.image_start(ctx)
        await env.send_image(ctx, beats)
        await env.settle(ctx)
        if address is not None:
            assert env.ram.read(address, FRAME_BYTES) == beats_to_bytes(beats)
    await env.settle(ctx)
    assert images.drops == 0
    Scoreboard("scoreboard", None, env).check_frames(ctx, ring, sent)
    for desc, word in images.statuses.items():
        assert env.read_word(desc + 12) == word
    env.check_clean()


async def kill_case(env, ctx, expect_event):
    for _ in range(400):
        await RisingEdge(env.dut.clk)
        if any(c == ctx for _, c, _ in env.kills):
            break
    kills = [(c, e) for _, c, e in env.kills]
    assert kills == [(ctx, EVENTS[expect_event])], kills
    env.dead |= 1 << ctx
    env.dut.dead.value = env.dead


@cocotb.test()
@watched(260)
async def test_window_violations(dut):
    """A request outside the window kills its context with EvtWindow, per traffic class."""
    env = await setup(dut, seed=16)
    # descriptor: program outside the window
    ctx = 0
    lay = layout(ctx)
    env.configure(ctx, ring_cmdptr=(lay["limit"] + 0x100) | 1, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    await kill_case(env, ctx, "window")
    # frame: the third burst of the frame crosses the limit
    ctx = 1
    lay = layout(ctx)
    env.write_block(lay["blocks"], [(FRAME_BYTES, lay["limit"] - FRAME_BYTES // 2 & ~0xFF, 0)])
    env.configure(ctx, ring_cmdptr=lay["blocks"] | 1, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    env.kills.clear()
    await env.send_frame(ctx, env.random_beats(FRAME_BEATS))
    await kill_case(env, ctx, "window")
    # image: buffer below the base
    ctx = 2
    lay = layout(ctx)
    env.write_block(lay["blocks"], [(FRAME_BYTES, lay["base"] - 0x1000, 0)])
    env.configure(ctx, image_cmdptr=lay["blocks"] | 1, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    env.kills.clear()
    await env.image_start(ctx)
    await env.send_image(ctx, env.random_beats(FRAME_BEATS))
    await kill_case(env, ctx, "window")
    # tile: a tile index past the window
    ctx = 3
    lay = layout(ctx)
    env.write_block(lay["blocks"], [(FRAME_BYTES, lay["limit"] - FRAME_BYTES, 0)])
    env.configure(ctx, ring_cmdptr=lay["blocks"] | 1, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    await env.send_frame(ctx, env.random_beats(FRAME_BEATS))
    await env.settle(ctx)
    env.kills.clear()
    start = len(env.tile_responses)
    await env.tile_read(ctx, 3, 0, 0, TILES)
    await kill_case(env, ctx, "window")
    await ClockCycles(dut.clk, 40)
    flushed = env.tile_responses[start:]
    assert [(r["tag"], r["flushed"], r["beat"]) for r in flushed] == [(3, 1, 3)], flushed
    for c in range(4):
        await env.settle(c)
    assert not env.violations, env.violations[:3]
    assert len(env.transfers_of(1, True, FRAME)) == 2


@cocotb.test()
@watched(140)
async def test_bus_error_read(dut):
    """A descriptor read error and a tile read error in mid-burst kill their contexts."""
    env = await setup(dut, seed=17)
    ctx = 4
    lay = layout(ctx)
    env.write_block(lay["blocks"], [(FRAME_BYTES, lay["ring"], 0)])
    env.reader.error_ranges.append((lay["blocks"], lay["blocks"] + 64))
    env.configure(ctx, ring_cmdptr=lay["blocks"] | 1, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    await kill_case(env, ctx, "descriptor_read")
    await env.settle(ctx)
    assert env.cmdptr_readback(ctx) == lay["blocks"] | 1
    env.reader.error_ranges.clear()
    env.kills.clear()

    ctx = 7
    lay = layout(ctx)
    env.write_block(lay["blocks"], [(4 * FRAME_BYTES, lay["ring"], 0)])
    env.configure(ctx, ring_cmdptr=lay["blocks"] | 1, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    await env.send_frame(ctx, env.random_beats(FRAME_BEATS))
    await env.settle(ctx)
    env.reader.error_ranges.append((lay["ring"] + 256 + 128, lay["ring"] + 256 + 192))
    start = len(env.tile_responses)
    for tile in range(TILES):
        await env.tile_read(ctx, 9, 0, 0, tile)
    await kill_case(env, ctx, "data_read")
    await env.settle(ctx)
    responses = env.tile_responses[start:]
    finished = [r for r in responses if r["beat"] == 3]
    assert len(finished) == TILES, responses
    assert sum(r["flushed"] for r in finished) >= TILES - 1
    good = [r for r in responses if not r["flushed"]]
    tile0 = env.ram.read(lay["ring"], 256)
    assert [r["data"] for r in good[:4]] == [int.from_bytes(tile0[64 * i:64 * i + 64], "little") for i in range(4)]
    env.check_clean()


@cocotb.test()
@watched(190)
async def test_bus_error_write(dut):
    """A write error in mid-burst of a frame kills the context; the rest of the frame is discarded."""
    env = await setup(dut, seed=18)
    ctx = 0
    lay = layout(ctx)
    env.write_block(lay["blocks"], [(4 * FRAME_BYTES, lay["ring"], 0)])
    env.configure(ctx, ring_cmdptr=lay["blocks"] | 1, cols=COLS, rows=ROWS)
    env.write_error_ranges.append((lay["ring"] + FRAME_BYTES + 64, lay["ring"] + FRAME_BYTES + 128))
    await env.run_context(ctx)
    await env.send_frame(ctx, env.random_beats(FRAME_BEATS))
    await env.send_frame(ctx, env.random_beats(FRAME_BEATS))
    await kill_case(env, ctx, "data_write")
    start = env.cycle
    await env.send_frame(ctx, env.random_beats(FRAME_BEATS))
    assert env.cycle - start <= FRAME_BEATS + 2, "frames of a dead context are not taken at full rate"
    await env.settle(ctx)
    assert [(c, i) for _, c, i in env.frame_events] == [(0, 0)]
    assert sum(count for _, c, count in env.releases if c == ctx) == 2

    # a status write error
    ctx = 6
    lay = layout(ctx)
    env.write_block(lay["blocks"], [(FRAME_BYTES, lay["ring"], 1), (FRAME_BYTES, lay["ring"] + 0x1000, 1)])
    env.configure(ctx, ring_cmdptr=lay["blocks"] | 2, cols=COLS, rows=ROWS)
    env.write_error_ranges.append((lay["blocks"] + 16, lay["blocks"] + 32))
    await env.run_context(ctx)
    env.kills.clear()
    await env.send_frame(ctx, env.random_beats(FRAME_BEATS))
    await env.send_frame(ctx, env.random_beats(FRAME_BEATS))
    await kill_case(env, ctx, "status_write")
    await env.settle(ctx)
    assert env.pulses["irq_image_done"][ctx] == 1
    assert env.read_word(lay["blocks"] + 12) == status_word(0, True, False)
    env.check_clean()


@cocotb.test()
@watched(570)
async def test_kill_flush_bound(dut):
    """Every tile read of a killed context completes as flushed within the stated bound."""
    env = await setup(dut, seed=19, latency=(150, 200), ready=1.0)
    ctx = 1
    lay = layout(ctx)
    env.write_block(lay["blocks"], [(4 * FRAME_BYTES, lay["ring"], 0)])
    env.configure(ctx, ring_cmdptr=lay["blocks"] | 1, cols=COLS, rows=ROWS, read_limit=16)
    await env.run_context(ctx)
    await env.send_frame(ctx, env.random_beats(FRAME_BEATS))
    await env.settle(ctx)
    env.reader.error_ranges.append((lay["ring"], lay["ring"] + 64))
    start = len(env.tile_responses)
    accepted = 0
    for row in range(20):
        await env.tile_read(ctx, 5, 0, row, row % TILES)
        accepted += 1
    for _ in range(600):
        await RisingEdge(dut.clk)
        if env.kills:
            break
    kill_cycle = env.kills[0][0]
    first_accept = min(cycle for cycle, c, _ in env.tile_accepts if c == ctx)
    first_read = min(t.cycle for t in env.transfers_of(ctx, False, TILE))
    assert first_read - first_accept == 5, (first_accept, first_read)
    await ClockCycles(dut.clk, 60)
    responses = env.tile_responses[start:]
    assert all(r["flushed"] for r in responses)
    assert sorted(r["row"] for r in responses) == list(range(accepted))
    last = max(r["cycle"] for r in responses)
    env.dut._log.info(f"last flushed response {last - kill_cycle} cycles after the kill output")
    assert last - kill_cycle <= 20, f"flush took {last - kill_cycle} cycles"
    for row in range(3):
        await env.tile_read(ctx, 6, 0, 100 + row, 0)
        await ClockCycles(dut.clk, 6)
        accepted_at = [cycle for cycle, c, r in env.tile_accepts if r == 100 + row][0]
        late = [r for r in env.tile_responses if r["row"] == 100 + row]
        assert len(late) == 1 and late[0]["flushed"] and late[0]["beat"] == 3, late
        assert late[0]["cycle"] - accepted_at <= 3, (late[0]["cycle"], accepted_at)
    await env.settle(ctx, limit=2000)
    env.check_clean()


@cocotb.test()
@watched(650)
async def test_outstanding_limits(dut):
    """Reads and writes per context stay within BUS_LIMITS, and contexts share the bus."""
    env = await setup(dut, seed=20, latency=(20, 40), ready=1.0, write_pause=0.5)
    limits = {0: (2, 3), 5: (4, 1)}
    models = {}
    for ctx, (reads, writes) in limits.items():
        lay = layout(ctx)
        env.write_block(lay["blocks"], [(8 * FRAME_BYTES, lay["ring"], 0)])
        env.configure(ctx, ring_cmdptr=lay["blocks"] | 1, cols=COLS, rows=ROWS, read_limit=reads,
                      write_limit=writes)
        await env.run_context(ctx)
        models[ctx] = RingModel(Program(env.read_word, lay["blocks"] | 1), TILES, 16)
    sent = {ctx: [] for ctx in limits}
    for _ in range(3):
        for ctx in limits:
            await send_frames(env, ctx, 1, models[ctx], sent[ctx], gaps=0.0)
    await env.settle()
    for ctx in limits:
        for row in range(12):
            cocotb.start_soon(env.tile_read(ctx, 1, row % 3, row, 0))
            await RisingEdge(dut.clk)
            while int(dut.tile_req_valid.value):
                await RisingEdge(dut.clk)
    await env.settle()
    for ctx, (reads, writes) in limits.items():
        assert env.most_reads[ctx] <= reads, (ctx, env.most_reads[ctx])
        assert env.most_writes[ctx] <= writes, (ctx, env.most_writes[ctx])
    assert env.most_reads[0] == 2 and env.most_writes[0] >= 2
    env.check_clean()


@cocotb.test()
@watched(400)
async def test_frame_table_and_tiles(dut):
    """Frame events, frame table entries and tile reads, bit-exact, with interleaved read data."""
    env = await setup(dut, seed=21)
    contexts = [2, 6]
    models = {}
    sent = {}
    for ctx in contexts:
        lay = layout(ctx)
        env.write_block(lay["blocks"], [(3 * FRAME_BYTES, lay["ring"] + 0x100, 0),
                                        (2 * FRAME_BYTES, lay["ring"] + 0x8000, 0)])
        env.configure(ctx, ring_cmdptr=lay["blocks"] | 2, cols=COLS, rows=ROWS, ring_frames=4)
        await env.run_context(ctx)
        models[ctx] = RingModel(Program(env.read_word, lay["blocks"] | 2), TILES, 4)
        sent[ctx] = []
    for _ in range(5):
        for ctx in contexts:
            await send_frames(env, ctx, 1, models[ctx], sent[ctx])
    await env.settle()
    expected = []
    requests = []
    for ctx in contexts:
        Scoreboard("scoreboard", None, env).check_frames(ctx, models[ctx], sent[ctx])
        latest = {}
        for entry, beats in zip(models[ctx].frames, sent[ctx]):
            latest[entry["ring_index"]] = beats
        for ring_index, beats in latest.items():
            for tile in range(TILES):
                requests.append((ctx, ring_index, tile))
                expected.append(beats[4 * tile:4 * tile + 4])
    env.rng.shuffle(requests)
    start = len(env.tile_responses)
    for number, (ctx, ring_index, tile) in enumerate(requests):
        await env.tile_read(ctx, number % 16, ring_index, number % 256, tile)
    await env.settle()
    got = {}
    for response in env.tile_responses[start:]:
        got.setdefault(response["row"], []).append((response["beat"], response["data"], response["flushed"]))
    for number, (ctx, ring_index, tile) in enumerate(requests):
        beats = got[number % 256]
        latest = {}
        for entry, data in zip(models[ctx].frames, sent[ctx]):
            latest[entry["ring_index"]] = data
        want = latest[ring_index][4 * tile:4 * tile + 4]
        assert [b for b, _, _ in beats] == [0, 1, 2, 3]
        assert [d for _, d, _ in beats] == want, f"tile {tile} of ring frame {ring_index}, context {ctx}"
    env.check_clean()


@cocotb.test()
@watched(3_280)
async def test_gap_flag(dut):
    """N=8, H=4: a drop after frame 9 flags ensembles 1 and 2; a drop before frame 8 flags only ensemble 1."""
    env = await setup(dut, seed=22, latency=(1, 4))
    flags = await gap_case(env, 3, 10)
    assert flags == [False, True, True, False], flags
    flags = await gap_case(env, 5, 8)
    assert flags == [False, True, False, False], flags
    env.check_clean()


async def gap_case(env, ctx, dropped_before):
    """Frames 0..19 with one drop before frame dropped_before; each ensemble is filtered once it is written."""
    lay = layout(ctx)
    frames, hop, ring = 8, 4, 12
    ring_block, image_block, extra = lay["blocks"], lay["blocks"] + 0x400, lay["blocks"] + 0x100
    env.write_block(ring_block, [(dropped_before * FRAME_BYTES, lay["ring"], 0)])
    env.write_block(extra, [(FRAME_BYTES, lay["ring"] + 0x10000, 0)], branch=(extra + 0x40, 1))
    env.write_block(extra + 0x40, [(20 * FRAME_BYTES, lay["ring"] + 0x20000, 0)])
    env.write_block(image_block, [(FRAME_BYTES, lay["images"] + 0x1000 * i, 1) for i in range(4)])
    env.configure(ctx, ring_cmdptr=ring_block | 1, image_cmdptr=image_block | 4, cols=COLS, rows=ROWS,
                  ring_frames=ring)
    await env.run_context(ctx)
    ring_model = RingModel(Program(env.read_word, ring_block | 1), TILES, ring)
    image_model = ImageModel(Program(env.read_word, image_block | 4), TILES)
    sent = []
    ensemble = 0
    while ensemble < 4:
        if len(ring_model.frames) == dropped_before and ring_model.drops == 0:
            await send_frames(env, ctx, 1, ring_model, sent)
            await env.settle(ctx)
            env.set_branch(ring_block, 1, (extra, 1))
            await env.wake(ctx)
            ring_model.program.wake()
        await send_frames(env, ctx, 1, ring_model, sent)
        await env.settle(ctx)
        written = len(ring_model.frames)
        if written == ensemble * hop + frames:
            gaps = {entry["number"]: entry["gap"] for entry in ring_model.frames}
            first = ensemble * hop
            await env.image_start(ctx)
            for tile in range(TILES):
                for row in range(frames):
                    await env.tile_read(ctx, ensemble, (first + row) % ring, row, tile)
            await env.settle(ctx)
            image_model.image(ensemble_gap(gaps, first, frames))
            await env.send_image(ctx, env.random_beats(FRAME_BEATS))
            await env.settle(ctx)
            ensemble += 1
    gaps = [entry["number"] for entry in ring_model.frames if entry["gap"]]
    assert gaps == [dropped_before], gaps
    for desc, word in image_model.statuses.items():
        assert env.read_word(desc + 12) == word
    return [bool(env.read_word(image_block + 16 * i + 12) >> 26 & 1) for i in range(4)]


@cocotb.test()
@watched(210)
async def test_image_program(dut):
    """One image per buffer, an undersized buffer drops its image, an ended program drops too."""
    env = await setup(dut, seed=23)
    ctx = 0
    lay = layout(ctx)
    block = lay["blocks"] + 0x40
    env.write_block(block, [(FRAME_BYTES + 0x300, lay["images"], 1), (FRAME_BYTES - 256, lay["images"] + 0x2000, 1),
                            (FRAME_BYTES, lay["images"] + 0x4000, 0)], branch=(lay["blocks"] + 0x7F0, 0))
    env.configure(ctx, image_cmdptr=block | 3, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    model = ImageModel(Program(env.read_word, block | 3), TILES)
    for _ in range(4):
        beats = env.random_beats(FRAME_BEATS)
        address = model.image(False)
        await env.image_start(ctx)
        await env.send_image(ctx, beats, gaps=0.3)
        await env.settle(ctx)
        if address is not None:
            assert env.ram.read(address, FRAME_BYTES) == beats_to_bytes(beats)
    for desc, word in model.statuses.items():
        assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
    assert env.pulses["images_written"][ctx] == 2
    assert env.pulses["images_dropped"][ctx] == 2
    assert env.pulses["irq_image_dropped"][ctx] == 2
    assert env.pulses["irq_image_done"][ctx] == 1
    await env.clear_run(ctx)
    await env.settle(ctx)
    assert env.cmdptr_readback(ctx, image=True) == lay["blocks"] + 0x7F0
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(100)
async def test_run_clear_mid_frame(dut):
    """Run cleared in mid-frame: the frame finishes, busy falls, the readback holds the next block."""
    env = await setup(dut, seed=24)
    ctx = 4
    lay = layout(ctx)
    env.write_block(lay["blocks"], [(FRAME_BYTES, lay["ring"], 0), (FRAME_BYTES, lay["ring"] + 0x1000, 0)])
    env.configure(ctx, ring_cmdptr=lay["blocks"] | 2, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    await env.settle(ctx)
    beats = env.random_beats(FRAME_BEATS)
    task = cocotb.start_soon(env.send_frame(ctx, beats, gaps=0.5))
    await ClockCycles(dut.clk, 10)
    await env.clear_run(ctx)
    await task
    await env.settle(ctx)
    assert env.ram.read(lay["ring"], FRAME_BYTES) == beats_to_bytes(beats)
    assert env.read_word(lay["blocks"] + 12) == status_word(0, True, False)
    assert env.cmdptr_readback(ctx) == lay["blocks"] | 2
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(280)
async def test_reset_mid_traffic(dut):
    """Reset with a frame, tile reads and bus responses in flight, then a frame in the first cycle after it."""
    env = await setup(dut, seed=25, latency=(20, 40))
    ctx = 2
    lay = layout(ctx)
    env.write_block(lay["blocks"], [(4 * FRAME_BYTES, lay["ring"], 0)])
    env.configure(ctx, ring_cmdptr=lay["blocks"] | 1, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    await env.send_frame(ctx, env.random_beats(FRAME_BEATS))
    await env.settle(ctx)
    task = cocotb.start_soon(env.send_frame(ctx, env.random_beats(FRAME_BEATS), gaps=0.2))
    for tile in range(TILES):
        await env.tile_read(ctx, 2, 0, tile, tile)
    await ClockCycles(dut.clk, 10)
    assert env.outstanding_reads[ctx] > 0 or env.outstanding_writes[ctx] > 0
    dut.rst_n.value = 0
    task.cancel()
    dut.frame_valid.value = 0
    await ClockCycles(dut.clk, 4)
    env.clear_logs()
    for offset in range(0, 4 * FRAME_BYTES, 4):
        env.write_word(lay["ring"] + offset, 0)
    beats = env.random_beats(FRAME_BEATS)
    dut.run.value = 0
    env.run = 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    first = cocotb.start_soon(env.send_frame(ctx, beats))
    await env.run_context(ctx)
    await first
    await env.settle(ctx)
    # the frame arrived before run was set, so the ring program had not started and the frame is dropped
    assert env.pulses["frames_dropped"][ctx] == 1
    beats = env.random_beats(FRAME_BEATS)
    await env.send_frame(ctx, beats)
    await env.settle(ctx)
    assert env.ram.read(lay["ring"], FRAME_BYTES) == beats_to_bytes(beats)
    assert [(c, i) for _, c, i in env.frame_events] == [(ctx, 0)]
    assert not env.tile_responses and not env.kills
    start = len(env.tile_responses)
    await env.tile_read(ctx, 4, 0, 0, 1)
    await env.settle(ctx)
    assert [r["data"] for r in env.tile_responses[start:]] == beats[4:8]
    env.check_clean()


@cocotb.test()
@watched(160)
async def test_program_error(dut):
    """A buffer that does not hold whole frames kills the context with EvtProgram."""
    env = await setup(dut, seed=26)
    ctx = 5
    lay = layout(ctx)
    env.write_block(lay["blocks"], [(FRAME_BYTES + 256, lay["ring"], 0)])
    env.configure(ctx, ring_cmdptr=lay["blocks"] | 1, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    await env.send_frame(ctx, env.random_beats(FRAME_BEATS))
    await env.send_frame(ctx, env.random_beats(FRAME_BEATS))
    await kill_case(env, ctx, "program")
    await env.settle(ctx)
    released = sum(count for _, c, count in env.releases if c == ctx)
    assert released + len(env.frame_events) == 2 and released >= 1
    assert env.cmdptr_readback(ctx) == lay["blocks"] | 1

    # a reserved bit in the second descriptor of the second block
    ctx = 6
    lay = layout(ctx)
    second = lay["blocks"] + 0x40
    env.write_block(lay["blocks"], [(FRAME_BYTES, lay["ring"], 0)], branch=(second, 2))
    env.write_block(second, [(FRAME_BYTES, lay["ring"] + 0x1000, 0), (FRAME_BYTES, lay["ring"] + 0x2000, 0)])
    env.write_word(second + 16, FRAME_BYTES | (1 << 30))
    env.configure(ctx, ring_cmdptr=lay["blocks"] | 1, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    env.kills.clear()
    for _ in range(2):
        await env.send_frame(ctx, env.random_beats(FRAME_BEATS))
    await kill_case(env, ctx, "program")
    await env.settle(ctx)
    # the bad descriptor becomes current as soon as the second frame takes the buffer before it, so frames
    # still waiting for write responses are released rather than announced
    events = [i for _, c, i in env.frame_events if c == ctx]
    released = sum(count for _, c, count in env.releases if c == ctx)
    assert events == list(range(len(events))) and len(events) + released == 2, (events, released)
    assert env.cmdptr_readback(ctx) == second | 2
    env.check_clean()


@cocotb.test()
@watched(190)
async def test_image_abort(dut):
    """An aborted image writes no status and leaves its buffer to the next image."""
    env = await setup(dut, seed=27)
    ctx = 7
    lay = layout(ctx)
    block = lay["blocks"] + 0x80
    env.write_block(block, [(FRAME_BYTES, lay["images"], 1), (FRAME_BYTES, lay["images"] + 0x1000, 1)])
    env.configure(ctx, image_cmdptr=block | 2, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    await env.settle(ctx)
    await env.image_start(ctx)
    first = env.random_beats(FRAME_BEATS)
    await env.send_image(ctx, first[:FRAME_BEATS // 2 + 1], ends=False)
    await RisingEdge(dut.clk)
    dut.image_abort_valid.value = 1
    dut.image_abort_ctx.value = ctx
    await RisingEdge(dut.clk)
    dut.image_abort_valid.value = 0
    await env.settle(ctx)
    assert env.read_word(block + 12) == 0
    model = ImageModel(Program(env.read_word, block | 2), TILES)
    for _ in range(2):
        beats = env.random_beats(FRAME_BEATS)
        address = model.image(False)
        await env.image_start(ctx)
        await env.send_image(ctx, beats, gaps=0.2)
        await env.settle(ctx)
        assert env.ram.read(address, FRAME_BYTES) == beats_to_bytes(beats)
    for desc, word in model.statuses.items():
        assert env.read_word(desc + 12) == word
    assert env.pulses["images_written"][ctx] == 2
    assert env.pulses["images_dropped"][ctx] == 0
    env.check_clean()


@cocotb.test()
@watched(120)
async def test_flagged_frame(dut):
    """A frame marked drop by the accumulator is discarded and recorded as a drop before the next one."""
    env = await setup(dut, seed=28)
    ctx = 0
    lay = layout(ctx)
    env.write_block(lay["blocks"], [(FRAME_BYTES, lay["ring"], 0), (FRAME_BYTES, lay["ring"] + 0x1000, 0)])
    env.configure(ctx, ring_cmdptr=lay["blocks"] | 2, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    beats = [env.random_beats(FRAME_BEATS) for _ in range(3)]
    await env.send_frame(ctx, beats[0])
    await env.send_frame(ctx, beats[1], drop=True)
    await env.send_frame(ctx, beats[2])
    await env.settle(ctx)
    assert env.ram.read(lay["ring"], FRAME_BYTES) == beats_to_bytes(beats[0])
    assert env.ram.read(lay["ring"] + 0x1000, FRAME_BYTES) == beats_to_bytes(beats[2])
    assert env.read_word(lay["blocks"] + 12) == status_word(0, True, False)
    assert env.read_word(lay["blocks"] + 28) == status_word(0, True, True)
    assert [(c, i) for _, c, i in env.frame_events] == [(ctx, 0), (ctx, 1)]
    assert not env.releases and env.pulses["frames_dropped"][ctx] == 0
    env.check_clean()


@cocotb.test()
@watched(330)
async def test_round_robin(dut):
    """Descriptor reads of eight starting contexts and the writes of two busy contexts share the bus."""
    env = await setup(dut, seed=29, latency=(4, 8), ready=1.0, write_pause=0.3)
    for ctx in range(8):
        lay = layout(ctx)
        env.write_block(lay["blocks"], [(16 * FRAME_BYTES, lay["ring"], 0)])
        env.write_block(lay["blocks"] + 0x100, [(FRAME_BYTES, lay["images"] + 0x1000 * i, 0) for i in range(8)])
        env.configure(ctx, ring_cmdptr=lay["blocks"] | 1, image_cmdptr=(lay["blocks"] + 0x100) | 8, cols=COLS,
                      rows=ROWS, write_limit=2)
    await ClockCycles(dut.clk, 4)
    env.run = 0xFF
    dut.run.value = env.run
    dut.run_set.value = 0xFF
    await RisingEdge(dut.clk)
    dut.run_set.value = 0
    await env.settle()
    first = [t.ctx for t in env.transfers if not t.write][:8]
    assert sorted(first) == list(range(8)), first

    start = len(env.transfers)
    frames = cocotb.start_soon(send_stream(env, 1, 6, image=False))
    images = cocotb.start_soon(send_stream(env, 2, 6, image=True))
    await frames
    await images
    await env.settle()
    writes = [t.ctx for t in env.transfers[start:] if t.write and t.traffic_class in (FRAME, IMAGE)]
    overlap = writes[:2 * min(writes.count(1), writes.count(2))]
    longest = max(len(run) for run in "".join(str(c) for c in overlap).replace("12", "1 2").replace(
        "21", "2 1").split())
    assert longest <= 4, overlap
    env.check_clean()


async def send_stream(env, ctx, count, image):
    for _ in range(count):
        beats = env.random_beats(FRAME_BEATS)
        if image:
            await env.image_start(ctx)
            await env.send_image(ctx, beats)
        else:
            await env.send_frame(ctx, beats)


@cocotb.test()
@watched(1_310)
async def test_random_traffic(dut):
    """Three contexts with frames, images and tile reads at once, random latency, checked against the model."""
    env = await setup(dut, seed=30, latency=(1, 30), ready=0.7, write_pause=0.3)
    contexts = [1, 4, 6]
    rings, images, sent, shown = {}, {}, {}, {}
    for ctx in contexts:
        lay = layout(ctx)
        blocks = [lay["blocks"] + 0x100 * i for i in range(3)]
        address = lay["ring"]
        sizes = [env.rng.randint(1, 4) for _ in blocks]
        for index, block in enumerate(blocks):
            buffers = []
            for _ in range(sizes[index]):
                frames = env.rng.randint(1, 3)
                buffers.append((frames * FRAME_BYTES, address, env.rng.randint(0, 1)))
                address += frames * FRAME_BYTES + 0x100 * env.rng.randint(0, 2)
            branch = (blocks[index + 1], sizes[index + 1]) if index + 1 < len(blocks) else (0, 0)
            env.write_block(block, buffers, branch)
        image_block = lay["blocks"] + 0x800
        env.write_block(image_block, [(FRAME_BYTES + 0x100 * env.rng.randint(0, 3), lay["images"] + 0x2000 * i,
                                       env.rng.randint(0, 1)) for i in range(5)])
        env.configure(ctx, ring_cmdptr=blocks[0] | sizes[0], image_cmdptr=image_block | 5, cols=COLS, rows=ROWS,
                      ring_frames=64, read_limit=env.rng.randint(1, 16), write_limit=env.rng.randint(1, 8))
        await env.run_context(ctx)
        rings[ctx] = RingModel(Program(env.read_word, blocks[0] | sizes[0]), TILES, 64)
        images[ctx] = ImageModel(Program(env.read_word, image_block | 5), TILES)
        sent[ctx] = []
        shown[ctx] = []
    await env.settle()

    async def frame_stream():
        for _ in range(36):
            ctx = env.rng.choice(contexts)
            beats = env.random_beats(FRAME_BEATS)
            if rings[ctx].frame() is not None:
                sent[ctx].append(beats)
            await env.send_frame(ctx, beats, gaps=0.2)

    async def image_stream():
        for _ in range(12):
            ctx = env.rng.choice(contexts)
            beats = env.random_beats(FRAME_BEATS)
            address = images[ctx].image(False)
            if address is not None:
                shown[ctx].append((address, beats))
            await env.image_start(ctx)
            await env.send_image(ctx, beats, gaps=0.3)

    async def tile_stream():
        requests = []
        for number in range(150):
            events = [(c, i) for _, c, i in env.frame_events]
            if not events:
                await ClockCycles(dut.clk, 10)
                continue
            ctx, ring_index = env.rng.choice(events)
            tile = env.rng.randrange(TILES)
            requests.append((number, ctx, ring_index, tile))
            await env.tile_read(ctx, number % 16, ring_index, number % 256, tile)
        return requests

    tasks = [cocotb.start_soon(frame_stream()), cocotb.start_soon(image_stream())]
    tiles = cocotb.start_soon(tile_stream())
    for task in tasks:
        await task
    requests = await tiles
    await env.settle()
    for ctx in contexts:
        Scoreboard("scoreboard", None, env).check_frames(ctx, rings[ctx], sent[ctx])
        for address, beats in shown[ctx]:
            assert env.ram.read(address, FRAME_BYTES) == beats_to_bytes(beats)
        for desc, word in images[ctx].statuses.items():
            assert env.read_word(desc + 12) == word
    by_row = {}
    for response in env.tile_responses:
        by_row.setdefault(response["row"], []).append(response)
    for number, ctx, ring_index, tile in requests:
        frame = [beats for entry, beats in zip(rings[ctx].frames, sent[ctx]) if entry["ring_index"] == ring_index]
        beats = by_row[number % 256][:4]
        by_row[number % 256] = by_row[number % 256][4:]
        assert [r["data"] for r in beats] == frame[-1][4 * tile:4 * tile + 4]
        assert [r["tag"] for r in beats] == [number % 16] * 4
    assert not env.kills
    env.dut._log.info(f"{len(requests)} tile reads, {len(env.frame_events)} frames, "
                      f"{sum(len(v) for v in shown.values())} images, {len(env.transfers)} bus requests")
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(690)
async def test_kill_two_contexts(dut):
    """Two contexts killed one cycle apart flush all their tile reads within 20 + 18 cycles."""
    env = await setup(dut, seed=31, latency=(150, 200), ready=1.0)
    contexts = [2, 5]
    for ctx in contexts:
        lay = layout(ctx)
        env.write_block(lay["blocks"], [(4 * FRAME_BYTES, lay["limit"] - 4 * FRAME_BYTES, 0)])
        env.configure(ctx, ring_cmdptr=lay["blocks"] | 1, cols=COLS, rows=ROWS, read_limit=16)
        await env.run_context(ctx)
        await env.send_frame(ctx, env.random_beats(FRAME_BEATS))
    await env.settle()
    start = len(env.tile_responses)
    rows = {ctx: [] for ctx in contexts}
    for ctx in contexts:
        for row in range(8):
            await env.tile_read(ctx, ctx, 0, 10 * ctx + row, row % TILES)
            rows[ctx].append(10 * ctx + row)
    for ctx in contexts:
        # a tile index past the end of the ring buffer leaves the window
        await env.tile_read(ctx, ctx, 0, 10 * ctx + 9, 4 * TILES)
        rows[ctx].append(10 * ctx + 9)
    await ClockCycles(dut.clk, 80)
    kills = [(c, e) for _, c, e in env.kills]
    assert sorted(kills) == [(c, EVENTS["window"]) for c in contexts], kills
    first_kill = min(cycle for cycle, _, _ in env.kills)
    responses = env.tile_responses[start:]
    assert all(r["flushed"] for r in responses)
    for ctx in contexts:
        assert sorted(r["row"] for r in responses if r["tag"] == ctx) == rows[ctx]
    last = max(r["cycle"] for r in responses)
    env.dut._log.info(f"two contexts flushed {last - first_kill} cycles after the first kill output")
    assert last - first_kill <= 38, last - first_kill
    await env.settle(limit=2000)
    env.check_clean()


@cocotb.test()
@watched(210)
async def test_image_abort_points(dut):
    """Images aborted at a burst boundary and inside a burst each leave their buffer to a complete image."""
    env = await setup(dut, seed=32)
    ctx = 3
    lay = layout(ctx)
    block = lay["blocks"] + 0x40
    env.write_block(block, [(FRAME_BYTES, lay["images"], 1), (FRAME_BYTES, lay["images"] + 0x1000, 1)])
    env.configure(ctx, image_cmdptr=block | 2, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    await env.settle(ctx)
    model = ImageModel(Program(env.read_word, block | 2), TILES)
    for taken in (4, 5):
        await env.image_start(ctx)
        await env.send_image(ctx, env.random_beats(taken), ends=False)
        await RisingEdge(dut.clk)
        dut.image_abort_valid.value = 1
        dut.image_abort_ctx.value = ctx
        await RisingEdge(dut.clk)
        dut.image_abort_valid.value = 0
        await env.settle(ctx)
        beats = env.random_beats(FRAME_BEATS)
        address = model.image(False)
        await env.image_start(ctx)
        await env.send_image(ctx, beats, gaps=0.2)
        await env.settle(ctx)
        assert env.ram.read(address, FRAME_BYTES) == beats_to_bytes(beats), f"image after abort at {taken}"
    for desc, word in model.statuses.items():
        assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
    assert env.pulses["images_written"][ctx] == 2, env.pulses["images_written"]
    assert env.pulses["images_dropped"][ctx] == 0
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(430)
async def test_wake_branch_still_zero(dut):
    """A wake whose branch is still zero re-reads the branch word once and the program keeps waiting."""
    env = await setup(dut, seed=33)
    ctx = 6
    lay = layout(ctx)
    block = lay["blocks"]
    env.write_block(block, [(FRAME_BYTES, lay["ring"], 0)])
    env.configure(ctx, ring_cmdptr=block | 1, cols=COLS, rows=ROWS, ring_frames=8)
    await env.run_context(ctx)
    model = RingModel(Program(env.read_word, block | 1), TILES, 8)
    sent = []
    await send_frames(env, ctx, 1, model, sent)
    await env.settle(ctx)
    before = len(env.transfers_of(ctx, False, DESCRIPTOR))
    await env.wake(ctx)
    model.program.wake()
    await ClockCycles(dut.clk, 300)
    rereads = env.transfers_of(ctx, False, DESCRIPTOR)[before:]
    assert len(rereads) == 1, [(hex(t.address), t.length) for t in rereads]
    await env.settle(ctx)
    await send_frames(env, ctx, 1, model, sent)
    await env.settle(ctx)
    assert model.drops == 1
    assert len(env.transfers_of(ctx, False, DESCRIPTOR)) == before + 1
    Scoreboard("scoreboard", None, env).check_frames(ctx, model, sent)
    env.check_clean()


HOLD_LIMIT = 256


@cocotb.test()
@watched(4_610)
async def test_slow_context_beside_fast(dut):
    """A context with a write limit of 1, late descriptor blocks and slow write responses on its own window
    never holds the frames of three fast contexts, and holds the stream at most the hold limit per frame."""
    env = Environment(dut, 41, per_id_writes=True)
    env.set_memory_latency(1.0, (2, 12))
    await env.start()
    slow, fast = 0, [1, 2, 3]
    rounds = 14
    models, programs = {}, {}
    for ctx in [slow] + fast:
        lay = layout(ctx)
        # one buffer of two frames per block, so that every second frame needs a block fetch
        blocks = [lay["blocks"] + 0x100 * i for i in range(rounds)]
        for index, block in enumerate(blocks):
            branch = (blocks[index + 1], 1) if index + 1 < len(blocks) else (0, 0)
            env.write_block(block, [(2 * FRAME_BYTES, lay["ring"] + 0x1000 * index, index & 1)], branch)
        env.configure(ctx, ring_cmdptr=blocks[0] | 1, cols=COLS, rows=ROWS, ring_frames=32,
                      read_limit=1 if ctx == slow else 8, write_limit=1 if ctx == slow else 8)
        programs[ctx] = blocks[0] | 1
    _, limit = window_of(slow)
    env.reader.slow_ranges.append((layout(slow)["blocks"], layout(slow)["ring"], (600, 800)))
    env.writer.slow_ranges.append((layout(slow)["ring"], limit, (10, 150)))
    for ctx in [slow] + fast:
        await env.run_context(ctx)
        models[ctx] = RingModel(Program(env.read_word, programs[ctx]), TILES, 32)

    # the fast contexts alone first, for their pace on this bus
    sent = {ctx: [] for ctx in [slow] + fast}
    held = {ctx: [] for ctx in [slow] + fast}
    solo = []
    for _ in range(2):
        for ctx in fast:
            beats = env.random_beats(FRAME_BEATS)
            solo.append(await env.send_frame_timed(ctx, beats))
            sent[ctx].append(beats)
    for _ in range(rounds):
        for ctx in [slow] + fast:
            beats = env.random_beats(FRAME_BEATS)
            held[ctx].append(await env.send_frame_timed(ctx, beats))
            sent[ctx].append(beats)
    await env.settle(limit=60000)
    # a burst of the slow context may stand before a fast one on the W channel
    fast_hold = max(solo) + TILE_BEATS

    # fast contexts: every frame written as the model says, and none held past the bus pace
    for ctx in fast:
        written = []
        for beats in sent[ctx]:
            assert models[ctx].frame() is not None
            written.append(beats)
        Scoreboard("scoreboard", None, env).check_frames(ctx, models[ctx], written)
    # the wait for the last bursts of a slow frame is seen on the first beat of the frame after it
    slow_hold = [held[slow][r] + held[fast[0]][r] for r in range(rounds)]
    fast_worst = max(max(held[ctx]) for ctx in fast[1:])
    dut._log.info(f"stream held: slow frame and the one after it at most {max(slow_hold)} cycles, other fast "
                  f"frames at most {fast_worst} cycles, slow frames written {env.pulses['frames_written'][slow]} "
                  f"of {rounds}")
    assert fast_worst <= fast_hold, (fast_worst, solo, held)
    assert max(slow_hold) <= HOLD_LIMIT + 2 * fast_hold, slow_hold

    # slow context: the frames it wrote, in order, with the model's addresses, ring indices and statuses
    events = [index for _, c, index in env.frame_events if c == slow]
    position = 0
    written = []
    for number, beats in enumerate(sent[slow]):
        address = None
        if len(written) < len(events):
            buffer = models[slow].program.current()
            if buffer is not None:
                address = buffer["data"] + models[slow].fill
        landed = address is not None and env.ram.read(address, FRAME_BYTES) == beats_to_bytes(beats)
        entry = models[slow].frame(held_out=not landed)
        if landed:
            written.append(beats)
            assert entry["ring_index"] == events[position], (number, entry, events)
            position += 1
        else:
            # a frame may be dropped only after holding the stream for the limit, or with its program ended
            assert slow_hold[number] >= HOLD_LIMIT or models[slow].program.current() is None, (number, slow_hold)
    assert position == len(events), (position, events)
    Scoreboard("scoreboard", None, env).check_frames(slow, models[slow], written)
    assert sum(count for _, c, count in env.releases if c == slow) == models[slow].drops
    assert 0 < len(written) < rounds, len(written)
    assert env.most_writes[slow] <= 1 and env.most_reads[slow] <= 1
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(1_520)
async def test_tile_reads_beside_read_limit(dut):
    """Tile reads of a fast context keep their solo pace while a context at its read limit of 1 waits for a
    slow read response with a second tile read queued."""
    env = await setup(dut, seed=43, latency=(2, 12), ready=1.0, write_pause=0.0)
    slow, fast = 4, 6
    models, sent = {}, {}
    for ctx in (slow, fast):
        lay = layout(ctx)
        env.write_block(lay["blocks"], [(4 * FRAME_BYTES, lay["ring"], 0)])
        env.configure(ctx, ring_cmdptr=lay["blocks"] | 1, cols=COLS, rows=ROWS,
                      read_limit=1 if ctx == slow else 8)
        await env.run_context(ctx)
        models[ctx] = RingModel(Program(env.read_word, lay["blocks"] | 1), TILES, 16)
        sent[ctx] = []
        await send_frames(env, ctx, 2, models[ctx], sent[ctx], gaps=0.0)
    await env.settle()
    env.reader.slow_ranges.append((layout(slow)["ring"], layout(slow)["images"], (600, 700)))

    async def burst_of_reads(ctx, tag, count):
        """Offers count tile reads back to back; returns the cycles from the first offer to the last AR."""
        start = env.cycle
        rows = []
        for number in range(count):
            row = 16 * tag + number
            await env.tile_read(ctx, tag, number % 2, row, number % TILES)
            rows.append(row)
        while len([t for t in env.transfers_of(ctx, False, TILE) if t.cycle >= start]) < count:
            await RisingEdge(dut.clk)
        return max(t.cycle for t in env.transfers_of(ctx, False, TILE)) - start, rows

    solo, solo_rows = await burst_of_reads(fast, 1, 8)
    await env.settle()
    slow_rows = []
    for number in range(2):
        await env.tile_read(slow, 2, number, 32 + number, 0)
        slow_rows.append(32 + number)
    beside_start = env.cycle
    beside, beside_rows = await burst_of_reads(fast, 3, 8)
    slow_reads = [t for t in env.transfers_of(slow, False, TILE) if t.cycle <= beside_start + beside]
    await env.settle(limit=4000)
    dut._log.info(f"eight fast tile reads took {solo} cycles alone and {beside} beside a context at its limit")
    assert beside <= solo + TILE_BEATS, (solo, beside)
    assert len(slow_reads) == 1, "the second slow read must wait for the first response"

    # every read returned the frame data that the model placed at its ring index
    expected = {}
    for ctx, tag, rows in ((fast, 1, solo_rows), (fast, 3, beside_rows), (slow, 2, slow_rows)):
        for number, row in enumerate(rows):
            ring_index = number % 2 if ctx == fast else number
            tile = number % TILES if ctx == fast else 0
            frame = [beats for entry, beats in zip(models[ctx].frames, sent[ctx]) if entry["ring_index"] == ring_index]
            expected[row] = (tag, frame[-1][4 * tile:4 * tile + 4])
    for row, (tag, beats) in expected.items():
        responses = [r for r in env.tile_responses if r["row"] == row]
        assert [r["data"] for r in responses] == beats, row
        assert all(r["tag"] == tag and not r["flushed"] for r in responses)
    assert env.most_reads[slow] <= 1
    assert not env.kills
    env.check_clean()


@cocotb.test()
@watched(2_330)
async def test_slow_images_beside_fast(dut):
    """Images of a context with a write limit of 1 and slow write responses hold the image stream at most the
    hold limit each, beyond the pace of a fast context alone, and every image of the fast context is written.
    A slow image is dropped only after holding the stream for the limit. Responses slower than the limit then
    cut the next slow image, and fast ones let the image after it into the same buffer."""
    env = Environment(dut, 47, per_id_writes=True)
    env.set_memory_latency(1.0, (2, 12))
    await env.start()
    slow, fast = 5, 2
    rounds = 6
    models = {}
    for ctx in (slow, fast):
        lay = layout(ctx)
        first, second = lay["blocks"] + 0x800, lay["blocks"] + 0x880
        env.write_block(first, [(FRAME_BYTES, lay["images"] + 0x1000 * i, i & 1) for i in range(8)], (second, 8))
        env.write_block(second, [(FRAME_BYTES, lay["images"] + 0x1000 * i, i & 1) for i in range(8, 16)])
        env.configure(ctx, image_cmdptr=first | 8, cols=COLS, rows=ROWS, write_limit=1 if ctx == slow else 8)
        await env.run_context(ctx)
        models[ctx] = ImageModel(Program(env.read_word, first | 8), TILES)
    _, limit = window_of(slow)
    env.writer.slow_ranges.append((layout(slow)["images"], limit, (10, 150)))
    await env.settle()

    sent = {slow: [], fast: []}
    solo = []
    for _ in range(2):
        beats = env.random_beats(FRAME_BEATS)
        await env.image_start(fast)
        solo.append(await env.send_timed("image", fast, beats))
        sent[fast].append(beats)
    held = {slow: [], fast: []}

    async def round_of_images():
        for ctx in (slow, fast):
            beats = env.random_beats(FRAME_BEATS)
            await env.image_start(ctx)
            held[ctx].append(await env.send_timed("image", ctx, beats))
            sent[ctx].append(beats)

    for _ in range(rounds):
        await round_of_images()
    await env.settle(limit=20000)

    # whether a random round reaches the limit depends on its draws, so two rounds follow whose outcome the
    # limit decides: a burst waiting over 300 cycles at the write limit, then none waiting over 40 per burst
    for latency in ((300, 400), (10, 40)):
        env.writer.slow_ranges[-1] = (layout(slow)["images"], limit, latency)
        await round_of_images()
        await env.settle(limit=20000)
    total = rounds + 2

    # the wait for the last bursts of a slow image is seen on the first beat of the image after it
    fast_hold = max(solo) + TILE_BEATS
    slow_hold = [held[slow][r] + held[fast][r] for r in range(total)]
    dut._log.info(f"image stream held: slow image and the one after it at most {max(slow_hold)} cycles, "
                  f"slow images written {env.pulses['images_written'][slow]} of {total}")
    assert max(slow_hold) <= HOLD_LIMIT + 2 * fast_hold, slow_hold

    for beats in sent[fast]:
        address = models[fast].image(False)
        assert env.ram.read(address, FRAME_BYTES) == beats_to_bytes(beats)
    for desc, word in models[fast].statuses.items():
        assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
    assert env.pulses["images_written"][fast] == len(sent[fast])

    landed = []
    for number, beats in enumerate(sent[slow]):
        buffer = models[slow].program.current()
        landed.append(env.ram.read(buffer["data"], FRAME_BYTES) == beats_to_bytes(beats))
        if not landed[-1]:
            assert slow_hold[number] >= HOLD_LIMIT, (number, slow_hold)
        models[slow].image(False, held_out=not landed[-1])
    assert landed[rounds:] == [False, True], landed
    written = sum(landed)
    for desc, word in models[slow].statuses.items():
        assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
    assert env.pulses["images_written"][slow] == written
    assert env.pulses["images_dropped"][slow] == models[slow].drops == total - written
    assert env.most_writes[slow] <= 1
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(5_220)
async def test_slow_w_channel_frame_image(dut):
    """A W channel that takes one beat in 200 cycles refuses a frame and an image for longer than the hold limit
    while their context is at a write limit of 2. Most of these cycles pass with no burst of theirs waiting to
    be issued, so they are the bus's and neither is dropped."""
    env = Environment(dut, 68, per_id_writes=True)
    env.set_memory_latency(1.0, (2, 12))
    await env.start()
    ctx = 6
    lay = layout(ctx)
    image_block = lay["blocks"] + 0x800
    env.write_block(lay["blocks"], [(FRAME_BYTES, lay["ring"], 1)])
    env.write_block(image_block, [(FRAME_BYTES, lay["images"], 1)])
    env.configure(ctx, ring_cmdptr=lay["blocks"] | 1, image_cmdptr=image_block | 1, cols=COLS, rows=ROWS,
                  ring_frames=8, write_limit=2)
    await env.run_context(ctx)
    ring = RingModel(Program(env.read_word, lay["blocks"] | 1), TILES, 8)
    images = ImageModel(Program(env.read_word, image_block | 1), TILES)
    await env.settle(ctx)

    env.writer.w_period = 200
    frame = env.random_beats(FRAME_BEATS)
    ring.frame()
    refused = dict(frame=await env.send_timed("frame", ctx, frame))
    await env.settle(ctx)
    image = env.random_beats(FRAME_BEATS)
    address = images.image(False)
    await env.image_start(ctx)
    refused["image"] = await env.send_timed("image", ctx, image)
    await env.settle(ctx)
    dut._log.info(f"frame and image refused behind the W channel: {refused} cycles")
    dropped = [env.pulses["frames_dropped"][ctx], env.pulses["images_dropped"][ctx]]
    assert dropped == [0, 0], (dropped, refused)
    assert min(refused.values()) > HOLD_LIMIT, refused

    Scoreboard("scoreboard", None, env).check_frames(ctx, ring, [frame])
    assert env.ram.read(address, FRAME_BYTES) == beats_to_bytes(image)
    for desc, word in images.statuses.items():
        assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
    assert env.pulses["images_written"][ctx] == 1
    assert env.most_writes[ctx] <= 2
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(560)
async def test_image_abort_beside_fast(dut):
    """An image of a context at a write limit of 1, with write responses slower than the hold limit, is aborted
    with bursts still queued. The next image of a fast context waits at most the hold limit for them and is
    written, and the slow context's next image takes the buffer that the aborted one left current."""
    env = Environment(dut, 73, per_id_writes=True)
    env.set_memory_latency(1.0, (2, 12))
    await env.start()
    slow, fast = 4, 6
    models, blocks = {}, {}
    for ctx in (slow, fast):
        lay = layout(ctx)
        blocks[ctx] = lay["blocks"] + 0x80
        env.write_block(blocks[ctx], [(FRAME_BYTES, lay["images"], 1), (FRAME_BYTES, lay["images"] + 0x1000, 1)])
        env.configure(ctx, image_cmdptr=blocks[ctx] | 2, cols=COLS, rows=ROWS, write_limit=1 if ctx == slow else 8)
        await env.run_context(ctx)
        models[ctx] = ImageModel(Program(env.read_word, blocks[ctx] | 2), TILES)
    await env.settle()

    sent = []
    held = []
    for _ in range(2):
        if len(sent) == 1:
            # the first burst is issued and the rest wait in the packer for the slow context's write limit
            slow_images = layout(slow)["images"]
            env.writer.slow_ranges.append((slow_images, slow_images + 0x2000, (300, 400)))
            await env.image_start(slow)
            await env.send_image(slow, env.random_beats(FRAME_BEATS)[:FRAME_BEATS - 2], ends=False)
            await RisingEdge(dut.clk)
            dut.image_abort_valid.value = 1
            dut.image_abort_ctx.value = slow
            await RisingEdge(dut.clk)
            dut.image_abort_valid.value = 0
        beats = env.random_beats(FRAME_BEATS)
        await env.image_start(fast)
        held.append(await env.send_timed("image", fast, beats))
        sent.append(beats)
    await env.settle(limit=20000)

    fast_hold = held[0] + TILE_BEATS
    dut._log.info(f"fast image held {held[1]} cycles behind the aborted image, {held[0]} alone")
    assert held[1] <= HOLD_LIMIT + 2 * fast_hold, held
    for beats in sent:
        address = models[fast].image(False)
        assert env.ram.read(address, FRAME_BYTES) == beats_to_bytes(beats)
    for desc, word in models[fast].statuses.items():
        assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
    assert env.pulses["images_written"][fast] == 2
    assert env.pulses["images_dropped"][fast] == 0
    assert env.read_word(blocks[slow] + 12) == 0
    assert env.most_writes[slow] <= 1

    env.writer.slow_ranges.clear()
    beats = env.random_beats(FRAME_BEATS)
    address = models[slow].image(False)
    await env.image_start(slow)
    await env.send_image(slow, beats)
    await env.settle(limit=20000)
    assert address == layout(slow)["images"]
    assert env.ram.read(address, FRAME_BYTES) == beats_to_bytes(beats)
    for desc, word in models[slow].statuses.items():
        assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
    assert env.pulses["images_written"][slow] == 1
    assert env.pulses["images_dropped"][slow] == 0
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(1_300)
async def test_slow_status_beside_fast(dut):
    """A status word of a context at its write limit of 1 waits behind that context's own slow frame burst,
    while three fast contexts that retire a buffer with every one-tile frame keep their solo pace."""
    env = Environment(dut, 53, per_id_writes=True)
    env.set_memory_latency(1.0, (2, 12))
    await env.start()
    slow, fast = 7, [0, 3, 6]
    cols, rows = 8, 8
    beats_per_frame = TILE_BEATS * frame_tiles(cols, rows)
    models = {}
    for ctx in [slow] + fast:
        lay = layout(ctx)
        blocks = [lay["blocks"] + 0x100 * i for i in range(4)]
        for index, block in enumerate(blocks):
            branch = (blocks[index + 1], 8) if index + 1 < len(blocks) else (0, 0)
            env.write_block(block, [(256, lay["ring"] + 0x800 * index + 0x100 * i, 0) for i in range(8)], branch)
        env.configure(ctx, ring_cmdptr=blocks[0] | 8, cols=cols, rows=rows, ring_frames=32,
                      write_limit=1 if ctx == slow else 8)
        await env.run_context(ctx)
        models[ctx] = RingModel(Program(env.read_word, blocks[0] | 8), 1, 32)
    _, limit = window_of(slow)
    env.writer.slow_ranges.append((layout(slow)["ring"], limit, (150, 200)))
    await env.settle()

    sent = {ctx: [] for ctx in [slow] + fast}
    solo = []
    for _ in range(2):
        for ctx in fast:
            beats = env.random_beats(beats_per_frame)
            solo.append(await env.send_frame_timed(ctx, beats))
            sent[ctx].append(beats)
    # two slow frames, so that the status of the first waits behind the burst of the second
    held = []
    for _ in range(3):
        for _ in range(2):
            beats = env.random_beats(beats_per_frame)
            assert await env.send_frame_timed(slow, beats) < HOLD_LIMIT
            sent[slow].append(beats)
        for _ in range(6):
            for ctx in fast:
                beats = env.random_beats(beats_per_frame)
                held.append(await env.send_frame_timed(ctx, beats))
                sent[ctx].append(beats)
    await env.settle(limit=20000)

    # the first fast frame of each run may still wait for the second slow frame to drain
    fast_hold = max(solo) + TILE_BEATS
    fast_worst = max(held[run * 18 + index] for run in range(3) for index in range(1, 18))
    dut._log.info(f"fast frames held at most {fast_worst} cycles, {max(solo)} alone")
    assert fast_worst <= fast_hold, (fast_worst, solo, held)
    for ctx in [slow] + fast:
        events = [index for _, c, index in env.frame_events if c == ctx]
        assert len(events) == len(sent[ctx]), (ctx, events)
        for beats, ring_index in zip(sent[ctx], events):
            entry = models[ctx].frame()
            assert entry["ring_index"] == ring_index
            assert env.ram.read(entry["address"], 256) == beats_to_bytes(beats)
        for desc, word in models[ctx].statuses.items():
            assert env.read_word(desc + 12) == word, (ctx, hex(desc))
    assert env.most_writes[slow] <= 1
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()


@cocotb.test()
@watched(3_160)
async def test_descriptor_fetch_beside_slow(dut):
    """A context with a read limit of 1 whose blocks straddle a 4 KB line and answer after 600 to 800 cycles
    waits for the second burst of every block fetch, while two fast contexts that fetch a block for every
    frame keep their solo pace."""
    env = await setup(dut, seed=59, latency=(2, 12), ready=1.0, write_pause=0.0)
    slow, fast = 1, [2, 3]
    rounds = 6
    models, programs = {}, {}
    for ctx in [slow] + fast:
        lay = layout(ctx)
        if ctx == slow:
            blocks = [lay["blocks"] + 0x1000 * i + 0xFF0 for i in range(rounds)]
            for index, block in enumerate(blocks):
                branch = (blocks[index + 1], 2) if index + 1 < len(blocks) else (0, 0)
                env.write_block(block, [(FRAME_BYTES, lay["ring"] + 0x2000 * index + 0x1000 * i, 0)
                                        for i in range(2)], branch)
            programs[ctx] = blocks[0] | 2
        else:
            blocks = [lay["blocks"] + 0x100 * i for i in range(2 * rounds + 2)]
            for index, block in enumerate(blocks):
                branch = (blocks[index + 1], 1) if index + 1 < len(blocks) else (0, 0)
                env.write_block(block, [(FRAME_BYTES, lay["ring"] + 0x1000 * index, 0)], branch)
            programs[ctx] = blocks[0] | 1
        env.configure(ctx, ring_cmdptr=programs[ctx], cols=COLS, rows=ROWS, ring_frames=32,
                      read_limit=1 if ctx == slow else 8)
        await env.run_context(ctx)
        models[ctx] = RingModel(Program(env.read_word, programs[ctx]), TILES, 32)
    await env.settle()
    env.reader.slow_ranges.append((layout(slow)["blocks"], layout(slow)["ring"], (600, 800)))

    sent = {ctx: [] for ctx in [slow] + fast}
    solo = []
    for ctx in fast:
        beats = env.random_beats(FRAME_BEATS)
        solo.append(await env.send_frame_timed(ctx, beats))
        sent[ctx].append(beats)
    held = {ctx: [] for ctx in [slow] + fast}
    for _ in range(rounds):
        for ctx in [slow] + fast:
            beats = env.random_beats(FRAME_BEATS)
            held[ctx].append(await env.send_frame_timed(ctx, beats))
            sent[ctx].append(beats)
        await ClockCycles(dut.clk, 100)
    await env.settle(limit=20000)

    fast_hold = max(solo) + TILE_BEATS
    fast_worst = max(max(held[ctx]) for ctx in fast)
    dut._log.info(f"fast frames held at most {fast_worst} cycles ({max(solo)} alone), slow frames written "
                  f"{env.pulses['frames_written'][slow]} of {rounds}")
    assert fast_worst <= fast_hold, (fast_worst, solo, held)
    for ctx in fast:
        for _ in sent[ctx]:
            assert models[ctx].frame() is not None
        Scoreboard("scoreboard", None, env).check_frames(ctx, models[ctx], sent[ctx])
    split = [t for t in env.transfers_of(slow, False, DESCRIPTOR) if t.address & 0xFFF == 0]
    assert split, "no block fetch of the slow context was split at a 4 KB line"
    assert env.most_reads[slow] <= 1
    assert not env.kills
    env.check_clean()


@cocotb.test()
@watched(1_420)
async def test_aw_stall_back_to_back(dut):
    """Two two-tile frames, and then two two-tile images, of a context at a write limit of 8 are sent back to
    back while AWREADY is low. The first bursts of a three-tile object of another context on the other stream
    take the address register and the window stage, so the bursts of the first small object wait to be issued
    while the next one's first beat is refused for longer than the hold limit. That wait is the bus's and
    nothing is dropped. The small objects are two tiles because the packer holds eight beats, and a longer
    object would stay in its write state with beats refused."""

    class GatedReady:
        def __init__(self, handle):
            self.handle = handle
            self.closed = False

        @property
        def value(self):
            return self.handle.value

        @value.setter
        def value(self, level):
            self.handle.value = 0 if self.closed else level

    class GatedBus:
        def __init__(self, dut):
            self.dut = dut
            self.m_axi_awready = GatedReady(dut.m_axi_awready)

        def __getattr__(self, name):
            return getattr(self.dut, name)

    # the write responder drives AWREADY through this gate, so the address channel stalls while W is untouched
    env = Environment(dut, 79, per_id_writes=True)
    gate = GatedBus(dut)
    env.writer.dut = gate
    env.set_memory_latency(1.0, (2, 12))
    await env.start()
    large, small = 5, 6
    small_rows = 8
    small_tiles = frame_tiles(COLS, small_rows)
    small_bytes = small_tiles * 256
    rings, images = {}, {}
    for ctx, rows, size in ((large, ROWS, FRAME_BYTES), (small, small_rows, small_bytes)):
        lay = layout(ctx)
        image_block = lay["blocks"] + 0x800
        env.write_block(lay["blocks"], [(size, lay["ring"] + 0x1000 * i, 0) for i in range(4)])
        env.write_block(image_block, [(size, lay["images"] + 0x1000 * i, 1) for i in range(4)])
        env.configure(ctx, ring_cmdptr=lay["blocks"] | 4, image_cmdptr=image_block | 4, cols=COLS, rows=rows,
                      ring_frames=8, write_limit=8)
        await env.run_context(ctx)
        rings[ctx] = RingModel(Program(env.read_word, lay["blocks"] | 4), size // 256, 8)
        images[ctx] = ImageModel(Program(env.read_word, image_block | 4), size // 256)
    await env.settle()

    async def send(stream, ctx, beats):
        if stream == "image":
            await env.image_start(ctx)
        return await env.send_timed(stream, ctx, beats)

    async def stalled_pair(stream, other, traffic_class):
        gate.m_axi_awready.closed = True
        dut.m_axi_awready.value = 0
        large_beats = env.random_beats(FRAME_BEATS)
        blocker = cocotb.start_soon(send(other, large, large_beats))
        valid, ready = getattr(dut, f"{other}_valid"), getattr(dut, f"{other}_ready")
        taken = 0
        while taken < 2 * TILE_BEATS:
            await RisingEdge(dut.clk)
            taken += int(valid.value) & int(ready.value)

        small_beats = [env.random_beats(small_tiles * TILE_BEATS) for _ in range(2)]
        await send(stream, small, small_beats[0])
        first_end = env.cycle
        second = cocotb.start_soon(send(stream, small, small_beats[1]))
        await ClockCycles(dut.clk, 600)
        gate.m_axi_awready.closed = False
        refused = await second
        await blocker
        await env.settle()

        # wait of the first small object's bursts after its last beat
        bursts = [t.cycle for t in env.transfers_of(small, True, traffic_class) if t.cycle > first_end]
        return large_beats, small_beats, bursts[0] - first_end, refused

    large_image, small_frames, frame_wait, frame_refused = await stalled_pair("frame", "image", FRAME)
    large_frame, small_images, image_wait, image_refused = await stalled_pair("image", "frame", IMAGE)
    dut._log.info(f"second small frame and image refused {frame_refused} and {image_refused} cycles, bursts "
                  f"of the first ones issued {frame_wait} and {image_wait} cycles after their last beat")
    assert min(frame_wait, image_wait) > HOLD_LIMIT, (frame_wait, image_wait)
    assert min(frame_refused, image_refused) > HOLD_LIMIT, (frame_refused, image_refused)

    dropped = [env.pulses[name][ctx] for name in ("frames_dropped", "images_dropped") for ctx in (large, small)]
    assert dropped == [0, 0, 0, 0], dropped
    rings[large].frame()
    Scoreboard("scoreboard", None, env).check_frames(large, rings[large], [large_frame])
    events = [index for _, c, index in env.frame_events if c == small]
    assert len(events) == len(small_frames), events
    for beats, ring_index in zip(small_frames, events):
        entry = rings[small].frame()
        assert entry["ring_index"] == ring_index
        assert env.ram.read(entry["address"], small_bytes) == beats_to_bytes(beats)
    for ctx, sent in ((large, [large_image]), (small, small_images)):
        for beats in sent:
            address = images[ctx].image(False)
            assert env.ram.read(address, len(beats) * 64) == beats_to_bytes(beats)
        for model in (rings[ctx], images[ctx]):
            for desc, word in model.statuses.items():
                assert env.read_word(desc + 12) == word, (ctx, hex(desc), hex(env.read_word(desc + 12)), hex(word))
        assert env.pulses["images_written"][ctx] == len(sent)
    assert env.pulses["frames_written"][small] == 2
    assert not env.kills
    check_status_after_data(env)
    env.check_clean()

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cycle_watchdog import watched
from dma_env import FRAME, IMAGE, STATUS, TILE, Environment, beats_to_bytes
from dma_model import (HOLD_LIMIT, RESTORE_CLASS, SAVE_CLASS, SAVE_EVENTS, ImageModel, Program, RingModel,
                       restore_address, save_bursts, save_bytes, save_cut_burst)
from test_dma import COLS, FRAME_BEATS, FRAME_BYTES, ROWS, TILES, layout

MAX_FRAMES = 256


def save_area(ctx):
    return layout(ctx)["base"] + 0x24000


class SaveMonitor:
    """Pulses of the save ports, as (cycle, ctx), and the cycles in which a save beat was offered and refused."""

    def __init__(self, env):
        self.env = env
        self.pulses = dict(issued=[], cut=[], done=[])
        self.refused = 0
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                continue
            for name in self.pulses:
                if int(getattr(dut, f"save_{name}_valid").value):
                    self.pulses[name].append((self.env.cycle, int(getattr(dut, f"save_{name}_ctx").value)))
            if int(dut.save_valid.value) and not int(dut.save_ready.value):
                self.refused += 1


async def setup(dut, seed, latency=(2, 12)):
    env = Environment(dut, seed, per_id_writes=True)
    env.set_memory_latency(1.0, latency)
    env.writer.latency = latency
    await env.start()
    return env, SaveMonitor(env)


async def configure_save(env, ctx, write_limit=8, base=None):
    env.configure(ctx, cols=COLS, rows=ROWS, write_limit=write_limit)
    env.settings["save_base"][ctx] = save_area(ctx) if base is None else base
    env.apply_settings()
    await env.run_context(ctx)


async def pulse(dut, name, ctx):
    getattr(dut, f"{name}_valid").value = 1
    getattr(dut, f"{name}_ctx").value = ctx
    await RisingEdge(dut.clk)
    getattr(dut, f"{name}_valid").value = 0


async def save_start(env, ctx):
    await RisingEdge(env.dut.clk)
    await pulse(env.dut, "save_start", ctx)


async def save_abort(env, ctx):
    env.dut.save_valid.value = 0
    await pulse(env.dut, "save_abort", ctx)


async def send_save(env, ctx, beats, count=None, ends=True):
    """Offers the first count beats of a save, one per cycle; returns the cycle of each beat taken."""
    dut = env.dut
    taken = []
    count = len(beats) if count is None else count
    for index, data in enumerate(beats[:count]):
        dut.save_valid.value = 1
        dut.save_ctx.value = ctx
        dut.save_data.value = data
        dut.save_last.value = int(ends and index == len(beats) - 1)
        while True:
            await RisingEdge(dut.clk)
            if int(dut.save_ready.value):
                break
        taken.append(env.cycle)
    dut.save_valid.value = 0
    dut.save_last.value = 0
    return taken


async def header_kill(env, ctx):
    await RisingEdge(env.dut.clk)
    await pulse(env.dut, "header_kill", ctx)


async def restore_read(env, ctx, tag, tile, row):
    env.dut.tile_restore.value = 1
    cycle = await env.tile_read(ctx, tag, 0, row, tile)
    env.dut.tile_restore.value = 0
    return cycle


def save_writes(env, ctx):
    return [t for t in env.transfers_of(ctx, write=True) if t.traffic_class == SAVE_CLASS]


def save_responses(env, ctx):
    return [cycle for cycle, ident, _, request in env.responses
            if ident == (ctx << 3) | SAVE_CLASS and request is not None]


def mark_dead(env, ctx):
    env.dead |= 1 << ctx
    env.dut.dead.value = env.dead


async def wait_for(env, condition, limit, what):
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        if condition():
            return
    raise AssertionError(f"{what} did not happen within {limit} cycles")


async def save(env, ctx, beats, limit):
    """A whole save from its start pulse, then the bus settles; returns the cycle of each beat taken."""
    await save_start(env, ctx)
    taken = await send_save(env, ctx, beats)
    await env.settle(ctx, limit=limit)
    return taken


def check_saved(env, saves, ctx, beats):
    assert env.ram.read(save_area(ctx), 64 * len(beats)) == beats_to_bytes(beats)
    assert [c for _, c in saves.pulses["issued"]] == [ctx], saves.pulses
    assert [c for _, c in saves.pulses["done"]] == [ctx], saves.pulses


async def expect_kill(env, ctx, event, wait, limit):
    """The context's one kill, with its event code, within wait cycles; the context is then marked dead."""
    await wait_for(env, lambda: env.kills, wait, "the kill")
    mark_dead(env, ctx)
    await env.settle(ctx, limit=limit)
    assert [(c, e) for _, c, e in env.kills] == [(ctx, SAVE_EVENTS[event])], env.kills


@cocotb.test()
@watched(400)
async def test_save_write(dut):
    """A save lands beat by beat at SAVE_BASE onward in 256-byte bursts of the save class. save_issued follows the
    address of its last burst and save_done its last write response."""
    env, saves = await setup(dut, 101, latency=(20, 40))
    ctx = 3
    await configure_save(env, ctx, write_limit=16)
    # the save image of an ensemble of 12 frames
    beats = env.random_beats(save_bytes(12) // 64)
    taken = await save(env, ctx, beats, 2000)

    writes = save_writes(env, ctx)
    assert [t.address for t in writes] == save_bursts(save_area(ctx), len(beats)), writes
    assert all(t.length == 3 and t.size == 6 for t in writes), writes
    check_saved(env, saves, ctx, beats)
    # a beat every cycle while the bus keeps up
    assert taken[-1] - taken[0] == len(beats) - 1, taken
    assert saves.pulses["cut"] == [] and env.kills == []
    issued, done = saves.pulses["issued"][0][0], saves.pulses["done"][0][0]
    assert issued - writes[-1].cycle == 2, (writes[-1].cycle, issued)
    last_response = max(save_responses(env, ctx))
    assert done - last_response == 3, (last_response, done)
    assert issued < done
    env.check_clean()


@cocotb.test()
@watched(1_800)
async def test_save_pacing_slow_responses(dut):
    """With a write limit of 2 and write responses of 100 cycles every burst waits for one response at the limit,
    and no burst waits for the hold limit, so the save is written in full. Summed over the save these waits pass
    the hold limit many times, so a count kept for the whole save would cut it."""
    env, saves = await setup(dut, 102, latency=(100, 100))
    ctx = 5
    await configure_save(env, ctx, write_limit=2)
    beats = env.random_beats(64)
    await save(env, ctx, beats, 3000)

    writes = save_writes(env, ctx)
    assert [t.address for t in writes] == save_bursts(save_area(ctx), len(beats))
    check_saved(env, saves, ctx, beats)
    assert saves.pulses["cut"] == [], saves.pulses
    # each burst's wait at the limit, from the beat that completed it to its address, per the model
    ends = [t.cycle for t in writes]
    waits = [max(0, ends[i] - ends[i - 2] - 100) for i in range(2, len(ends))]
    assert save_cut_burst(waits) is None, waits
    assert saves.refused > 2 * HOLD_LIMIT, saves.refused
    assert env.kills == []
    env.check_clean()


@cocotb.test()
@watched(1_500)
async def test_save_cut_held_response(dut):
    """A write response held past the hold limit keeps the next save burst at the write limit of 2. After 256
    cycles the save is cut: save_cut pulses, no later burst is issued, the rest of the beats are taken at a beat
    per cycle, and neither save_issued nor save_done follows."""
    env, saves = await setup(dut, 103, latency=(10, 20))
    ctx = 2
    await configure_save(env, ctx, write_limit=2)
    held_burst = 4
    held_address = save_area(ctx) + 256 * held_burst
    env.writer.slow_ranges.append((held_address, held_address + 256, (900, 900)))
    beats = env.random_beats(48)
    taken = await save(env, ctx, beats, 2000)

    writes = save_writes(env, ctx)
    # bursts 4 and 5 hold the two write slots, and burst 6 waits
    assert [t.address for t in writes] == save_bursts(save_area(ctx), 4 * (held_burst + 2)), writes
    assert len(saves.pulses["cut"]) == 1 and saves.pulses["cut"][0][1] == ctx, saves.pulses
    cut = saves.pulses["cut"][0][0]
    # burst 6 is complete a few cycles after burst 5's address and is counted from then
    assert HOLD_LIMIT <= cut - writes[-1].cycle <= HOLD_LIMIT + 12, (cut, writes[-1].cycle)
    after = [cycle for cycle in taken if cycle > cut]
    assert after and after[-1] - after[0] == len(after) - 1, "beats after the cut not taken at full rate"
    assert saves.pulses["issued"] == [] and saves.pulses["done"] == []
    assert env.kills == []
    env.check_clean()

    # the next save of the context is written in full
    env.writer.slow_ranges.clear()
    beats = env.random_beats(16)
    await save(env, ctx, beats, 2000)
    check_saved(env, saves, ctx, beats)


@cocotb.test()
@watched(600)
async def test_save_error_response(dut):
    """An error response to a save write kills the context with EvtSaveWrite. The rest of the save is taken,
    save_done never pulses and the context goes idle."""
    env, saves = await setup(dut, 104, latency=(30, 40))
    ctx = 1
    await configure_save(env, ctx)
    bad = save_area(ctx) + 256 * 3
    env.write_error_ranges.append((bad, bad + 256))
    beats = env.random_beats(32)
    await save_start(env, ctx)
    await send_save(env, ctx, beats)
    await expect_kill(env, ctx, "save_write", 400, 2000)
    assert saves.pulses["done"] == [] and saves.pulses["cut"] == []
    env.check_clean()


@cocotb.test()
@watched(500)
async def test_save_window_violation(dut):
    """A save area that runs past the window kills the context with EvtSaveWindow at the first burst outside it.
    No burst outside the window is issued and the rest of the save is taken."""
    env, saves = await setup(dut, 105)
    ctx = 4
    limit = layout(ctx)["limit"]
    base = limit - 3 * 256
    await configure_save(env, ctx, base=base)
    beats = env.random_beats(24)
    await save_start(env, ctx)
    await send_save(env, ctx, beats)
    await expect_kill(env, ctx, "save_window", 200, 1000)
    writes = save_writes(env, ctx)
    assert [t.address for t in writes] == save_bursts(base, 12), writes
    assert saves.pulses["issued"] == [] and saves.pulses["done"] == []
    env.check_clean()


@cocotb.test()
@watched(900)
async def test_save_abort(dut):
    """save_abort in the middle of a save discards the bursts not yet issued. The issued bursts complete, neither
    save_issued nor save_done pulses, and the next save of the context is written in full."""
    env, saves = await setup(dut, 106, latency=(150, 150))
    ctx = 6
    await configure_save(env, ctx, write_limit=2)
    beats = env.random_beats(32)
    await save_start(env, ctx)
    # bursts 0 and 1 take both write slots, burst 2 waits and the stream waits behind it
    sender = cocotb.start_soon(send_save(env, ctx, beats))
    await ClockCycles(dut.clk, 60)
    sender.cancel()
    await save_abort(env, ctx)
    await env.settle(ctx, limit=1000)
    writes = save_writes(env, ctx)
    assert [t.address for t in writes] == save_bursts(save_area(ctx), 8), writes
    assert len(save_responses(env, ctx)) == 2
    assert saves.pulses == dict(issued=[], cut=[], done=[]), saves.pulses

    beats = env.random_beats(16)
    await save(env, ctx, beats, 1500)
    check_saved(env, saves, ctx, beats)
    assert env.kills == []
    env.check_clean()


@cocotb.test()
@watched(1_200)
async def test_save_kill_beside_frames(dut):
    """A header kill of a context in the middle of its save reports EvtSaveHeader once. The rest of the save is
    taken and discarded, nothing waits on the bus, and the frames and image of another context are written as
    the model places them."""
    env, saves = await setup(dut, 107, latency=(40, 60))
    ctx, other = 0, 7
    await configure_save(env, ctx, write_limit=2)
    lay = layout(other)
    image_block = lay["blocks"] + 0x800
    env.write_block(lay["blocks"], [(2 * FRAME_BYTES, lay["ring"], 1), (2 * FRAME_BYTES, lay["ring"] + 0x2000, 0)])
    env.write_block(image_block, [(FRAME_BYTES, lay["images"], 1)])
    env.configure(other, ring_cmdptr=lay["blocks"] | 2, image_cmdptr=image_block | 1, cols=COLS, rows=ROWS,
                  ring_frames=8)
    await env.run_context(other)
    ring = RingModel(Program(env.read_word, lay["blocks"] | 2), TILES, 8)
    images = ImageModel(Program(env.read_word, image_block | 1), TILES)

    frames = []

    async def other_traffic():
        for _ in range(4):
            beats = env.random_beats(FRAME_BEATS)
            entry = ring.frame()
            await env.send_frame(other, beats, gaps=0.2)
            frames.append((entry, beats))
        image = env.random_beats(FRAME_BEATS)
        images.image(False)
        await env.image_start(other)
        await env.send_image(other, image)
        frames.append((None, image))

    traffic = cocotb.start_soon(other_traffic())
    beats = env.random_beats(48)
    await save_start(env, ctx)
    sender = cocotb.start_soon(send_save(env, ctx, beats))
    await ClockCycles(dut.clk, 30)
    await header_kill(env, ctx)
    await wait_for(env, lambda: env.kills, 50, "the kill")
    mark_dead(env, ctx)
    taken = await sender
    await traffic
    # a second header kill of the dead context is not reported
    await header_kill(env, ctx)
    await env.settle(limit=3000)

    assert [(c, e) for _, c, e in env.kills] == [(ctx, SAVE_EVENTS["save_header"])], env.kills
    kill = env.kills[0][0]
    late = [cycle for cycle in taken if cycle > kill]
    assert late and late[-1] - late[0] <= len(late), "save beats after the kill not taken at full rate"
    assert all(t.cycle <= kill + 4 for t in save_writes(env, ctx)), "save burst issued after the kill"
    assert saves.pulses == dict(issued=[], cut=[], done=[]), saves.pulses

    events = [(c, index) for _, c, index in env.frame_events if c == other]
    assert events == [(other, entry["ring_index"]) for entry, _ in frames[:4]], events
    for entry, data in frames[:4]:
        assert env.ram.read(entry["address"], FRAME_BYTES) == beats_to_bytes(data)
    assert env.ram.read(images.written[0], FRAME_BYTES) == beats_to_bytes(frames[4][1])
    for desc, word in list(ring.statuses.items()) + list(images.statuses.items()):
        assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
    assert env.pulses["images_written"][other] == 1
    env.check_clean()


@cocotb.test()
@watched(500)
async def test_restore_reads(dut):
    """A tile request with restore set reads 256 bytes at SAVE_BASE + 256 (tile x max_frames + row) with the
    restore class and answers four beats with its tag and row. A tile read of another context beside it keeps
    the tile class."""
    env, _ = await setup(dut, 108)
    ctx = 2
    await configure_save(env, ctx)
    requests = [(1, 0, 0), (2, 0, 1), (3, 0, 7), (4, 1, 0), (5, 1, 3)]
    contents = {}
    for tag, tile, row in requests:
        address = restore_address(save_area(ctx), tile, row, MAX_FRAMES)
        data = env.random_beats(4)
        env.ram.write(address, beats_to_bytes(data))
        contents[(tag, row)] = data
    for tag, tile, row in requests:
        await restore_read(env, ctx, tag, tile, row)
    await env.settle(ctx, limit=1000)

    reads = [t for t in env.transfers_of(ctx, write=False)]
    assert [t.traffic_class for t in reads] == [RESTORE_CLASS] * len(requests), reads
    assert [t.address for t in reads] == [restore_address(save_area(ctx), tile, row, MAX_FRAMES)
                                          for _, tile, row in requests]
    assert all(t.length == 3 and t.size == 6 for t in reads)
    answers = {}
    for response in env.tile_responses:
        assert not response["flushed"]
        answers.setdefault((response["tag"], response["row"]), []).append(
            (response["beat"], response["data"]))
    for key, data in contents.items():
        assert answers[key] == list(enumerate(data)), key
    assert env.kills == []
    env.check_clean()


@cocotb.test()
@watched(900)
async def test_restore_error_and_window(dut):
    """A read error on a restore kills its context with EvtRestoreRead and flushes its reads as for tiles. A
    restore request outside the window kills with EvtRestoreWindow, is not issued and completes flushed."""
    env, _ = await setup(dut, 109, latency=(30, 40))
    failing, outside = 3, 5
    await configure_save(env, failing)
    bad = restore_address(save_area(failing), 0, 2, MAX_FRAMES)
    env.reader.error_ranges.append((bad, bad + 256))
    for row in range(6):
        await restore_read(env, failing, 9, 0, row)
    await expect_kill(env, failing, "restore_read", 300, 1000)
    by_row = {}
    for response in env.tile_responses:
        if response["tag"] == 9:
            by_row.setdefault(response["row"], []).append(response)
    assert sorted(by_row) == list(range(6)), by_row.keys()
    for row, responses in by_row.items():
        last = responses[-1]
        assert last["beat"] == 3, (row, responses)
        if row >= 2:
            assert last["flushed"] and last["data"] == 0, (row, responses)

    # the first page past the window: tile 1 of a save area one page below the window's end
    limit = layout(outside)["limit"]
    await configure_save(env, outside, base=limit - 256)
    env.tile_responses.clear()
    await restore_read(env, outside, 11, 0, 0)
    await restore_read(env, outside, 12, 0, 1)
    await wait_for(env, lambda: len(env.kills) == 2, 200, "the window kill")
    mark_dead(env, outside)
    await env.settle(outside, limit=1000)
    assert env.kills[1][1:] == (outside, SAVE_EVENTS["restore_window"]), env.kills
    reads = env.transfers_of(outside, write=False)
    assert [t.address for t in reads] == [limit - 256], reads
    flushed = [r for r in env.tile_responses if r["tag"] == 12]
    assert len(flushed) == 1 and flushed[0]["flushed"] and flushed[0]["beat"] == 3, flushed
    env.check_clean()


@cocotb.test()
@watched(300)
async def test_save_window_meets_header_kill(dut):
    """A save burst outside the window and a header kill of the same context in one cycle report one kill,
    with the window code, which comes first in the order of the interface chapter."""
    env, _ = await setup(dut, 110)
    ctx = 4
    limit = layout(ctx)["limit"]
    await configure_save(env, ctx, base=limit - 256)
    select = dut.u_dma.u_axi.u_write_select
    window = select.u_window
    beats = env.random_beats(8)
    await save_start(env, ctx)
    sender = cocotb.start_soon(send_save(env, ctx, beats))
    takes = 0
    met = False
    for _ in range(100):
        await RisingEdge(dut.clk)
        # the second save burst enters the window stage now, and both kills reach the engine in the cycle
        # after next
        if int(select.take.value) and int(select.take_ctx.value) == ctx:
            takes += 1
            if takes == 2:
                await pulse(dut, "header_kill", ctx)
                await RisingEdge(dut.clk)
                met = bool(int(window.out_valid.value) and int(window.out_violation.value))
                break
    assert met, "the window violation did not meet the header kill"
    await sender
    await expect_kill(env, ctx, "save_window", 50, 1000)
    env.check_clean()

import cocotb
from cocotb.triggers import RisingEdge

from cycle_watchdog import watched
from dma_env import IMAGE, Environment, beats_to_bytes, frame_tiles, window_of
from dma_model import ImageModel, Program, velocity_bytes

COLS, ROWS = 8, 24
TILES = frame_tiles(COLS, ROWS)
FRAME_BYTES = TILES * 256
VELOCITY_BYTES = velocity_bytes(COLS * ROWS)
VELOCITY_BEATS = (COLS * ROWS + 31) // 32
FILL = 0xA5


def stream_order(tiles, velocity_beats):
    """Power beats four per tile, velocity beats two per tile, each kind in groups of four. The velocity beats of
    an unfinished group follow the last tile."""
    kinds = []
    pending = 0
    sent = 0
    for _ in range(tiles):
        kinds += [0] * 4
        pending += min(2, velocity_beats - sent - pending)
        if pending >= 4:
            kinds += [1] * 4
            sent += 4
            pending -= 4
    kinds += [1] * pending
    return kinds


def expected_bursts(buffer, kinds, beats):
    """Every whole group of four beats of one kind is a burst at its kind's page, and a partial group is none."""
    bursts = {}
    for kind, origin in ((0, buffer), (1, buffer + FRAME_BYTES)):
        own = [beat for beat, beat_kind in zip(beats, kinds) if beat_kind == kind]
        for group in range(len(own) // 4):
            bursts[origin + 256 * group] = own[4 * group:4 * group + 4]
    return bursts


async def abandon(env, ctx, kinds):
    dut = env.dut
    beats = env.random_beats(len(kinds))
    await env.image_start(ctx, velocity=True)
    await env.send_image(ctx, beats, ends=False, velocity=kinds)
    await RisingEdge(dut.clk)
    dut.image_abort_valid.value = 1
    dut.image_abort_ctx.value = ctx
    await RisingEdge(dut.clk)
    dut.image_abort_valid.value = 0
    await env.settle(ctx)
    return beats


@cocotb.test()
@watched(2500)
async def test_abandoned_velocity_bursts(dut):
    """Velocity images abandoned after each tile write whole four-beat bursts only, and the buffer then takes a
    complete image."""
    env = Environment(dut, seed=81)
    env.set_memory_latency(0.8, (2, 12), 0.2)
    await env.start()
    ctx = 1
    base, _ = window_of(ctx)
    block = base + 0x80
    buffer = base + 0x20000
    size = FRAME_BYTES + VELOCITY_BYTES
    env.write_block(block, [(size, buffer, 1)])
    env.configure(ctx, image_cmdptr=block | 1, cols=COLS, rows=ROWS)
    await env.run_context(ctx)
    await env.settle(ctx)
    assert VELOCITY_BEATS == 6 and TILES == 3

    for tiles in range(1, TILES + 1):
        env.ram.write(buffer, bytes([FILL]) * size)
        start = len(env.transfers)
        kinds = stream_order(tiles, VELOCITY_BEATS)
        beats = await abandon(env, ctx, kinds)
        expected = expected_bursts(buffer, kinds, beats)
        written = [t for t in env.transfers[start:] if t.ctx == ctx and t.write and t.traffic_class == IMAGE]
        lengths = [(hex(t.address), t.length) for t in written if t.length != 3]
        assert not lengths, f"{tiles} tiles: bursts not of four beats {lengths}"
        addresses = sorted(t.address for t in written)
        assert addresses == sorted(expected), (tiles, [hex(a) for a in addresses], [hex(a) for a in expected])
        image = env.ram.read(buffer, size)
        for offset in range(0, size, 256):
            address = buffer + offset
            want = beats_to_bytes(expected[address]) if address in expected else bytes([FILL]) * 256
            assert image[offset:offset + 256] == want, f"{tiles} tiles: page {offset:#x} differs"
        assert env.read_word(block + 12) == 0, f"{tiles} tiles: status written"

    model = ImageModel(Program(env.read_word, block | 1), TILES, COLS * ROWS)
    kinds = stream_order(TILES, VELOCITY_BEATS)
    kinds += [1] * (VELOCITY_BYTES // 64 - kinds.count(1))
    beats = env.random_beats(len(kinds))
    address = model.image(False, velocity=True)
    await env.image_start(ctx, velocity=True)
    await env.send_image(ctx, beats, velocity=kinds)
    await env.settle(ctx)
    power = [beat for beat, kind in zip(beats, kinds) if kind == 0]
    velocity = [beat for beat, kind in zip(beats, kinds) if kind == 1]
    assert env.ram.read(address, FRAME_BYTES) == beats_to_bytes(power)
    assert env.ram.read(model.velocity_address, VELOCITY_BYTES) == beats_to_bytes(velocity)
    for desc, word in model.statuses.items():
        assert env.read_word(desc + 12) == word, (hex(desc), hex(env.read_word(desc + 12)), hex(word))
    assert env.pulses["images_written"][ctx] == 1
    assert env.pulses["images_dropped"][ctx] == 0
    assert all(t.length == 3 for t in env.transfers if t.write and t.traffic_class == IMAGE)
    env.check_clean()

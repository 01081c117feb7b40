import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "svd"))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import FallingEdge, Timer  # noqa: E402

from cycle_watchdog import watched  # noqa: E402
from svd_models import (COEF_BITS, GRAM_BITS, TilePort, gram_exact, pack_pair, save_chunks,  # noqa: E402
                        signed, tile_req_fields, unpack_pair)

MODE_GRAM = 0
MODE_PROJECT = 1
MODE_RESTORE = 3
MAX_FRAMES = 256
COEF_LATENCY = 7
# the store registers a request twice before its bank, then reads the bank and registers the word
STORE_STAGES = 2
STORE_LATENCY = STORE_STAGES + 2


class GramStore:
    """Gram port of the store: two entries per read, two masked entries per write, both reaching the banks
    STORE_STAGES cycles after the port; a read returns the contents of its bank cycle."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.committed = {}
        self.pending = []
        self.reads = []
        self.writes = []

    @property
    def entries(self):
        merged = dict(self.committed)
        for _, key, value in self.pending:
            merged[key] = value
        return merged

    def value(self, row, col):
        if (row, col) not in self.committed:
            # stale contents of an earlier job
            return (self.rng.getrandbits(40) - (1 << 39), self.rng.getrandbits(40) - (1 << 39))
        return self.committed[(row, col)]

    def drive(self, cycle):
        while self.reads and self.reads[0]["due"] < cycle:
            self.reads.pop(0)
        if self.reads and self.reads[0]["due"] == cycle:
            read = self.reads.pop(0)
            for k in range(2):
                re, im = read["words"][k]
                self.dut.g_rd_data[k].value = pack_pair(re, im, GRAM_BITS)

    def sample(self, cycle):
        # a write landing in the cycle of a read is not seen by it
        while self.pending and self.pending[0][0] < cycle:
            _, key, value = self.pending.pop(0)
            self.committed[key] = value
        for read in self.reads:
            if read["bank"] == cycle:
                read["words"] = [self.value(read["row"] + k, read["col"]) for k in range(2)]
        if int(self.dut.g_rd_valid.value):
            self.reads.append(dict(bank=cycle + STORE_STAGES, due=cycle + STORE_LATENCY,
                                   row=int(self.dut.g_rd_row.value), col=int(self.dut.g_rd_col.value)))
        if int(self.dut.g_wr_valid.value):
            row = int(self.dut.g_wr_row.value)
            col = int(self.dut.g_wr_col.value)
            mask = int(self.dut.g_wr_mask.value)
            for k in range(2):
                if mask >> k & 1:
                    value = unpack_pair(int(self.dut.g_wr_data[k].value), GRAM_BITS)
                    self.pending.append((cycle + STORE_STAGES, (row + k, col), value))
                    self.writes.append((row + k, col))


class CoefSupply:
    def __init__(self, dut, table):
        self.dut = dut
        self.table = table
        self.due = []

    def drive(self, cycle):
        if self.due and self.due[0][0] == cycle:
            _, values = self.due.pop(0)
            for s in range(2):
                self.dut.coef[s].value = pack_pair(values[s][0], values[s][1], COEF_BITS)

    def sample(self, cycle):
        if int(self.dut.coef_req_valid.value):
            pair = int(self.dut.coef_req_pair.value)
            row = int(self.dut.coef_req_row.value)
            self.due.append((cycle + COEF_LATENCY, [self.table(pair, 2 * pair + s, row) for s in range(2)]))


class ProjSink:
    def __init__(self, dut, rng, free_delay):
        self.dut = dut
        self.rng = rng
        self.free_delay = free_delay
        self.results = []
        self.frees = []
        self.held = 0

    def drive(self, cycle):
        free = int(bool(self.frees) and self.frees[0] <= cycle)
        if free:
            self.frees.pop(0)
        self.dut.proj_bank_free.value = free

    def sample(self, cycle):
        if int(self.dut.proj_valid.value):
            values = [[unpack_pair(int(self.dut.proj_acc[s][p].value), GRAM_BITS) for p in range(64)]
                      for s in range(2)]
            self.results.append(dict(first=int(self.dut.proj_first_pass.value),
                                     last=int(self.dut.proj_last_pass.value),
                                     last_tile=int(self.dut.proj_last_tile.value), values=values))
            start = max([cycle] + self.frees)
            self.frees.append(start + self.rng.randint(*self.free_delay))


async def run_cycles(dut, models, until, limit):
    cycle = 0
    while cycle < limit:
        await FallingEdge(dut.clk)
        for model in models:
            model.drive(cycle)
        await Timer(1, unit="ns")
        for model in models:
            model.sample(cycle)
        cycle += 1
        if until(cycle):
            return cycle
    for name in ("state_q", "tile_q", "outer_q", "inner_q", "half_full", "u_fetch.issuing_q", "u_fetch.issue_tile_q",
                 "u_fetch.recv_tile_q", "u_fetch.recv_rows_q", "u_fetch.half_busy_q", "u_fetch.accepting_q"):
        handle = dut
        for part in name.split("."):
            handle = getattr(handle, part)
        dut._log.info(f"{name} = {handle.value}")
    raise AssertionError(f"cycle watchdog: no completion within {limit} cycles")


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name in ("start", "cancel", "tile_req_ready", "tile_rsp_valid", "proj_bank_free", "reconstruct", "columns",
                 "recon_pass_ready", "recon_tile_ready", "proj_hold", "restore_ready"):
        getattr(dut, name).value = 0
    for s in range(2):
        dut.vector[s].value = 0
    for p in range(64):
        dut.coef_row[p].value = 0
    dut.tile_rsp.value = 0
    dut.mode.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


def make_frames(rng, count, pixels, scale=32767):
    frames = []
    for _ in range(count):
        frame = np.array([[rng.randint(-scale - 1, scale), rng.randint(-scale - 1, scale)]
                          for _ in range(pixels)], dtype=np.int64)
        frames.append(frame)
    return frames


async def start_job(dut, mode, ctx, tag, base, ring, frames, tiles, pairs=1):
    await FallingEdge(dut.clk)
    dut.mode.value = mode
    dut.job_ctx.value = ctx
    dut.job_tag.value = tag
    dut.ring_base.value = base
    dut.ring_frames.value = ring
    dut.frames.value = frames
    dut.tiles.value = tiles
    dut.pairs.value = pairs
    dut.tile_req_ready.value = 0
    dut.tile_rsp_valid.value = 0
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0


async def gram_job(dut, rng, count, tiles, ring=24, base=20, tag=3, ctx=5):
    port = TilePort(dut, rng)
    store = GramStore(dut, rng)
    pixels = tiles * 64
    frames = make_frames(rng, count, pixels)
    for t in range(count):
        port.frames[(ctx, (base + t) % ring)] = frames[t]
    done = {"seen": False}

    class DoneWatch:
        def drive(self, cycle):
            pass

        def sample(self, cycle):
            if int(dut.done.value):
                done["seen"] = True

    await start_job(dut, MODE_GRAM, ctx, tag, base, ring, count, tiles)
    await run_cycles(dut, [port, store, DoneWatch()], lambda c: done["seen"], 200_000)
    expected_re, expected_im = gram_exact(frames)
    for i in range(count):
        for j in range(count):
            if j < i:
                assert (i, j) not in store.entries, f"entry ({i},{j}) below the diagonal written"
                continue
            got = store.entries.get((i, j))
            assert got == (int(expected_re[i, j]), int(expected_im[i, j])), f"G[{i}][{j}] {got}"
    for i in range(count):
        assert store.entries[(i, i)][1] == 0
    assert all(req["ctx"] == ctx and req["tag"] == tag for req in port.accepted)
    assert len(port.accepted) == count * tiles
    return store


@cocotb.test()
@watched(490)
async def gram_exact_small(dut):
    rng = random.Random(1)
    await reset(dut)
    await gram_job(dut, rng, count=8, tiles=2)
    await gram_job(dut, rng, count=8, tiles=2)
    await gram_job(dut, rng, count=5, tiles=3, tag=4)


@cocotb.test()
@watched(110)
async def gram_exact_full_scale(dut):
    # extreme pixel values: -32768 squared and summed over 256 pixels stays exact
    rng = random.Random(2)
    await reset(dut)
    port = TilePort(dut, rng, ready_rate=1.0, latency=(2, 3), beat_rate=1.0)
    store = GramStore(dut, rng)
    count, tiles = 4, 4
    frames = [np.full((tiles * 64, 2), -32768, dtype=np.int64) for _ in range(count)]
    frames[1][:, 1] = 32767
    for t in range(count):
        port.frames[(0, t)] = frames[t]
    done = {"seen": False}

    class DoneWatch:
        def drive(self, cycle):
            pass

        def sample(self, cycle):
            done["seen"] |= bool(int(dut.done.value))

    await start_job(dut, MODE_GRAM, 0, 1, 0, 16, count, tiles)
    await run_cycles(dut, [port, store, DoneWatch()], lambda c: done["seen"], 100_000)
    expected_re, expected_im = gram_exact(frames)
    for i in range(count):
        for j in range(i, count):
            assert store.entries[(i, j)] == (int(expected_re[i, j]), int(expected_im[i, j]))


@cocotb.test()
@watched(240)
async def projection_exact(dut):
    rng = random.Random(3)
    await reset(dut)
    count, tiles, selected = 8, 2, 5
    pairs = (selected + 1) // 2
    port = TilePort(dut, rng)
    sink = ProjSink(dut, rng, (8, 30))
    frames = make_frames(rng, count, tiles * 64)
    ring, base, ctx = 16, 9, 2
    for t in range(count):
        port.frames[(ctx, (base + t) % ring)] = frames[t]
    limit = (1 << 23) - 1
    coef = {(col, t): (rng.randint(-limit, limit), rng.randint(-limit, limit))
            for col in range(2 * pairs) for t in range(count)}

    def table(pair, col, t):
        return coef[(col, t)] if col < selected else (0, 0)

    supply = CoefSupply(dut, table)
    await start_job(dut, MODE_PROJECT, ctx, 7, base, ring, count, tiles, pairs)
    await run_cycles(dut, [port, supply, sink], lambda c: len(sink.results) == tiles * pairs, 100_000)

    for tile in range(tiles):
        block = np.stack([f[tile * 64:(tile + 1) * 64] for f in frames], axis=1)
        for pair in range(pairs):
            result = sink.results[tile * pairs + pair]
            assert result["first"] == int(pair == 0)
            assert result["last"] == int(pair == pairs - 1)
            assert result["last_tile"] == int(tile == tiles - 1)
            for s in range(2):
                col = 2 * pair + s
                for p in range(64):
                    re = im = 0
                    for t in range(count):
                        xr, xi = int(block[p, t, 0]), int(block[p, t, 1])
                        cr, ci = table(pair, col, t)
                        re += xr * cr - xi * ci
                        im += xr * ci + xi * cr
                    assert result["values"][s][p] == (signed(re, 48), signed(im, 48)), \
                        f"tile {tile} pair {pair} set {s} pixel {p}"



class NoisyTilePort(TilePort):
    """Tile port that leaves random beat fields on the bus while valid is low."""

    def drive(self, cycle):
        super().drive(cycle)
        if self.driven_valid == 0:
            self.dut.tile_rsp.value = self.rng.getrandbits(len(self.dut.tile_rsp))


class JobControl:
    """Start and cancel pulses, one action per cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.actions = []

    def drive(self, cycle):
        self.dut.start.value = 0
        self.dut.cancel.value = 0
        if not self.actions:
            return
        action = self.actions.pop(0)
        if action[0] == "cancel":
            self.dut.cancel.value = 1
            return
        _, ctx, tag, base, ring, frames, tiles, *mode = action
        self.dut.mode.value = mode[0] if mode else MODE_GRAM
        self.dut.job_ctx.value = ctx
        self.dut.job_tag.value = tag
        self.dut.ring_base.value = base
        self.dut.ring_frames.value = ring
        self.dut.frames.value = frames
        self.dut.tiles.value = tiles
        self.dut.pairs.value = 1
        self.dut.start.value = 1

    def sample(self, cycle):
        pass


class PendingCheck:
    """Counts requests and last beats per tag and checks the pending outputs against the counts, allowing one
    cycle for an update."""

    def __init__(self, dut, port):
        self.dut = dut
        self.port = port
        self.count = {}
        self.ctx_of = {}
        self.before = {}
        self.checked = 0

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        tags = int(self.dut.tag_pending.value)
        contexts = int(self.dut.reads_pending.value)
        for tag in set(self.count) | set(self.before):
            was = self.before.get(tag, 0) > 0
            now = self.count.get(tag, 0) > 0
            if was != now:
                continue
            assert (tags >> tag & 1) == int(now), f"tag {tag}: pending {tags >> tag & 1}, {self.count[tag]} out"
            owner = self.ctx_of[tag]
            if now:
                assert contexts >> owner & 1, f"context {owner} not pending with tag {tag} out"
            elif not any(n > 0 and self.ctx_of[t] == owner for t, n in self.count.items()):
                assert not contexts >> owner & 1, f"context {owner} pending with nothing out"
            self.checked += 1
        self.before = dict(self.count)
        if self.port.ready and int(self.dut.tile_req_valid.value):
            fields = tile_req_fields(int(self.dut.tile_req.value))
            self.count[fields["tag"]] = self.count.get(fields["tag"], 0) + 1
            self.ctx_of[fields["tag"]] = fields["ctx"]
        if int(self.dut.tile_rsp_valid.value):
            value = int(self.dut.tile_rsp.value)
            if (value >> 513) & 3 == 3:
                tag = (value >> 523) & 0xF
                self.count[tag] -= 1
                assert self.count[tag] >= 0, f"tag {tag} returned more than it asked"


@cocotb.test()
@watched(240)
async def stale_returns_dropped(dut):
    # a cancelled job's reads come back while the next job fills the same tile halves
    rng = random.Random(4)
    await reset(dut)
    port = NoisyTilePort(dut, rng, latency=(40, 80))
    store = GramStore(dut, rng)
    control = JobControl(dut)
    pending = PendingCheck(dut, port)
    count, tiles, ring = 8, 2, 16
    old_ctx, old_tag, new_ctx, new_tag, new_base = 1, 6, 5, 7, 11
    old_frames = make_frames(rng, count, tiles * 64)
    new_frames = make_frames(rng, count, tiles * 64)
    for t in range(count):
        port.frames[(old_ctx, t)] = old_frames[t]
        port.frames[(new_ctx, (new_base + t) % ring)] = new_frames[t]
    state = {"cycle": 0, "done": False, "stale": 0}

    class Watch:
        def drive(self, cycle):
            pass

        def sample(self, cycle):
            state["done"] |= bool(int(dut.done.value))
            if int(dut.tile_rsp_valid.value) and (int(dut.tile_rsp.value) >> 523) & 0xF == old_tag:
                state["stale"] += int(state.get("new_running", False) and not state["done"])

    models = [control, port, store, pending, Watch()]

    async def run_until(until, limit, name):
        for _ in range(limit):
            await FallingEdge(dut.clk)
            for model in models:
                model.drive(state["cycle"])
            await Timer(1, unit="ns")
            for model in models:
                model.sample(state["cycle"])
            state["cycle"] += 1
            if until():
                return
        raise AssertionError(f"cycle watchdog: {name} within {limit} cycles")

    control.actions.append(("start", old_ctx, old_tag, 0, ring, count, tiles))
    await run_until(lambda: len(port.accepted) >= count + 3 and port.outstanding(old_ctx) >= 4, 20_000,
                    "old job in its second tile")
    control.actions.append(("cancel",))
    control.actions.append(("start", new_ctx, new_tag, new_base, ring, count, tiles))
    await run_until(lambda: not control.actions, 10, "cancel and restart")
    state["new_running"] = True
    port.latency = (4, 20)
    await run_until(lambda: state["done"], 50_000, "new job")
    await run_until(lambda: port.outstanding() == 0, 50_000, "stale returns")
    settle = {"left": 4}

    def settled():
        settle["left"] -= 1
        return settle["left"] == 0

    await run_until(settled, 4, "settle")

    dut._log.info(f"{state['stale']} stale beats during the new job, {pending.checked} pending checks, "
                  f"{state['cycle']} cycles")
    assert state["stale"] > 0, "no stale return met the new job"
    assert int(dut.tag_pending.value) == 0, "reads still pending after every return"
    assert int(dut.reads_pending.value) == 0, "context still pending after every return"
    assert pending.checked > 0
    new_requests = [req for req in port.accepted if req["tag"] == new_tag]
    assert all(req["ctx"] == new_ctx for req in new_requests)
    assert len(new_requests) == count * tiles
    expected_re, expected_im = gram_exact(new_frames)
    for i in range(count):
        for j in range(i, count):
            got = store.entries.get((i, j))
            assert got == (int(expected_re[i, j]), int(expected_im[i, j])), f"G[{i}][{j}] {got}"


class RestoreSink:
    """Takes the restore stream with random ready and checks that done follows the last beat."""

    def __init__(self, dut, rng, ready_rate):
        self.dut = dut
        self.rng = rng
        self.ready_rate = ready_rate
        self.ready = 0
        self.beats = []
        self.done = 0
        self.last_taken = None
        self.waiting = None

    def drive(self, cycle):
        self.ready = int(self.rng.random() < self.ready_rate)
        self.dut.restore_ready.value = self.ready

    def sample(self, cycle):
        valid = int(self.dut.restore_valid.value)
        data = int(self.dut.restore_data.value)
        if self.waiting is not None:
            assert valid and data == self.waiting, "restore beat changed while it waited"
        self.waiting = data if valid and not self.ready else None
        if int(self.dut.done.value):
            self.done += 1
            assert self.last_taken == cycle - 1, "done not in the cycle after the last beat"
        if valid and self.ready:
            assert self.done == 0, "restore beat after done"
            self.beats.append(data)
            self.last_taken = cycle


def save_area(rng, frames):
    return [rng.getrandbits(2048) for _ in range(save_chunks(frames))]


def check_restore(port, sink, area, ctx, tag):
    requests = [req for req in port.accepted if req["tag"] == tag]
    assert len(requests) == len(area), f"{len(requests)} restore requests for {len(area)} chunks"
    for index, req in enumerate(requests):
        assert req["restore"] == 1 and req["ctx"] == ctx
        assert (req["tile"], req["row"]) == divmod(index, MAX_FRAMES), f"request {index} at {req}"
    expected = [(chunk >> (512 * beat)) & ((1 << 512) - 1) for chunk in area for beat in range(4)]
    assert len(sink.beats) == len(expected), f"{len(sink.beats)} beats, {len(expected)} expected"
    for index, (got, want) in enumerate(zip(sink.beats, expected)):
        assert got == want, f"restore beat {index} differs"
    assert sink.done == 1


@cocotb.test()
@watched(3_900)
async def restore_stream(dut):
    # N = 96 spans two buffer halves and ends in a part-filled one, N = 9 is a single short half
    rng = random.Random(5)
    await reset(dut)
    for frames, ctx, tag in ((96, 3, 9), (9, 6, 10)):
        port = TilePort(dut, rng, max_frames=MAX_FRAMES)
        sink = RestoreSink(dut, rng, 0.7)
        area = save_area(rng, frames)
        port.save_areas[ctx] = area
        await start_job(dut, MODE_RESTORE, ctx, tag, 0, 16, frames, 1)
        await run_cycles(dut, [port, sink], lambda c: sink.done and port.outstanding() == 0, 40_000)
        check_restore(port, sink, area, ctx, tag)
        dut._log.info(f"restore of N = {frames}: {len(area)} chunks, {len(sink.beats)} beats")


@cocotb.test()
@watched(180)
async def restore_cancel(dut):
    # a restore cancelled with reads in flight, then another one: the old returns are dropped by tag
    rng = random.Random(6)
    await reset(dut)
    port = NoisyTilePort(dut, rng, latency=(40, 80), max_frames=MAX_FRAMES)
    sink = RestoreSink(dut, rng, 0.9)
    control = JobControl(dut)
    old_ctx, old_tag, new_ctx, new_tag, frames = 1, 12, 4, 13, 16
    port.save_areas[old_ctx] = save_area(rng, frames)
    area = save_area(rng, frames)
    port.save_areas[new_ctx] = area
    control.actions.append(("start", old_ctx, old_tag, 0, 16, frames, 1, MODE_RESTORE))
    models = [control, port, sink]
    await run_cycles(dut, models, lambda c: port.outstanding(old_ctx) >= 6, 2_000)
    assert not sink.beats
    control.actions.append(("cancel",))
    control.actions.append(("start", new_ctx, new_tag, 0, 16, frames, 1, MODE_RESTORE))
    stale = {"beats": 0}

    class Watch:
        def drive(self, cycle):
            pass

        def sample(self, cycle):
            if int(dut.tile_rsp_valid.value) and (int(dut.tile_rsp.value) >> 523) & 0xF == old_tag:
                stale["beats"] += 1

    port.latency = (4, 20)
    await run_cycles(dut, models + [Watch()], lambda c: sink.done and port.outstanding() == 0, 6_000)
    assert stale["beats"] > 0, "no stale return met the new restore"
    check_restore(port, sink, area, new_ctx, new_tag)
    assert int(dut.tag_pending.value) == 0

import random
from dataclasses import dataclass, field

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from pyuvm import uvm_analysis_port, uvm_component, uvm_env, uvm_subscriber, uvm_test

from bitpack import pack, pack_array, unpack_array
from cycle_watchdog import WatchedTest
from ysr_model import ingress as reference

CONTEXTS = 8
SLOTS = 3
LANES = 128
MAX_CHANNELS = 128
MAX_SAMPLES = 384
BEAT_CHANNELS = 16
DISCARD_BACKLOG_MAX = 2
LOST_BACKLOG_MAX = 3
HALF_ADDR_BITS = 8
ACQ_FIELDS = [("channels", 8), ("samples", 10), ("cols", 9), ("rows", 9), ("angles", 5),
              ("grid_x0", 16), ("grid_z0", 16), ("grid_dx", 5), ("grid_dz", 5), ("elem_x0", 16),
              ("elem_pitch", 8), ("fnum", 8), ("demod_step", 16), ("sum_shift", 3), ("out_shift", 4)]
ACQ_BITS = sum(width for _, width in ACQ_FIELDS)


def issue_word(ctx, angle, first=0, last=0, empty=0, slot=0):
    return (ctx << 9) | (angle << 5) | (first << 4) | (last << 3) | (empty << 2) | slot


def decode_token(word):
    return dict(ctx=word >> 10, angle=(word >> 6) & 15, first=(word >> 5) & 1, last=(word >> 4) & 1,
                full=(word >> 3) & 1, broken=(word >> 2) & 1, slot=word & 3)


@dataclass
class Grant:
    ctx: int
    angle: int
    slot: int
    token: int
    active: bool = False


@dataclass
class Packet:
    ctx: int
    angle: int
    hit: bool
    grant: object
    index: int = 0
    beats: list = field(default_factory=list)


class IngressModel:
    """Pairing, ending and retirement rules of the ingress, one beat at a time in stream order."""

    def __init__(self, shapes):
        self.shapes = shapes
        self.dead = [0] * CONTEXTS
        self.table = []
        self.tokens = []
        self.open = None
        self.discards = [0] * CONTEXTS
        self.lost = [0] * CONTEXTS
        self.released = []
        self.slot_data = {}

    def beats_of(self, ctx):
        channels, samples = self.shapes[ctx]
        return channels // BEAT_CHANNELS * samples

    def shape_ok(self, ctx):
        channels, samples = self.shapes[ctx]
        return (channels % BEAT_CHANNELS == 0 and 0 < channels <= MAX_CHANNELS
                and 0 < samples <= MAX_SAMPLES)

    def issue(self, ctx, angle, first, last, empty, slot):
        token = dict(ctx=ctx, angle=angle, first=first, last=last, full=0, broken=0, slot=slot,
                     resolved=False)
        self.tokens.append(token)
        if empty:
            token.update(broken=1, resolved=True)
        else:
            self.table.append(Grant(ctx, angle, slot, len(self.tokens) - 1))

    def retire(self, grant, full, lost):
        self.table.remove(grant)
        token = self.tokens[grant.token]
        token.update(resolved=True, full=int(full), broken=int(not full))
        if full:
            token["data"] = dict(self.slot_data[grant.slot])
        else:
            self.released.append(grant.slot)
            if lost and not self.dead[grant.ctx]:
                self.lost[grant.ctx] += 1

    def close_short(self):
        packet = self.open
        if packet.hit:
            self.discards[packet.ctx] += 1
            self.retire(packet.grant, full=False, lost=True)
        self.open = None

    def beat(self, ctx, angle, last, data):
        packet = self.open
        if packet is not None and (packet.ctx, packet.angle) != (ctx, angle):
            self.close_short()
            packet = None
        if packet is None:
            waiting = [g for g in self.table if not g.active]
            match = next((g for g in waiting if (g.ctx, g.angle) == (ctx, angle)), None)
            if match is None:
                self.discards[ctx] += 1
                packet = Packet(ctx, angle, False, None)
            else:
                for grant in waiting[:waiting.index(match)]:
                    if grant.ctx == ctx:
                        self.retire(grant, full=False, lost=True)
                if self.dead[ctx] or not self.shape_ok(ctx):
                    self.retire(match, full=False, lost=True)
                    packet = Packet(ctx, angle, False, None)
                else:
                    match.active = True
                    self.slot_data[match.slot] = {}
                    packet = Packet(ctx, angle, True, match)
            self.open = packet
        count = self.beats_of(ctx)
        index = packet.index
        if packet.hit:
            self.slot_data[packet.grant.slot][index] = data
        packet.index += 1
        at_count = index == count - 1
        if (last or at_count) and packet.hit:
            if at_count and last and not self.dead[ctx]:
                self.retire(packet.grant, full=True, lost=False)
            else:
                if not self.dead[ctx]:
                    self.discards[ctx] += 1
                self.retire(packet.grant, full=False, lost=True)
            packet.hit, packet.grant = False, None
        # an overlong packet keeps its tail up to TLAST, without a grant and uncounted
        if last:
            self.open = None

    def stall(self):
        """The board stopped for longer than two firing timeouts."""
        packet = self.open
        if packet is not None and packet.hit:
            self.retire(packet.grant, full=False, lost=True)
        self.open = None

    def expire_all(self):
        self.stall()
        for grant in list(self.table):
            self.retire(grant, full=False, lost=True)


class TokenScoreboard(uvm_subscriber):
    """Tokens as the delay generator takes them, compared in order with the model's."""

    def build_phase(self):
        self.tokens = []

    def write(self, token):
        self.tokens.append(token)

    def compare(self, model_tokens):
        assert len(self.tokens) == len(model_tokens), \
            f"{len(self.tokens)} tokens out, model has {len(model_tokens)}"
        for index, (got, want) in enumerate(zip(self.tokens, model_tokens)):
            for key in ("ctx", "angle", "first", "last", "full", "broken"):
                assert got[key] == want[key], f"token {index} {key}: {got} vs {want}"
            if want["full"]:
                assert got["slot"] == want["slot"], f"token {index}: {got} vs {want}"


class Bench(uvm_component):
    """Cycle loop at the falling edge: the board, the scheduler's issue records and the store reads."""

    def build_phase(self):
        self.token_port = uvm_analysis_port("token_port", self)

    @property
    def tokens(self):
        return self.scoreboard.tokens

    @tokens.setter
    def tokens(self, value):
        self.scoreboard.tokens = value

    def setup(self, dut, rng, shapes, timeout):
        self.dut = dut
        self.rng = rng
        self.shapes = shapes
        self.timeout = timeout
        self.model = IngressModel(shapes)
        self.cycle = 0
        self.beats = []
        self.issues = []
        self.reads = []
        self.read_results = []
        self.pending_reads = []
        self.tokens = []
        self.token_rate = 0.7
        self.releases = []
        self.discards = [0] * CONTEXTS
        self.lost = [0] * CONTEXTS
        self.discard_backlog = [0] * CONTEXTS
        self.lost_backlog = [0] * CONTEXTS
        self.peak_discard_backlog = [0] * CONTEXTS
        self.writes = []
        self.busy = 0
        self.tready_before = 0
        self.beat_driven = False
        self.log = []

    def drive_static(self):
        dut = self.dut
        cfgs = [dict(channels=c, samples=s, cols=16, rows=16, angles=3) for c, s in self.shapes]
        dut.acq_cfg.value = pack_array([pack(ACQ_FIELDS, cfg) for cfg in cfgs], ACQ_BITS)
        dut.dead.value = pack_array(self.model.dead, 1)
        dut.fire_timeout.value = self.timeout

    def idle_inputs(self):
        dut = self.dut
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tuser.value = 0
        dut.s_axis_tlast.value = 0
        dut.issue_valid.value = 0
        dut.issue.value = 0
        dut.token_ready.value = 0
        dut.rd_valid.value = 0
        dut.rd_slot.value = 0
        dut.rd_even_addr.value = 0
        dut.rd_odd_addr.value = 0
        self.drive_static()

    async def tick(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        # outputs of the last edge
        mask = int(dut.slot_release.value)
        for slot in range(SLOTS):
            if mask >> slot & 1:
                self.releases.append((slot, self.cycle))
        discard_now = unpack_array(int(dut.discard_count.value), 2, CONTEXTS)
        lost_now = unpack_array(int(dut.lost_count.value), 2, CONTEXTS)
        for context in range(CONTEXTS):
            self.discards[context] += discard_now[context]
            self.lost[context] += lost_now[context]
            self.count_backlog(context, discard_now[context], lost_now[context])
        if int(dut.wr_valid.value):
            self.writes.append((int(dut.wr_slot.value), int(dut.wr_group.value), int(dut.wr_sample.value)))
        self.busy = int(dut.busy.value)
        while self.pending_reads and self.pending_reads[0][0] == self.cycle:
            _, slot, pair = self.pending_reads.pop(0)
            even = unpack_array(int(dut.rd_even.value), 32, LANES)
            odd = unpack_array(int(dut.rd_odd.value), 32, LANES)
            self.read_results.append((slot, pair, even, odd))

        # tokens
        ready = int(self.rng.random() < self.token_rate)
        dut.token_ready.value = ready
        if ready and int(dut.token_valid.value):
            self.token_port.write(decode_token(int(dut.token.value)))

        # stream: a beat stays until an edge with TREADY high has taken it
        taken = self.tready_before or not self.beat_driven
        self.tready_before = int(dut.s_axis_tready.value)
        if taken:
            beat = self.beats.pop(0) if self.beats else None
            self.beat_driven = beat is not None
            if beat is not None:
                self.log.append(beat[:3])
            if beat is None:
                dut.s_axis_tvalid.value = 0
            else:
                ctx, angle, last, data = beat
                dut.s_axis_tvalid.value = 1
                dut.s_axis_tuser.value = (ctx << 4) | angle
                dut.s_axis_tlast.value = last
                dut.s_axis_tdata.value = data

        # issue records, where None stands for a cycle without one
        dut.issue_valid.value = 0
        if self.issues and int(dut.issue_ready.value):
            record = self.issues.pop(0)
            if record is not None:
                dut.issue_valid.value = 1
                dut.issue.value = issue_word(*record)
                self.model.issue(*record)

        # store reads
        dut.rd_valid.value = 0
        if self.reads:
            slot, pair = self.reads.pop(0)
            dut.rd_valid.value = 1
            dut.rd_slot.value = slot
            address = pack_array([pair] * LANES, HALF_ADDR_BITS)
            dut.rd_even_addr.value = address
            dut.rd_odd_addr.value = address
            self.pending_reads.append((self.cycle + 2, slot, pair))

    def count_backlog(self, context, discards, lost):
        """The top level feeds these counts to one-event-a-cycle counters through backlogs with these bounds."""
        discard_backlog = self.discard_backlog[context]
        lost_backlog = self.lost_backlog[context]
        self.discard_backlog[context] = discard_backlog + discards - int(discard_backlog != 0)
        self.lost_backlog[context] = lost_backlog + lost - int(lost_backlog != 0)
        self.peak_discard_backlog[context] = max(self.peak_discard_backlog[context],
                                                 self.discard_backlog[context])
        assert self.discard_backlog[context] <= DISCARD_BACKLOG_MAX, \
            f"discard backlog of context {context} reached {self.discard_backlog[context]}"
        assert self.lost_backlog[context] <= LOST_BACKLOG_MAX, \
            f"lost backlog of context {context} reached {self.lost_backlog[context]}"

    async def drain(self, limit=20000):
        for _ in range(limit):
            if not (self.beats or self.issues or self.reads or self.pending_reads):
                return
            await self.tick()
        raise AssertionError("stimulus did not drain")

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    # stimulus
    def packet(self, ctx, angle, beats=None, last=True, gaps=0, model=True):
        channels, samples = self.shapes[ctx]
        count = channels // BEAT_CHANNELS * samples if beats is None else beats
        for index in range(count):
            data = self.rng.getrandbits(512)
            is_last = int(last and index == count - 1)
            self.beats.append((ctx, angle, is_last, data))
            if model:
                self.model.beat(ctx, angle, is_last, data)
            for _ in range(self.rng.randint(0, gaps)):
                self.beats.append(None)

    def grant(self, ctx, angle, slot, first=0, last=0):
        self.issues.append((ctx, angle, first, last, 0, slot))

    async def readback(self, token):
        channels, samples = self.shapes[token["ctx"]]
        groups = channels // BEAT_CHANNELS
        self.read_results = []
        for pair in range(samples // 2):
            self.reads.append((token["slot"], pair))
        await self.drain()
        data = token["data"]
        for slot, pair, even, odd in self.read_results:
            for parity, values in ((0, even), (1, odd)):
                sample = 2 * pair + parity
                for channel in range(channels):
                    beat = data[sample * groups + channel // BEAT_CHANNELS]
                    lane = channel % BEAT_CHANNELS
                    expected = (beat >> (32 * lane)) & 0xFFFFFFFF
                    assert values[channel] == expected, \
                        f"slot {slot} sample {sample} channel {channel}: {values[channel]:#x} vs {expected:#x}"

    async def settle_tokens(self, limit=5000):
        """Pop tokens until every resolved model token has come out, then compare."""
        want = [t for t in self.model.tokens if t["resolved"]]
        for _ in range(limit):
            if len(self.tokens) >= len(want) and not int(self.dut.token_valid.value):
                break
            await self.tick()
        await self.idle(3)
        self.scoreboard.compare(self.model.tokens)

    def check_counters(self):
        assert self.discards == self.model.discards, f"discards {self.discards} vs {self.model.discards}"
        assert self.lost == self.model.lost, f"lost {self.lost} vs {self.model.lost}"
        assert sorted(slot for slot, _ in self.releases) == sorted(self.model.released), \
            f"released {self.releases} vs {self.model.released}"


class IngressEnv(uvm_env):
    def build_phase(self):
        self.bench = Bench("bench", self)
        self.scoreboard = TokenScoreboard("scoreboard", self)

    def connect_phase(self):
        self.bench.token_port.connect(self.scoreboard.analysis_export)
        self.bench.scoreboard = self.scoreboard


class IngressTest(WatchedTest, uvm_test):
    seed_offset = 0
    timeout = 600

    def build_phase(self):
        self.env = IngressEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        dut = cocotb.top
        rng = random.Random(cocotb.RANDOM_SEED * 7 + self.seed_offset)
        shapes = [(16 * rng.randint(1, 2), 2 * rng.randint(2, 6)) for _ in range(CONTEXTS)]
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
        bench = self.env.bench
        bench.setup(dut, rng, shapes, self.timeout)
        dut.rst_n.value = 0
        bench.idle_inputs()
        await ClockCycles(dut.clk, 3)
        assert int(dut.s_axis_tready.value) == 0
        assert int(dut.issue_ready.value) == 0
        assert int(dut.token_valid.value) == 0
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await bench.idle(2)
        await self.scenario(dut, bench)
        self.drop_objection()


async def full_check(bench):
    await bench.drain()
    await bench.settle_tokens()
    for token in bench.model.tokens:
        if token["full"]:
            await bench.readback(token)
    bench.check_counters()


@pyuvm.test()
class MatchedPacketsLand(IngressTest):
    """Granted packets land bit-exact in their slots and come out as full tokens in issue order."""

    expected_cycles = 560


    async def scenario(self, dut, bench):
        for round_index in range(6):
            slots = list(range(SLOTS))
            bench.rng.shuffle(slots)
            pairs = bench.rng.sample([(c, a) for c in range(CONTEXTS) for a in range(4)], SLOTS)
            for (ctx, angle), slot in zip(pairs, slots):
                bench.grant(ctx, angle, slot, first=int(angle == 0))
            await bench.drain()
            await bench.idle(3)
            for ctx, angle in pairs:
                bench.packet(ctx, angle, gaps=bench.rng.choice([0, 0, 2]))
            await full_check(bench)
            bench.tokens, bench.model.tokens = [], []
        assert len(bench.writes) > 0


@pyuvm.test()
class ReadWhileWrite(IngressTest):
    """The store is read from one slot while the ingress writes another, with both sides bit-exact."""

    expected_cycles = 80
    seed_offset = 9

    async def scenario(self, dut, bench):
        first, second = (0, 1), (4, 2)
        bench.grant(first[0], first[1], 0)
        await bench.drain()
        await bench.idle(3)
        bench.packet(*first)
        await bench.drain()
        await bench.settle_tokens()
        held = bench.model.tokens[0]
        bench.grant(second[0], second[1], 1)
        await bench.drain()
        await bench.idle(3)
        bench.packet(*second)
        channels, samples = bench.shapes[first[0]]
        while len(bench.reads) < len(bench.beats):
            bench.reads += [(0, pair) for pair in range(samples // 2)]
        await bench.readback(held)
        await bench.settle_tokens()
        await bench.readback(bench.model.tokens[1])
        assert [t["full"] for t in bench.tokens] == [1, 1]


@pyuvm.test()
class FloodDoesNotShift(IngressTest):
    """Grants A1, A2, B0 outstanding and an extra (A,0) packet: B's firing is still taken."""

    expected_cycles = 210
    seed_offset = 1

    async def scenario(self, dut, bench):
        a, b = 2, 5
        bench.grant(a, 1, 0)
        bench.grant(a, 2, 1, last=1)
        bench.grant(b, 0, 2, first=1)
        await bench.drain()
        await bench.idle(3)
        bench.packet(a, 0)
        bench.packet(a, 1)
        bench.packet(a, 2)
        bench.packet(b, 0)
        bench.packet(7, 9, beats=5)
        await full_check(bench)
        assert [t["full"] for t in bench.tokens] == [1, 1, 1]
        assert bench.discards[a] == 1 and bench.discards[7] == 1 and bench.discards[b] == 0

        # B's packet ahead of A's older grants retires nothing of A
        bench.tokens, bench.model.tokens = [], []
        bench.grant(a, 1, 2)
        bench.grant(a, 2, 0, last=1)
        bench.grant(b, 0, 1, first=1)
        await bench.drain()
        await bench.idle(3)
        bench.packet(b, 0)
        bench.packet(a, 0, beats=2)
        bench.packet(a, 1)
        bench.packet(a, 2)
        await full_check(bench)
        assert [t["full"] for t in bench.tokens] == [1, 1, 1]
        assert bench.lost == [0] * CONTEXTS


@pyuvm.test()
class SamePairOldestFirst(IngressTest):
    """Three grants of one context and angle: each packet takes the oldest, a lost one retires only older."""

    expected_cycles = 230
    seed_offset = 8

    async def scenario(self, dut, bench):
        ctx = 3
        for slot in (2, 0, 1):
            bench.grant(ctx, 0, slot, first=1, last=1)
        await bench.drain()
        await bench.idle(3)
        for _ in range(3):
            bench.packet(ctx, 0, gaps=1)
        await full_check(bench)
        assert [(t["full"], t["slot"]) for t in bench.tokens] == [(1, 2), (1, 0), (1, 1)]

        # a lost firing of the same context: its grant retires when the next packet arrives
        bench.tokens, bench.model.tokens = [], []
        bench.grant(ctx, 1, 0)
        bench.grant(ctx, 2, 1)
        bench.grant(6, 1, 2)
        await bench.drain()
        await bench.idle(3)
        bench.packet(ctx, 2)
        bench.packet(6, 1)
        await full_check(bench)
        assert [t["full"] for t in bench.tokens] == [0, 1, 1]
        assert bench.lost[ctx] == 1 and bench.lost[6] == 0


@pyuvm.test()
class ShortAndOverlong(IngressTest):
    """A short packet and one past its count are discarded; nothing past the count is written."""

    expected_cycles = 70
    seed_offset = 2

    async def scenario(self, dut, bench):
        a, b, c = 0, 1, 3
        bench.grant(a, 0, 0, first=1)
        bench.grant(b, 0, 1, first=1)
        bench.grant(c, 0, 2, first=1)
        await bench.drain()
        await bench.idle(3)
        count_a = bench.model.beats_of(a)
        count_b = bench.model.beats_of(b)
        bench.packet(a, 0, beats=count_a - 1)
        bench.packet(b, 0, beats=count_b + 3)
        bench.packet(c, 0)
        await full_check(bench)
        assert [t["full"] for t in bench.tokens] == [0, 0, 1]
        assert sum(1 for w in bench.writes if w[0] == 1) == count_b
        assert bench.lost[a] == 1 and bench.lost[b] == 1
        assert bench.discards[a] == 1 and bench.discards[b] == 1


@pyuvm.test()
class OverlongCountsOnce(IngressTest):
    """Overlong packets, matched or not, count once however long their tails; cuts and floods in between."""

    expected_cycles = 590
    seed_offset = 9

    async def scenario(self, dut, bench):
        a, b = 4, 2
        count_a = bench.model.beats_of(a)
        bench.grant(a, 0, 0, first=1)
        bench.grant(a, 1, 1)
        bench.grant(a, 2, 2, last=1)
        await bench.drain()
        await bench.idle(3)
        bench.packet(a, 0, beats=count_a + 1)
        bench.packet(a, 1, beats=2 * count_a + 3)
        bench.packet(a, 2, beats=count_a, last=False)
        bench.packet(a, 2, beats=1)
        bench.packet(a, 9, beats=count_a + 2)
        await full_check(bench)
        assert [t["full"] for t in bench.tokens] == [0, 0, 0]
        assert bench.discards[a] == 4 and bench.lost[a] == 3

        # a matched packet cut by a one-beat unmatched one of the same context: two events in one cycle
        bench.tokens, bench.model.tokens = [], []
        bench.discards, bench.lost = [0] * CONTEXTS, [0] * CONTEXTS
        bench.model.discards, bench.model.lost = [0] * CONTEXTS, [0] * CONTEXTS
        for slot, angle in enumerate([3, 4, 5]):
            bench.grant(b, angle, slot, first=int(slot == 0), last=int(slot == 2))
        await bench.drain()
        await bench.idle(3)
        for angle in [3, 4, 5]:
            bench.packet(b, angle, beats=1, last=False)
            bench.packet(b, 11, beats=1)
        for index in range(40):
            bench.packet(b, 12 + index % 2, beats=1)
            bench.packet(b, 14, beats=bench.model.beats_of(b) + 1 + index % 3)
        await full_check(bench)
        assert bench.discards[b] == 3 + 3 + 80 and bench.lost[b] == 3
        assert max(bench.peak_discard_backlog) == DISCARD_BACKLOG_MAX


@pyuvm.test()
class TuserChangeEndsPacket(IngressTest):
    """A packet without TLAST is ended by the next packet's TUSER."""

    expected_cycles = 60
    seed_offset = 3

    async def scenario(self, dut, bench):
        a, b = 4, 6
        bench.grant(a, 0, 1, first=1)
        bench.grant(b, 3, 0)
        await bench.drain()
        await bench.idle(3)
        bench.packet(a, 0, beats=2, last=False)
        bench.packet(b, 3)
        await full_check(bench)
        assert [t["full"] for t in bench.tokens] == [0, 1]


@pyuvm.test()
class TimeoutUnstarted(IngressTest):
    """A grant whose packet never starts is retired as lost after FIRE_TIMEOUT cycles."""

    expected_cycles = 220
    seed_offset = 4
    timeout = 200

    async def scenario(self, dut, bench):
        timeout = self.timeout
        bench.grant(3, 1, 2)
        await bench.drain()
        issued = bench.cycle
        await bench.idle(timeout + 10)
        bench.model.expire_all()
        await bench.settle_tokens()
        assert len(bench.releases) == 1
        waited = bench.releases[0][1] - issued
        dut._log.info(f"slot released {waited} cycles after the issue record")
        assert waited == timeout + 2, f"released after {waited} cycles"
        bench.check_counters()
        assert bench.busy == 0


@pyuvm.test()
class TimeoutStalledPacket(IngressTest):
    """A packet that stops part way loses its grant; its late beats are dropped; the context idles."""

    expected_cycles = 240
    seed_offset = 5
    timeout = 150

    async def scenario(self, dut, bench):
        timeout = self.timeout
        ctx = 2
        count = bench.model.beats_of(ctx)
        bench.grant(ctx, 0, 0, first=1)
        await bench.drain()
        await bench.idle(3)
        bench.packet(ctx, 0, beats=count // 2, last=False, model=False)
        await bench.drain()
        stopped = bench.cycle
        await bench.idle(timeout + 8)
        written = len(bench.writes)
        assert len(bench.releases) == 1
        waited = bench.releases[0][1] - stopped
        dut._log.info(f"slot released {waited} cycles after the last beat")
        assert waited == timeout + 3, f"released {waited} cycles after the last beat"
        await bench.idle(4)
        assert bench.busy >> ctx & 1 == 0
        # the rest of the packet arrives late and is dropped
        for _ in range(count - count // 2):
            bench.beats.append((ctx, 0, 0, bench.rng.getrandbits(512)))
        bench.beats[-1] = bench.beats[-1][:2] + (1,) + bench.beats[-1][3:]
        await bench.drain()
        await bench.idle(4)
        assert len(bench.writes) == written
        for _ in range(50):
            if bench.tokens:
                break
            await bench.tick()
        assert len(bench.tokens) == 1 and bench.tokens[0]["broken"] == 1
        assert bench.lost[ctx] == 1 and bench.discards[ctx] == 0
        # the context works again
        bench.model = IngressModel(bench.shapes)
        bench.tokens, bench.releases = [], []
        bench.lost, bench.discards = [0] * CONTEXTS, [0] * CONTEXTS
        bench.grant(ctx, 0, 0, first=1)
        await bench.drain()
        await bench.idle(3)
        bench.packet(ctx, 0)
        await full_check(bench)
        assert bench.tokens[0]["full"] == 1


async def boundary_case(bench, ctx, angle, slot, first_delay, stall=None):
    """One grant and its packet, with the first beat first_delay cycles after the fire handshake and, with
    stall, a gap of that many cycles in the middle of the packet."""
    timeout = bench.timeout
    count = bench.model.beats_of(ctx)
    user = (ctx << 4) | angle

    # the scheduler registers the issue record in the cycle after the handshake
    issued = bench.cycle + 1
    handshake = issued - 1
    start = handshake + first_delay
    assert start >= issued, "the first beat would come before the issue record"
    paused = None
    if stall is None:
        cycles = [start + index for index in range(count)]
    else:
        head = count // 2
        cycles = [start + index for index in range(head)]
        paused = cycles[-1]
        cycles += [paused + stall + index for index in range(count - head)]

    bench.grant(ctx, angle, slot)
    schedule = [None] * (start - issued)
    for index, cycle in enumerate(cycles):
        if index:
            schedule += [None] * (cycle - cycles[index - 1] - 1)
        schedule.append((ctx, angle, int(index == count - 1), bench.rng.getrandbits(512)))
    bench.beats = schedule
    tokens, releases, writes = len(bench.tokens), len(bench.releases), len(bench.writes)
    lost, discards = list(bench.lost), list(bench.discards)

    await bench.tick()
    assert not bench.issues, "issue record not taken"
    await bench.drain()
    assert bench.cycle == cycles[-1], f"last beat in cycle {bench.cycle}, planned for {cycles[-1]}"
    await bench.idle(timeout + 8)
    for _ in range(200):
        if len(bench.tokens) > tokens:
            break
        await bench.tick()

    grant = reference.GrantRecord(ctx, angle, handshake)
    model = reference.Ingress({ctx: count}, timeout)
    result = model.run([grant], [(cycle, user, int(index == count - 1)) for index, cycle in
                                 enumerate(cycles)], bench.cycle)
    assert grant.outcome in ("full", "lost"), f"model outcome {grant.outcome}"
    taken = grant.packet >= 0

    label = f"timeout {timeout}, first beat at h + {first_delay}, gap {stall}"
    got = bench.tokens[tokens:]
    assert len(got) == 1, f"{label}: {len(got)} tokens"
    assert got[0]["full"] == int(grant.outcome == "full"), f"{label}: token {got[0]}, model {grant.outcome}"
    assert bench.lost[ctx] - lost[ctx] == result.lost.get(ctx, 0), \
        f"{label}: {bench.lost[ctx] - lost[ctx]} lost, model {result.lost.get(ctx, 0)}"
    assert bench.discards[ctx] - discards[ctx] == result.discarded.get(ctx, 0), \
        f"{label}: {bench.discards[ctx] - discards[ctx]} discarded, model {result.discarded.get(ctx, 0)}"

    # credits of timed-out grants
    expected = []
    if grant.outcome == "lost":
        if taken:
            expected = [(slot, paused + timeout + 3)]
        else:
            expected = [(slot, issued + timeout + 2)]
    assert bench.releases[releases:] == expected, f"{label}: releases {bench.releases[releases:]}, " \
        f"expected {expected}"

    written = len(bench.writes) - writes
    if grant.outcome == "full":
        assert written == count, f"{label}: {written} beats written of {count}"
    elif taken:
        assert written == count // 2, f"{label}: {written} beats written, {count // 2} before the stall"
    else:
        assert written == 0, f"{label}: {written} beats written without a grant"
    await bench.idle(timeout + 8)
    return grant.outcome, result


@pyuvm.test()
class TimeoutBoundary(IngressTest):
    """First beats at h + FIRE_TIMEOUT and one cycle later, and a packet resumed at l + FIRE_TIMEOUT and one
    cycle later."""

    expected_cycles = 490
    seed_offset = 11

    async def scenario(self, dut, bench):
        ctx, angle = 5, 2
        for timeout in (12, 1):
            bench.timeout = timeout
            bench.drive_static()
            await bench.idle(4)
            bench.tokens = []

            outcome, result = await boundary_case(bench, ctx, angle, 0, timeout)
            assert outcome == "full" and not result.lost and not result.discarded
            outcome, result = await boundary_case(bench, ctx, angle, 1, timeout + 1)
            assert outcome == "lost" and result.lost[ctx] == 1 and result.discarded[ctx] == 1

            outcome, result = await boundary_case(bench, ctx, angle, 2, 1, stall=timeout)
            assert outcome == "full" and not result.lost and not result.discarded
            outcome, result = await boundary_case(bench, ctx, angle, 0, 1, stall=timeout + 1)
            assert outcome == "lost" and result.lost[ctx] == 1 and not result.discarded


async def play(bench, grants, plan):
    """Issue records and beats at set cycles after the first cycle of the case; returns the reference model's
    result and the events counted at the ports."""
    base = bench.cycle + 1
    records = []
    for offset, ctx, angle, slot in sorted(grants):
        assert offset >= len(bench.issues), "issue records must be in separate cycles"
        bench.issues += [None] * (offset - len(bench.issues))
        bench.grant(ctx, angle, slot)
        records.append(reference.GrantRecord(ctx, angle, base + offset - 1))
    plan = sorted(plan)
    schedule = []
    previous = base - 1
    for offset, ctx, angle, last in plan:
        schedule += [None] * (base + offset - previous - 1)
        schedule.append((ctx, angle, last, bench.rng.getrandbits(512)))
        previous = base + offset
    bench.beats = schedule
    tokens = len(bench.tokens)
    lost, discards = list(bench.lost), list(bench.discards)

    await bench.drain()
    await bench.idle(3 * bench.timeout + 10)
    for _ in range(200):
        if len(bench.tokens) >= tokens + len(grants):
            break
        await bench.tick()

    counts = {ctx: bench.model.beats_of(ctx) for ctx in range(CONTEXTS)}
    beats = [(base + offset, (ctx << 4) | angle, last) for offset, ctx, angle, last in plan]
    result = reference.Ingress(counts, bench.timeout).run(records, beats, bench.cycle)
    seen = dict(lost=[now - before for now, before in zip(bench.lost, lost)],
                discarded=[now - before for now, before in zip(bench.discards, discards)],
                full=[token["full"] for token in bench.tokens[tokens:]])
    want = dict(lost=[result.lost.get(ctx, 0) for ctx in range(CONTEXTS)],
                discarded=[result.discarded.get(ctx, 0) for ctx in range(CONTEXTS)],
                full=[int(record.outcome == "full") for record in records])
    return seen, want


async def compare_cases(bench, cases):
    mismatches = []
    for label, grants, plan in cases:
        seen, want = await play(bench, grants, plan)
        if seen != want:
            mismatches.append(f"{label}: ports {seen}, model {want}")
    assert not mismatches, "\n".join(mismatches)


@pyuvm.test()
class TimeoutStalledTail(IngressTest):
    """The tail of a packet that lost its grant ends after one more FIRE_TIMEOUT without a beat."""

    expected_cycles = 480
    seed_offset = 12

    async def scenario(self, dut, bench):
        timeout = bench.timeout = 10
        bench.drive_static()
        await bench.idle(4)
        ctx, angle = 3, 1
        count = bench.model.beats_of(ctx)
        cases = []

        # one long gap after two beats
        for gap in range(2 * timeout, 2 * timeout + 4):
            tail = [(2 + gap + index, ctx, angle, int(index == count - 3)) for index in range(count - 2)]
            cases.append((f"tail after a gap of {gap}", [(0, ctx, angle, 0)],
                          [(1, ctx, angle, 0), (2, ctx, angle, 0)] + tail))

        # a late beat that is dropped, then a second gap
        for gap in (timeout, timeout + 1):
            late = 3 + timeout
            tail = [(late + gap + index, ctx, angle, int(index == count - 4)) for index in range(count - 3)]
            cases.append((f"second gap of {gap}", [(0, ctx, angle, 1)],
                          [(1, ctx, angle, 0), (2, ctx, angle, 0), (late, ctx, angle, 0)] + tail))
        await compare_cases(bench, cases)


@pyuvm.test()
class UnmatchedPacketPause(IngressTest):
    """A packet without a grant that pauses for FIRE_TIMEOUT cycles ends, and its resumed beats start a new
    packet, which can take a grant."""

    expected_cycles = 600
    seed_offset = 13

    async def scenario(self, dut, bench):
        timeout = bench.timeout = 10
        bench.drive_static()
        await bench.idle(4)
        ctx, angle = 6, 9
        count = bench.model.beats_of(ctx)
        cases = []

        # unmatched
        for gap in (timeout, timeout + 1, timeout + 2, 3 * timeout):
            beats = [(1, ctx, angle, 0), (2, ctx, angle, 0), (2 + gap, ctx, angle, 0), (3 + gap, ctx, angle, 1)]
            cases.append((f"gap of {gap}", [], beats))

        # unmatched, then a grant that the resumed beats can take
        for gap in (timeout, timeout + 1):
            tail = [(2 + gap + index, ctx, angle, int(index == count - 1)) for index in range(count)]
            cases.append((f"grant after a gap of {gap}", [(timeout, ctx, angle, 2)],
                          [(1, ctx, angle, 0), (2, ctx, angle, 0)] + tail))

        # tail of an overlong packet
        for gap in (timeout, timeout + 1):
            head = [(1 + index, ctx, angle, 0) for index in range(count + 1)]
            tail = [(1 + count + gap + index, ctx, angle, int(index == count - 1)) for index in range(count)]
            cases.append((f"overlong tail and a gap of {gap}", [(0, ctx, angle, 0), (count + 4, ctx, angle, 1)],
                          head + tail))
        await compare_cases(bench, cases)


@pyuvm.test()
class ResetMidPacket(IngressTest):
    """Reset in the middle of a packet; a grant and a packet in the first cycle after reset."""

    expected_cycles = 70
    seed_offset = 6

    async def scenario(self, dut, bench):
        bench.grant(1, 0, 0, first=1)
        bench.grant(2, 0, 1, first=1)
        await bench.drain()
        await bench.idle(3)
        bench.packet(1, 0)
        bench.packet(2, 0, model=False)
        for _ in range(len(bench.beats) - 3):
            await bench.tick()
        dut.rst_n.value = 0
        bench.beats, bench.issues = [], []
        bench.idle_inputs()
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        assert int(dut.s_axis_tready.value) == 0
        assert int(dut.token_valid.value) == 0 and int(dut.issue_ready.value) == 0
        assert int(dut.wr_valid.value) == 0 and int(dut.slot_release.value) == 0
        await ClockCycles(dut.clk, 2)

        fresh = bench
        fresh.setup(dut, bench.rng, bench.shapes, bench.timeout)
        fresh.tokens = []
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        # the first cycle after reset: the issue record is taken at once, the first beat waits for TREADY
        ctx, angle, slot = 5, 2, 2
        dut.issue_valid.value = 1
        dut.issue.value = issue_word(ctx, angle, 0, 0, 0, slot)
        fresh.model.issue(ctx, angle, 0, 0, 0, slot)
        fresh.packet(ctx, angle)
        fresh.tready_before = int(dut.s_axis_tready.value)
        beat = fresh.beats.pop(0)
        fresh.beat_driven = True
        dut.s_axis_tvalid.value = 1
        dut.s_axis_tuser.value = (ctx << 4) | angle
        dut.s_axis_tlast.value = beat[2]
        dut.s_axis_tdata.value = beat[3]
        await full_check(fresh)
        assert [t["full"] for t in fresh.tokens] == [1]


@pyuvm.test()
class RandomRounds(IngressTest):
    """Random grants, floods, faults, dead contexts and stalls against the model."""

    expected_cycles = 18_400
    seed_offset = 7
    timeout = 600

    async def scenario(self, dut, bench):
        timeout = self.timeout
        rng = bench.rng
        contexts = rng.sample(range(CONTEXTS), 4)
        for round_index in range(40):
            if rng.random() < 0.15:
                victim = rng.choice(contexts)
                bench.model.dead[victim] ^= 1
                bench.drive_static()
            grants = []
            pairs = [(rng.choice(contexts), rng.randint(0, 2)) for _ in range(rng.randint(1, SLOTS))]
            slots = rng.sample(range(SLOTS), len(pairs))
            for (ctx, angle), slot in zip(pairs, slots):
                if rng.random() < 0.2:
                    bench.issues.append((rng.choice(contexts), rng.randint(0, 3), 0, 1, 1, 0))
                bench.grant(ctx, angle, slot, first=int(angle == 0), last=int(angle == 2))
                grants.append((ctx, angle))
            await bench.drain()
            await bench.idle(3)
            order = list(grants)
            if rng.random() < 0.3:
                rng.shuffle(order)
            stalled = False
            for ctx, angle in order:
                if rng.random() < 0.15:
                    flood = (rng.choice(contexts), rng.randint(0, 4))
                    bench.packet(*flood, beats=rng.randint(1, 6))
                fault = rng.random()
                count = bench.model.beats_of(ctx)
                if fault < 0.1:
                    continue
                if fault < 0.2:
                    bench.packet(ctx, angle, beats=rng.randint(1, count - 1), gaps=1)
                elif fault < 0.3:
                    bench.packet(ctx, angle, beats=count + rng.randint(1, 3))
                elif fault < 0.35:
                    bench.packet(ctx, angle, beats=rng.randint(1, count - 1), last=False)
                elif fault < 0.4 and not stalled:
                    bench.packet(ctx, angle, beats=rng.randint(1, count - 1), last=False)
                    await bench.drain()
                    await bench.idle(2 * timeout + 20)
                    bench.model.expire_all()
                    stalled = True
                else:
                    bench.packet(ctx, angle, gaps=rng.choice([0, 0, 1, 3]))
            await bench.drain()
            if bench.model.open is not None or bench.model.table:
                await bench.idle(2 * timeout + 20)
                bench.model.expire_all()
            try:
                await full_check(bench)
            except AssertionError:
                dut._log.error(f"round {round_index}: grants {grants} dead {bench.model.dead}")
                dut._log.error(f"beats {bench.log}")
                raise
            bench.log = []
            bench.tokens, bench.model.tokens = [], []
            await bench.idle(rng.randint(0, 5))
        assert sum(bench.model.discards) > 0 and sum(bench.model.lost) > 0


@pyuvm.test()
class ShapeOutOfRange(IngressTest):
    """A context whose channel or sample count is out of range has none of its packets written."""

    expected_cycles = 170
    seed_offset = 10

    async def scenario(self, dut, bench):
        bad = {0: (144, 4), 1: (0, 4), 2: (24, 4), 3: (32, 0), 4: (16, 386), 5: (160, 2)}
        for ctx, shape in bad.items():
            bench.shapes[ctx] = shape
        good = 6
        bench.shapes[good] = (32, 4)
        bench.drive_static()
        await bench.idle(4)
        assert not any(bench.model.shape_ok(ctx) for ctx in bad)
        # a packet of a bad shape ends at its TLAST, or at the count that its shape gives
        beats = {0: None, 1: 4, 2: None, 3: 3, 4: 5, 5: None}
        for group in ((0, 1, good), (2, 3, 4), (5, good)):
            written = len(bench.writes)
            for slot, ctx in enumerate(group):
                bench.grant(ctx, slot, slot)
            await bench.drain()
            await bench.idle(3)
            for slot, ctx in enumerate(group):
                bench.packet(ctx, slot, beats=beats.get(ctx))
            await full_check(bench)
            expected = [int(ctx == good) for ctx in group]
            assert [t["full"] for t in bench.tokens] == expected, f"{group}: {bench.tokens}"
            writes = bench.writes[written:]
            allowed = group.index(good) if good in group else None
            assert all(slot == allowed for slot, _, _ in writes), f"{group}: writes {writes}"
            assert len(writes) == (bench.model.beats_of(good) if good in group else 0)
            bench.tokens, bench.model.tokens = [], []
        assert all(bench.lost[ctx] == 1 for ctx in bad), f"lost {bench.lost}"
        assert bench.discards == [0] * CONTEXTS, f"discards {bench.discards}"

        # a valid shape takes effect again
        bench.shapes[0] = (32, 4)
        bench.drive_static()
        await bench.idle(4)
        bench.grant(0, 0, 0, first=1)
        await bench.drain()
        await bench.idle(3)
        bench.packet(0, 0)
        await full_check(bench)
        assert [t["full"] for t in bench.tokens] == [1]

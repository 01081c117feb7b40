import random
import struct

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from cycle_watchdog import watched
from svd_models import COEF_BITS, signed

# two request stages, the bank read and the output register of the store
STORE_LATENCY = 4
COEF_LATENCY = 7
FRACTION_BITS = 22


def float_of(bits):
    # a subnormal reads as zero of the same sign
    if (bits >> 23) & 0xFF == 0:
        return -0.0 if bits >> 31 else 0.0
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def bits_of(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def fixed_of(bits):
    # FP32 to 24-bit fixed point with 22 fraction bits, nearest even, saturating
    value = float_of(bits)
    limit = (1 << (COEF_BITS - 1)) - 1
    if value in (float("inf"), float("-inf")):
        return limit if value > 0 else -limit - 1
    scaled = round(value * (1 << FRACTION_BITS))
    return max(-limit - 1, min(limit, scaled))


def expected_selection(values, lo, hi):
    # ranks from 0 in descending order, ties to the lower column index
    ranks = {}
    for k, value in enumerate(values):
        ranks[k] = sum(1 for m, other in enumerate(values) if other > value or (other == value and m < k))
    return {k for k, rank in ranks.items() if lo <= rank < hi}


def random_fp32(rng):
    kind = rng.random()
    if kind < 0.5:
        value = rng.uniform(-1.0, 1.0) * 2.0 ** rng.randint(-30, 1)
        return bits_of(value)
    if kind < 0.7:
        # exact ties between two fixed-point steps
        steps = rng.randint(-(1 << 23), (1 << 23) - 2)
        return bits_of((steps + 0.5) / (1 << FRACTION_BITS))
    if kind < 0.8:
        # at and beyond the saturation point
        return bits_of(rng.choice([-1.0, 1.0]) * rng.choice([2.0, 1.9999999, 1.99999988, 3.5, 1.0e6]))
    if kind < 0.9:
        # zeros, subnormals, infinities
        return rng.choice([0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x7F800000, 0xFF800000])
    return rng.getrandbits(23) | (rng.randint(90, 130) << 23) | (rng.getrandbits(1) << 31)


class Bench:
    """Store ports behind ysr_pd: diagonal reads and V reads answered STORE_LATENCY cycles after the request."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.diag = []
        self.vector = {}
        self.due = []
        self.reads = set()
        self.requests = []
        self.coefs = []
        self.done = []
        self.actions = []

    def drive(self):
        dut = self.dut
        dut.rank_start.value = 0
        dut.coef_req_valid.value = 0
        if self.actions:
            kind, *fields = self.actions.pop(0)
            if kind == "rank":
                dut.rank_start.value = 1
            elif kind == "coef":
                dut.coef_req_valid.value = 1
                dut.coef_req_pair.value = fields[0]
                dut.coef_req_row.value = fields[1]
        for item in [item for item in self.due if item[0] == self.cycle]:
            _, port, value = item
            if port == "diag":
                dut.p_diag.value = value
            else:
                dut.p_rd_a.value = value[0]
                dut.p_rd_b.value = value[1]
        self.due = [item for item in self.due if item[0] > self.cycle]

    def vector_value(self, row, col):
        if (row, col) not in self.vector:
            self.vector[(row, col)] = (random_fp32(self.rng) << 32) | random_fp32(self.rng)
        return self.vector[(row, col)]

    def sample(self):
        dut = self.dut
        if int(dut.p_diag_valid.value):
            index = int(dut.p_diag_index.value)
            self.reads.add(index)
            value = self.diag[index] if index < len(self.diag) else self.rng.getrandbits(32)
            self.due.append((self.cycle + STORE_LATENCY, "diag", value))
        if int(dut.p_rd_valid.value):
            row = int(dut.p_rd_row.value)
            cols = (int(dut.p_rd_col_a.value), int(dut.p_rd_col_b.value))
            values = tuple(self.vector_value(row, col) for col in cols)
            self.due.append((self.cycle + STORE_LATENCY, "vector", values))
            self.requests.append((self.cycle, row, cols, values))
        if int(dut.coef_req_valid.value):
            self.coefs.append(dict(due=self.cycle + COEF_LATENCY, pair=int(dut.coef_req_pair.value),
                                   row=int(dut.coef_req_row.value)))
        for item in self.coefs:
            if item["due"] == self.cycle:
                item["value"] = [int(dut.coef[s].value) for s in range(2)]
        if int(dut.rank_done.value):
            self.done.append(self.cycle)

    async def step(self, count=1):
        for _ in range(count):
            await FallingEdge(self.dut.clk)
            self.drive()
            await Timer(1, unit="ns")
            self.sample()
            self.cycle += 1

    async def run_until(self, until, limit, name):
        for _ in range(limit):
            await self.step()
            if until():
                return
        raise AssertionError(f"cycle watchdog: {name} within {limit} cycles")

    async def rank(self, values, lo, hi):
        dut = self.dut
        dut.frames.value = len(values)
        dut.lo.value = lo
        dut.hi.value = hi
        self.diag = values
        self.reads = set()
        self.done = []
        self.actions.append(("rank",))
        await self.run_until(lambda: bool(self.done), 20_000, "rank done")
        missing = set(range(len(values))) - self.reads
        assert not missing, f"rank done before eigenvalues {sorted(missing)} were read"
        await self.step(40)
        assert len(self.done) == 1, f"rank done pulsed {len(self.done)} times for one start"

    async def lookup(self, pairs, rows):
        self.coefs = []
        for pair in range(pairs):
            for row in rows:
                self.actions.append(("coef", pair, row))
        await self.run_until(lambda: not self.actions, 10_000, "coefficient requests")
        await self.step(COEF_LATENCY + 2)
        return self.coefs


async def reset(dut):
    for name in ("cancel", "rank_start", "power_start", "coef_req_valid", "proj_valid", "proj_first_pass",
                 "proj_last_pass", "proj_last_tile", "image_ready", "recon_req_valid", "recon_req_first", "recon_valid",
                 "recon_last_tile", "recon_hold", "filt_ready", "adaptive", "cutoff_start", "record_start"):
        getattr(dut, name).value = 0
    for name in ("job_ctx", "frames", "lo", "hi", "coef_req_pair", "coef_req_row", "p_rd_a", "p_rd_b", "p_diag",
                 "filter", "tail_pixels", "recon_req_row", "recon_req_column", "recon_row", "proj_pair", "adapt"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    outputs = ("rank_done", "p_rd_valid", "p_diag_valid", "proj_bank_free", "image_valid", "image_done")
    # from a random start state rst_n may begin low with no falling edge, so the reset acts at the first clock
    await RisingEdge(dut.clk)
    for _ in range(4):
        await FallingEdge(dut.clk)
        for name in outputs:
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    for name in outputs:
        assert int(getattr(dut, name).value) == 0, f"{name} high in the first cycle after reset"


def eigenvalues(rng, count):
    values = []
    for _ in range(count):
        kind = rng.random()
        if kind < 0.6:
            values.append(bits_of(rng.uniform(-1.0, 1.0) * 10.0 ** rng.randint(-3, 9)))
        elif kind < 0.75 and values:
            values.append(rng.choice(values))
        else:
            values.append(rng.choice([0x00000000, 0x80000000, 0x00000005, 0x80000003, bits_of(1.0), bits_of(-1.0)]))
    return values


@cocotb.test()
@watched(1_510)
async def rank_selection(dut):
    """Reset state, then the selected columns of many rankings against an independent ranking."""
    rng = random.Random(11)
    await reset(dut)
    bench = Bench(dut, rng)
    cases = [(8, 2, 8), (13, 1, 13), (16, 0, 16), (32, 3, 20), (40, 5, 39), (33, 32, 33), (20, 7, 7), (9, 4, 30),
             (24, 0, 1)]
    for count, lo, hi in cases:
        values = eigenvalues(rng, count)
        await bench.rank(values, lo, hi)
        expected = expected_selection([float_of(v) for v in values], lo, hi)
        pairs = int(dut.pairs.value)
        assert pairs == max(1, (len(expected) + 1) // 2), f"N {count}: {pairs} pairs for {len(expected)} columns"
        # V[t][k] = (k + 1) / 512 tells the column back through the coefficient
        column_bits = {col: bits_of((col + 1) / 512.0) for col in range(256)}
        bench.vector = {(0, col): (bits << 32) | bits for col, bits in column_bits.items()}
        coefs = await bench.lookup(pairs, [0])
        found = []
        for item in coefs:
            for s in range(2):
                re = signed(item["value"][s], COEF_BITS)
                if re:
                    assert re % 8192 == 0
                    found.append(re // 8192 - 1)
        assert sorted(found) == sorted(expected), f"N {count} lo {lo} hi {hi}: {sorted(found)}, model {sorted(expected)}"
        dut._log.info(f"N {count} lo {lo} hi {hi}: {len(expected)} columns selected as the model ranks them")


@cocotb.test()
@watched(710)
async def coefficient_rounding(dut):
    """V entries converted to 24-bit fixed point: ties, saturation, zeros and subnormals against an integer model."""
    rng = random.Random(12)
    await reset(dut)
    bench = Bench(dut, rng)
    count = 32
    await bench.rank(eigenvalues(rng, count), 0, count)
    coefs = await bench.lookup(count // 2, list(range(count)))
    requests = {row_cycle[0]: row_cycle for row_cycle in bench.requests}
    checked = rounding_cases = 0
    for item in coefs:
        # the store read belonging to this request is issued one cycle after it
        _, row, cols, values = requests[item["due"] - COEF_LATENCY + 1]
        assert row == item["row"]
        assert cols == (2 * item["pair"], 2 * item["pair"] + 1)
        for s in range(2):
            for part, shift in (("re", 0), ("im", 32)):
                bits = (values[s] >> shift) & 0xFFFFFFFF
                got = signed(item["value"][s] >> (0 if part == "re" else COEF_BITS), COEF_BITS)
                want = fixed_of(bits)
                assert got == want, f"pair {item['pair']} row {row} set {s} {part}: {bits:08x} gave {got}, model {want}"
                scaled = float_of(bits) * (1 << FRACTION_BITS)
                rounding_cases += int(abs(scaled) < (1 << 23) and scaled != int(scaled))
                checked += 1
    dut._log.info(f"{checked} coefficients converted as the model, {rounding_cases} of them rounded")
    assert checked == count * count * 2 and rounding_cases > 100


def kept_coefficient(total, shift):
    # c = sat24(floor((Y + 2^(18 - s)) / 2^(19 - s))) of the specification, on Python integers
    value = (total + (1 << (18 - shift))) >> (19 - shift)
    return max(-(1 << (COEF_BITS - 1)), min((1 << (COEF_BITS - 1)) - 1, value))


def projection_sums(rng, shift, count):
    # 48-bit sums around every edge that the shift moves: saturation, ties, the sign and the 48-bit limits
    drop = 19 - shift
    limit = 1 << (COEF_BITS - 1)
    values = []
    for _ in range(count):
        kind = rng.random()
        if kind < 0.3:
            steps = rng.choice([limit - 1, limit, -limit, -limit - 1, limit - 2, rng.randint(-limit, limit - 1)])
            values.append((steps << drop) + rng.choice([-1, 0, 1, 1 << (drop - 1), (1 << (drop - 1)) - 1]))
        elif kind < 0.45:
            values.append(rng.choice([0, -1, 1, (1 << 47) - 1, -(1 << 47), (1 << drop) - 1, -(1 << drop)]))
        elif kind < 0.75:
            values.append(rng.randint(-(limit << drop), (limit << drop) - 1) >> rng.randint(0, 12))
        else:
            values.append(rng.randint(-(1 << 47), (1 << 47) - 1) >> rng.randint(0, 40))
    return [max(-(1 << 47), min((1 << 47) - 1, value)) for value in values]


@cocotb.test()
@watched(3_530)
async def coefficient_shift(dut):
    """Projection sums kept as coefficients at every filter shift, read back through the reconstruction port."""
    rng = random.Random(13)
    await reset(dut)
    bench = Bench(dut, rng)
    mask = (1 << 48) - 1
    pixels = len(dut.coef_row)
    pairs = 3
    checked = saturated = 0
    for shift in range(-16, 16):
        # ensemble on, velocity off, shift in the low five bits
        dut.filter.value = (1 << 6) | (shift & 0x1F)
        dut.power_start.value = 1
        await bench.step()
        dut.power_start.value = 0
        await bench.step(4)

        written = {}
        for pair in range(pairs):
            sums = projection_sums(rng, shift, 4 * pixels)
            for s in range(2):
                for p in range(pixels):
                    re = sums[(2 * s) * pixels + p]
                    im = sums[(2 * s + 1) * pixels + p]
                    written[(2 * pair + s, p)] = (re, im)
                    dut.proj_acc[s][p].value = ((im & mask) << 48) | (re & mask)
            dut.proj_pair.value = pair
            dut.proj_first_pass.value = int(pair == 0)
            dut.proj_valid.value = 1
            await bench.step()
            dut.proj_valid.value = 0
            await bench.step(24)

        for column in range(2 * pairs):
            dut.recon_req_valid.value = 1
            dut.recon_req_first.value = 0
            dut.recon_req_row.value = 0
            dut.recon_req_column.value = column
            await bench.step()
            dut.recon_req_valid.value = 0
            await bench.step(COEF_LATENCY - 1)
            for p in range(pixels):
                word = int(dut.coef_row[p].value)
                got = (signed(word & ((1 << COEF_BITS) - 1), COEF_BITS), signed(word >> COEF_BITS, COEF_BITS))
                want = tuple(kept_coefficient(total, shift) for total in written[(column, p)])
                assert got == want, (f"shift {shift} column {column} pixel {p}: sums {written[(column, p)]} "
                                     f"kept as {got}, model {want}")
                saturated += sum(abs(v) == (1 << (COEF_BITS - 1)) or v == (1 << (COEF_BITS - 1)) - 1 for v in want)
                checked += 2
    dut._log.info(f"{checked} coefficient parts kept as the model over the 32 shifts, {saturated} at a limit")
    assert checked == 32 * 2 * pairs * pixels * 2 and saturated > 1000

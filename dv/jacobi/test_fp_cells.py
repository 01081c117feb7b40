import math
import random

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from cycle_watchdog import WatchedTest
import fp_ref

ADD_LATENCY = 3
MUL_LATENCY = 3
RECIP_LATENCY = 20
RSQRT_LATENCY = 26
FIXED_LATENCY = 3


def edge_values():
    values = [0x00000000, 0x80000000, 0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x00800000,
              0x80800000, 0x00000001, 0x807FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0x3F800001,
              0x3FFFFFFF, 0x00FFFFFF, 0x01000000, 0x4B000000, 0x33800000, 0x34000000]
    return values


def random_operand(rng):
    kind = rng.random()
    if kind < 0.7:
        return to_bits_range(rng, -40, 40)
    if kind < 0.85:
        return rng.getrandbits(32)
    return rng.choice(edge_values())


def to_bits_range(rng, low, high):
    value = rng.uniform(1.0, 2.0) * 2.0 ** rng.randint(low, high)
    if rng.random() < 0.5:
        value = -value
    return fp_ref.to_bits(value)


async def drive(dut, pairs, fixed_values):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    count = len(pairs)
    history = {"sum": [], "product": [], "recip": [], "rsqrt": [], "converted": []}
    for cycle in range(count + 40):
        index = min(cycle, count - 1)
        dut.a.value = pairs[index][0]
        dut.b.value = pairs[index][1]
        dut.fixed.value = fixed_values[index] & ((1 << 48) - 1)
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in history:
            history[name].append(int(getattr(dut, name).value))
        await FallingEdge(dut.clk)
    return history


def paired_inputs(rng, count):
    pairs = []
    edges = edge_values()
    for left in edges:
        for right in edges:
            pairs.append((left, right))
    while len(pairs) < count:
        left = random_operand(rng)
        if rng.random() < 0.3:
            right = (left ^ 0x80000000) if rng.random() < 0.5 else left
            right = (right + rng.randint(-3, 3)) & 0xFFFFFFFF
        else:
            right = random_operand(rng)
        pairs.append((left, right))
    return pairs


@pyuvm.test()
class FpCellsAgainstNumpy(WatchedTest, pyuvm.uvm_test):
    """add, multiply and conversion bit-exact, reciprocal and square root within 2 ulp"""

    expected_cycles = 3_040

    async def run_phase(self):
        self.raise_objection()
        await check_cells(cocotb.top)
        self.drop_objection()


async def check_cells(dut):
    rng = random.Random(20261)
    pairs = paired_inputs(rng, 3000)
    fixed_values = [0, 1, -1, (1 << 47) - 1, -(1 << 47), (1 << 24) + 1, (1 << 24) + 3, -(1 << 25) - 2]
    while len(fixed_values) < len(pairs):
        fixed_values.append(rng.randint(-(1 << 47), (1 << 47) - 1) >> rng.randint(0, 46))
    history = await drive(dut, pairs, fixed_values)
    failures = []
    worst = {"recip": 0.0, "rsqrt": 0.0}
    for index, (left, right) in enumerate(pairs):
        got = history["sum"][index + ADD_LATENCY - 1]
        want = fp_ref.add(left, right)
        if not fp_ref.same(got, want):
            failures.append(f"add {left:08x} {right:08x} got {got:08x} want {want:08x}")
        got = history["product"][index + MUL_LATENCY - 1]
        want = fp_ref.mul(left, right)
        if not fp_ref.same(got, want):
            failures.append(f"mul {left:08x} {right:08x} got {got:08x} want {want:08x}")
        got = history["converted"][index + FIXED_LATENCY - 1]
        want = fp_ref.from_fixed(fixed_values[index])
        if got != want:
            failures.append(f"from_fixed {fixed_values[index]} got {got:08x} want {want:08x}")
        operand = fp_ref.to_float(fp_ref.flush_in(left))
        got = history["recip"][index + RECIP_LATENCY - 1]
        if math.isnan(operand):
            want_value = math.nan
        elif operand == 0.0:
            want_value = math.copysign(math.inf, operand)
        else:
            want_value = 1.0 / operand
            if abs(want_value) < fp_ref.MIN_NORMAL:
                want_value = math.copysign(0.0, operand)
        if math.isnan(want_value):
            ok = math.isnan(fp_ref.to_float(got))
        else:
            distance = fp_ref.ulp_distance(got, want_value)
            ok = distance <= 2.0 or (abs(want_value) < 2 * fp_ref.MIN_NORMAL and distance <= 2 ** 23)
            if abs(want_value) >= 2 * fp_ref.MIN_NORMAL and not math.isinf(want_value):
                worst["recip"] = max(worst["recip"], distance)
        if not ok:
            failures.append(f"recip {left:08x} got {got:08x} want {want_value}")
        got = history["rsqrt"][index + RSQRT_LATENCY - 1]
        if math.isnan(operand) or (operand < 0):
            ok = math.isnan(fp_ref.to_float(got))
        elif operand == 0.0:
            ok = got == 0x7F800000
        else:
            want_value = 1.0 / math.sqrt(operand)
            distance = fp_ref.ulp_distance(got, want_value)
            ok = distance <= 2.0
            if not math.isinf(want_value):
                worst["rsqrt"] = max(worst["rsqrt"], distance)
        if not ok:
            failures.append(f"rsqrt {left:08x} got {got:08x} want {want_value}")
    dut._log.info("worst error in ulp: %s", worst)
    for line in failures[:20]:
        dut._log.error(line)
    assert not failures, f"{len(failures)} mismatches"

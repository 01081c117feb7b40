import pyuvm
from cocotb.triggers import ReadOnly, Timer

from test_fire_sched import CONTEXTS, SchedTest, pack_array, unpack_array

WAIT_LIMIT = (1 << 32) - 1
DRR_CREDIT = 1


def wait_max(dut):
    return unpack_array(int(dut.wait_max.value), 32, CONTEXTS)


@pyuvm.test()
class WaitMaxClear(SchedTest):
    """COUNTER_CLEAR empties GROUP_WAIT_MAX of every context, which then measures again."""

    expected_cycles = 3_360
    seed_offset = 11

    async def scenario(self, dut, bench):
        contexts = [0, 5]
        for context in contexts:
            bench.cfg[context].update(angles=3, cols=8, rows=8)
            bench.ring_frames[context] = 200
        bench.quantum = 64
        bench.fire_rate = 0.5
        bench.drive_static()
        bench.start_contexts(contexts)
        await bench.run_cycles(1500)
        before = wait_max(dut)
        assert all(before[c] > 0 for c in contexts), before

        # stopped, so no admission moves the maximum
        bench.run = [0] * CONTEXTS
        await bench.run_cycles(300)
        assert wait_max(dut) == before

        dut.counter_clear.value = 1
        await bench.run_cycles(1)
        dut.counter_clear.value = 0
        await bench.run_cycles(1)
        assert wait_max(dut) == [0] * CONTEXTS, wait_max(dut)
        await bench.run_cycles(50)
        assert wait_max(dut) == [0] * CONTEXTS

        bench.start_contexts(contexts)
        await bench.run_cycles(1500)
        after = wait_max(dut)
        assert all(after[c] > 0 for c in contexts), after
        assert all(after[c] == 0 for c in range(CONTEXTS) if c not in contexts), after


@pyuvm.test()
class WaitMaxSaturates(SchedTest):
    """A wait that reaches 2^32 - 1 cycles stays there and is reported as 2^32 - 1.

    The wait counter is preset close to its limit, because four billion cycles cannot be simulated.
    """

    expected_cycles = 530
    seed_offset = 12

    async def scenario(self, dut, bench):
        context = 3
        bench.cfg[context].update(angles=2, cols=8, rows=8)
        bench.ring_frames[context] = 100
        bench.fire_rate = 0.0
        bench.drive_static()
        bench.start_contexts([context])

        # the board takes nothing, so the next-group register stays full and the context waits eligible
        await bench.run_cycles(60)
        assert int(dut.busy.value) >> context & 1
        counts = unpack_array(int(dut.wait_count.value), 32, CONTEXTS)
        assert counts[context] > 0, counts
        counts[context] = WAIT_LIMIT - 20
        dut.wait_count.value = pack_array(counts, 32)
        await bench.run_cycles(60)
        counts = unpack_array(int(dut.wait_count.value), 32, CONTEXTS)
        assert counts[context] == WAIT_LIMIT, f"wait count {counts[context]:#x} did not hold at the limit"
        assert wait_max(dut)[context] < WAIT_LIMIT

        bench.fire_rate = 1.0
        await bench.run_cycles(400)
        assert wait_max(dut)[context] == WAIT_LIMIT, f"{wait_max(dut)[context]:#x}"
        assert len(bench.groups) >= 3


@pyuvm.test()
class RunClearedAtCredit(SchedTest):
    """Run cleared in the cycle the round robin credits the visited context: no further group for it."""

    expected_cycles = 1_210
    seed_offset = 13

    async def scenario(self, dut, bench):
        victim, other = 1, 4
        for context in (victim, other):
            bench.cfg[context].update(angles=2, cols=8, rows=8)
            bench.ring_frames[context] = 400
        bench.quantum = 16
        bench.drive_static()
        bench.start_contexts([victim, other])
        await bench.run_cycles(400)
        assert sum(1 for group in bench.groups if group["ctx"] == victim) > 3

        # the visit is loaded at this edge; run falls before the credit edge
        for _ in range(2000):
            await bench.step()
            await ReadOnly()
            if int(dut.drr.state.value) == DRR_CREDIT and int(dut.drr.pointer.value) == victim:
                break
        else:
            raise AssertionError("the round robin never reached the credit step of the victim")
        await Timer(1, unit="ns")
        bench.run[victim] = 0
        bench.drive_static()
        clear_cycle = bench.cycle

        await bench.run_cycles(400)
        assert not int(dut.busy.value) >> victim & 1
        late = [group for group in bench.groups if group["ctx"] == victim and group["start"] > clear_cycle + 200]
        assert not late, f"victim group started at {late[0]['start']}, run cleared at {clear_cycle}"
        count = len(bench.groups)
        await bench.run_cycles(400)
        assert len(bench.groups) > count + 10
        assert all(group["ctx"] == other for group in bench.groups[count:])

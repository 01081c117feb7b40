import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from compound_env import expected_beats, random_group
from test_compound import DRAIN_CYCLES, CompoundTest


@pyuvm.test()
class OddDistanceConflict(CompoundTest):
    """a second angle started an odd number of cycles after the first collides on a bank

    This suite is built without assertion checking so that the collision can be seen to
    corrupt the frame; the condition watched here is the one the bank assertion checks.
    """

    expected_cycles = 790

    def groups(self):
        group = random_group(self.rng, ctx=2, pixels=64, angles=2, gap_choices=(1,))
        group.odd_start = 1
        return [group]

    async def play(self, groups):
        group = groups[0]
        conflicts = []

        async def watch():
            while True:
                await RisingEdge(self.dut.clk)
                await ReadOnly()
                both = int(self.dut.u_buffer.rd_hit.value) & int(self.dut.u_buffer.wr_hit.value)
                if both:
                    conflicts.append(both)

        cocotb.start_soon(watch())
        await self.env.driver.drive_group(group)
        await self.env.driver.idle(DRAIN_CYCLES)
        starts = self.env.driver.starts
        assert (starts[1] - starts[0]) % 2 == 1
        assert conflicts, "no bank saw a read and a write in one cycle"
        frames = self.env.beats.frames
        assert len(frames) == 1
        got = [data for _, data, _, _ in frames[0]]
        assert got != expected_beats(group, self.shifts), "odd start distance left the frame intact"

import pyuvm

from before_preempt import BeforePreemptTest
from regmap import REGMAP
from ysr_model import preempt

SAVE_OFFSET = 0xE0000


class AgainstRecord(BeforePreemptTest):
    async def scenario(self):
        lines = await self.run_scenario()
        self.compare_with_record(lines)


@pyuvm.test()
class PreemptOffBeforeExtension(AgainstRecord):
    # the extension's registers stay at their reset values
    expected_cycles = 216_000


@pyuvm.test()
class NothingPreemptibleBeforeExtension(AgainstRecord):
    expected_cycles = 216_000

    async def program_extension(self, setups):
        # every write lands before the first context is programmed, so that the contexts start as in the
        # run with the registers untouched
        await self.host.write_global("PREEMPT", REGMAP.globals["PREEMPT"].pack(enable=1, slack=0))
        for setup in setups:
            await self.host.write_context(setup.ctx, "SAVE_BASE", setup.base + SAVE_OFFSET)
            await self.host.write_context(setup.ctx, "PREEMPT_CFG", 0)

    async def run_scenario(self):
        lines = await super().run_scenario()
        for ctx in (0, 1, 2):
            await self.check_counters(ctx, jobs_suspended=0, jobs_resumed=0, saves_cut=0)
        for request in self.memory.requests:
            if request.traffic_class in (preempt.SAVE_CLASS, preempt.RESTORE_CLASS):
                self.errors.append(f"save or restore request with preemption off: {request}")
                break
        return lines


@pyuvm.test()
class PreemptibleDisabledBeforeExtension(NothingPreemptibleBeforeExtension):
    # every context preemptible with a valid save area, and ENABLE clear
    expected_cycles = 216_000

    async def program_extension(self, setups):
        for setup in setups:
            await self.host.write_context(setup.ctx, "SAVE_BASE", setup.base + SAVE_OFFSET)
            await self.host.write_context(setup.ctx, "PREEMPT_CFG", 1)

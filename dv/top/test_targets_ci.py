import pyuvm

import test_targets as full
from targets import (BUSY_TARGET, SHARE_TOLERANCE, SWITCH_LIMIT, TargetTest, group_cost, small_acq, snapshot,
                     steady_setup)
from tb import cover_scenario

# A window cut at arbitrary points can count one scheduling unit more or less for each context. The full runs
# are sized so that this error is at most the 5% target on the 1/15 share, so a window of n units is allowed
# the target scaled by the full window over n.


def share_allowance(full_units, units):
    return SHARE_TOLERANCE * full_units / units


@pyuvm.test()
class BeamformerBusyShort(full.BeamformerBusy):
    # smallest ring that run accepts, so the rings fill sooner; the window may cut one group gap at its edge
    expected_cycles = 112_000
    window = 30_000
    ring_frames = 12
    busy_limit = BUSY_TARGET - SWITCH_LIMIT / window


@pyuvm.test()
class ContextSwitch(TargetTest):
    expected_cycles = 14_100
    warm_groups = 8
    window_groups = 48

    async def idle_per_group(self, contexts):
        cfg = small_acq(8, 8, 1, samples=48)
        setups = {ctx: steady_setup(ctx, cfg, frames=8, hop=8, ring_frames=64, sweeps=1) for ctx in contexts}
        cost = group_cost(setups[contexts[0]])
        await self.host.write_global("QUANTUM", cost)
        await self.start_all(setups.values())
        await self.wait_grants(self.warm_groups, "warm-up groups", 100_000)
        await self.clear_counters()
        mark = len(self.board.grants)
        await self.wait_grants(mark + self.window_groups, "measured groups", 200_000)
        seen = await snapshot(self.host, setups)
        switches = sum(1 for before, after in zip(self.board.grants[mark:], self.board.grants[mark + 1:])
                       if before.ctx != after.ctx)
        groups = seen.bf_busy / cost
        idle = (seen.cycles - seen.bf_busy) / groups
        self.record(f"contexts {list(contexts)}: {groups:.1f} groups beamformed in {seen.cycles} cycles, "
                    f"{switches} context changes among {self.window_groups} grants, {idle:.1f} idle cycles per group")
        self.check_clean(seen)
        self.check_start_latency(mark)
        for ctx in contexts:
            await self.host.stop(ctx)
        await self.reset()
        self.board.reset_state(clear_history=True)
        return idle, switches

    async def scenario(self):
        cover_scenario("target_switch")
        self.board.max_start_delay = full.QUICK_START
        self.board.rng.seed(self.seed)
        alone, _ = await self.idle_per_group((0,))
        alternating, switches = await self.idle_per_group((0, 1))
        self.record(f"idle cycles per group: {alone:.1f} with one context, {alternating:.1f} alternating, "
                    f"difference {alternating - alone:.1f}")
        if switches < self.window_groups - 2:
            self.errors.append(f"only {switches} context changes in {self.window_groups} groups, contexts did not "
                               f"alternate")
        if alternating > SWITCH_LIMIT:
            self.errors.append(f"{alternating:.1f} idle beamformer cycles per group with alternating contexts, "
                               f"limit {SWITCH_LIMIT}")


@pyuvm.test()
class FairnessBeamformerShort(full.FairnessBeamformer):
    expected_cycles = 104_000
    warm_groups = 30
    window_groups = 300
    share_limit = share_allowance(full.FairnessBeamformer.window_groups, window_groups)


@pyuvm.test()
class FairnessSvdShort(full.FairnessSvd):
    expected_cycles = 154_000
    window_jobs = 100
    share_limit = share_allowance(full.FairnessSvd.window_jobs, window_jobs)

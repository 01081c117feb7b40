import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for path in (HERE, HERE.parent / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pyuvm  # noqa: E402

from svd_base import (NRMSE_LIMIT_DB, SHARE_TOLERANCE, SvdTest, rank_one, record, repeated,  # noqa: E402,F401
                      synthetic, zeros)
from svd_env import ContextSetup  # noqa: E402


@pyuvm.test()
class FairnessTest(SvdTest):
    """Weights 1:2:4:8, all backlogged, many small jobs: served SVD cycles within 5% of each share."""

    jobs_needed = 330

    async def scenario(self):
        weights = {0: 1, 1: 2, 2: 4, 3: 8}
        setups = {ctx: ContextSetup(ctx, frames=8, hop=4, lo=1, hi=8, cols=8, rows=8, ring=16, weight=w, sweeps=2)
                  for ctx, w in weights.items()}
        for setup in setups.values():
            await self.start_context(setup, zeros(setup))
        # let the rings fill before counting
        await self.env.run_until(lambda: sum(self.env.jobs.jobs) >= 15, 18_700, "warm-up")
        start_cycles = list(self.env.jobs.cycles)
        start_jobs = sum(self.env.jobs.jobs)
        await self.env.run_until(lambda: sum(self.env.jobs.jobs) - start_jobs >= self.jobs_needed, 412_000,
                                 "fairness")
        served = [self.env.jobs.cycles[c] - start_cycles[c] for c in weights]
        total = sum(served)
        lines = []
        for ctx, weight in weights.items():
            share = served[ctx] / total
            target = weight / sum(weights.values())
            lines.append(f"ctx{ctx} w{weight} {share:.4f} of {target:.4f}")
            assert abs(share - target) <= SHARE_TOLERANCE * target, f"context {ctx} share {share:.4f}, " \
                                                                  f"target {target:.4f}"
        record("svd_fairness_1_2_4_8", f"{self.jobs_needed} jobs: " + ", ".join(lines))


@pyuvm.test()
class IntermittentTest(SvdTest):
    """Weight 8 always ready, weight 1 ready again shortly after each of its jobs: about 1/9, not 1/2."""

    async def scenario(self):
        heavy = ContextSetup(4, frames=8, hop=4, lo=1, hi=8, cols=8, rows=8, ring=16, weight=8, sweeps=2)
        light = ContextSetup(7, frames=8, hop=8, lo=1, hi=8, cols=8, rows=8, ring=16, weight=1, sweeps=2)
        await self.start_context(heavy, zeros(heavy))
        # the light context holds one ensemble at most, so it runs dry after each job and is soon ready again
        await self.start_context(light, zeros(light), period=10, ahead=light.frames)
        await self.env.run_until(lambda: sum(self.env.jobs.jobs) >= 10, 12_500, "warm-up")
        start = list(self.env.jobs.cycles)
        await self.env.run_until(lambda: self.env.jobs.jobs[7] >= 30, 315_000, "intermittent")
        heavy_cycles = self.env.jobs.cycles[4] - start[4]
        light_cycles = self.env.jobs.cycles[7] - start[7]
        share = light_cycles / (heavy_cycles + light_cycles)
        record("svd_intermittent_share", f"weight 1 context {share:.4f} of the engine (target 1/9 = 0.1111)")
        assert abs(share - 1 / 9) <= 0.25 / 9, f"intermittent context got {share:.4f}"

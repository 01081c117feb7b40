import pyuvm

from jacobi_env import JacobiTest


@pyuvm.test()
class LargeEnsembles(JacobiTest):
    """random ensembles of 64 and 128 frames"""

    seed = 20

    async def scenario(self):
        for size in (64, 128):
            await self.solve_case(size, "random", pixels=2 * size, name=f"random_{size}")


@pyuvm.test()
class RequirementSizeSweep(JacobiTest):
    """one sweep at 200 frames, for the cycles per sweep of the full-size budget"""

    seed = 23

    async def scenario(self):
        _, result = await self.solve_case(200, "random", pixels=400, tolerance=0.0, sweep_limit=1,
                                          name="sweep_200")
        assert result["sweeps"] == 1

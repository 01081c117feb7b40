import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for path in (HERE, HERE.parent, HERE.parent / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from pyuvm import uvm_test  # noqa: E402

from svd_env import ContextSetup, SvdEnv  # noqa: E402
from ysr_model import svd as svd_model  # noqa: E402

NRMSE_LIMIT_DB = -50.0
SHARE_TOLERANCE = 0.05
RESULTS = Path(os.environ.get("COCOTB_RESULTS_FILE", "results.xml")).resolve().with_name("svd_results.txt")


def record(name, text):
    line = f"{name}: {text}"
    cocotb.log.info(line)
    with open(RESULTS, "a") as handle:
        handle.write(line + "\n")


def synthetic(rng_numpy, setup, cbr_db=50.0, rank=2):
    def generate(ctx):
        block = svd_model.synthetic_ensemble(setup.pixels, setup.frames, rng_numpy, clutter_to_blood_db=cbr_db,
                                             clutter_rank=rank)
        return list(block)
    return generate


def rank_one(rng_numpy, setup, scale=9000.0):
    # one clutter component, then four blood components of distinct power well above the noise
    def pattern():
        return rng_numpy.standard_normal(setup.pixels) + 1j * rng_numpy.standard_normal(setup.pixels)

    clutter = pattern() * scale / 2
    blood = [(pattern() * amplitude, shift) for amplitude, shift in ((60.0, 0.11), (35.0, 0.23), (20.0, 0.31),
                                                                       (12.0, 0.42))]

    def generate(ctx):
        frames = []
        for t in range(setup.frames):
            value = clutter * np.exp(2j * np.pi * 0.01 * t)
            for spatial, shift in blood:
                value = value + spatial * np.exp(2j * np.pi * shift * t)
            value += 0.5 * pattern()
            frames.append(np.stack([np.round(value.real), np.round(value.imag)], axis=-1).astype(np.int64))
        return frames
    return generate


def zeros(setup):
    def generate(ctx):
        return [np.zeros((setup.pixels, 2), dtype=np.int64) for _ in range(setup.frames)]
    return generate


def repeated(rng_numpy, setup):
    # two clutter components of equal energy on orthogonal pixel sets: a repeated top eigenvalue
    half = setup.pixels // 2
    shape = np.zeros(setup.pixels, dtype=np.complex128)
    shape[:half] = 6000.0

    def generate(ctx):
        frames = []
        for t in range(setup.frames):
            value = np.zeros(setup.pixels, dtype=np.complex128)
            value[:half] = 6000.0 * np.exp(2j * np.pi * 0.02 * t)
            value[half:2 * half] = 6000.0 * np.exp(-2j * np.pi * 0.03 * t)
            value += 20.0 * (rng_numpy.standard_normal(setup.pixels) + 1j * rng_numpy.standard_normal(setup.pixels))
            frames.append(np.stack([np.round(value.real), np.round(value.imag)], axis=-1).astype(np.int64))
        return frames
    return generate


class SvdTest(uvm_test):
    seed = 1

    def build_phase(self):
        self.dut = cocotb.top
        self.env = SvdEnv("env", self, self.dut, self.seed)
        self.np_rng = np.random.default_rng(self.seed)

    async def run_phase(self):
        self.raise_objection()
        try:
            await self.env.reset()
            await self.scenario()
        finally:
            self.drop_objection()

    async def start_context(self, setup, generator, period=0, limit=None, ahead=None):
        self.env.configure(setup)
        self.env.source.configure(setup, generator, period, limit, ahead)
        self.env.control.set_run(setup.ctx)

    def check_images(self, setups, name, limit_db=NRMSE_LIMIT_DB):
        worst = -np.inf
        failures = []
        for image in self.env.sink.images:
            setup = setups[image["ctx"]]
            assert image["frame"] % setup.hop == 0
            error, reference, measured = self.env.image_error(image, setup)
            if np.linalg.norm(reference) == 0.0:
                assert np.all(measured == 0.0), "all-zero ensemble gave power"
                continue
            worst = max(worst, error)
            cocotb.log.info(f"{name}: context {image['ctx']} frame {image['frame']} NRMSE {error:.1f} dB")
            if error > limit_db:
                failures.append(f"context {image['ctx']} frame {image['frame']} NRMSE {error:.1f} dB")
        assert not failures, f"{name}: " + ", ".join(failures)
        return worst

    def check_grams(self, setups):
        per_ctx = {}
        for job in self.env.gram.jobs:
            if not job["done"]:
                continue
            setup = setups[job["ctx"]]
            index = per_ctx.get(job["ctx"], 0)
            per_ctx[job["ctx"]] = index + 1
            self.env.check_gram(job, setup, index * setup.hop)

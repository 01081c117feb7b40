from dataclasses import dataclass, field

import numpy as np

from ysr_model import acq as acquisition
from ysr_model import memory

WINDOW_SPAN = 0x100000
RING_BLOCK_OFFSET = 0x0000
IMAGE_BLOCK_OFFSET = 0x0800
RING_DATA_OFFSET = 0x1000
IMAGE_DATA_OFFSET = 0x80000


def window_base(ctx):
    return WINDOW_SPAN * (ctx + 1)


def default_acq(channels=32, samples=96, cols=16, rows=16):
    angles = [acquisition.AngleEntry(0, 0, 0), acquisition.AngleEntry(1200, -40, 0), acquisition.AngleEntry(-1200, 40, 0)]
    return acquisition.AcqConfig(channels=channels, samples=samples, cols=cols, rows=rows, grid_x0=-128, grid_z0=240,
                         grid_dx=16, grid_dz=16, elem_x0=-248, elem_pitch=16, fnum=40, demod_step=4096,
                         sum_shift=2, out_shift=5, angles=angles,
                         window=[max(0, 65535 - 1000 * k) for k in range(acquisition.WINDOW_ENTRIES)])


@dataclass
class ContextSetup:
    ctx: int
    acq: acquisition.AcqConfig = field(default_factory=default_acq)
    frames: int = 8
    hop: int = 8
    lo: int = 1
    hi: int = 8
    ring_frames: int = 16
    ring_buffers: int = 32
    frames_per_buffer: int = 2
    ring_block: int = 4
    image_buffers: int = 8
    image_block: int = 2
    image_irq: bool = True
    weight_acq: int = 1
    weight_svd: int = 1
    sweeps: int = 10
    threshold: int = 0
    tolerance: int = 0x33D6BF95
    bus_reads: int = 8
    bus_writes: int = 8
    irq_enable: int = 0xFF
    window_limit_bytes: int = WINDOW_SPAN

    def __post_init__(self):
        self.rebuild_programs()

    @property
    def base(self):
        return window_base(self.ctx)

    @property
    def limit(self):
        return self.base + self.window_limit_bytes

    @property
    def pixels(self):
        return self.acq.pixels

    def rebuild_programs(self, ring_descriptor_offset=RING_BLOCK_OFFSET, image_descriptor_offset=IMAGE_BLOCK_OFFSET,
                         ring_data_offset=RING_DATA_OFFSET, image_data_offset=IMAGE_DATA_OFFSET):
        self.ring = memory.ring_buffers(self.base + ring_data_offset, self.pixels, self.ring_buffers,
                                        self.frames_per_buffer)
        sizes = memory.block_split(self.ring_buffers, self.ring_block)
        blocks = [self.base + ring_descriptor_offset + 0x80 * k for k in range(len(sizes))]
        self.ring_program = memory.build_program(self.ring, blocks, sizes)

        self.images = memory.image_buffers(self.base + image_data_offset, self.pixels, self.image_buffers,
                                           self.image_irq)
        sizes = memory.block_split(self.image_buffers, self.image_block)
        blocks = [self.base + image_descriptor_offset + 0x80 * k for k in range(len(sizes))]
        self.image_program = memory.build_program(self.images, blocks, sizes)

    def frame_address(self, number):
        return memory.frame_address(self.ring, self.frames_per_buffer, self.pixels, number)

    def image_address(self, number):
        if number >= len(self.images):
            return None
        return self.images[number].address


class Scene:
    # clutter of a few strong static targets, weak moving blood targets, one firing's rf per (ctx, group, angle)
    def __init__(self, seed, setup, clutter_to_blood_db=50.0, clutter_amplitude=9000.0, random_amplitude=0):
        self.seed = seed
        self.setup = setup
        self.random_amplitude = random_amplitude
        cfg = setup.acq
        rng = np.random.default_rng([seed, setup.ctx, 7])
        x_span = (cfg.grid_x0, cfg.grid_x0 + (cfg.cols - 1) * cfg.grid_dx)
        z_span = (cfg.grid_z0, cfg.grid_z0 + (cfg.rows - 1) * cfg.grid_dz)
        self.clutter = [(rng.uniform(*x_span), rng.uniform(*z_span), clutter_amplitude * rng.uniform(0.3, 1.0))
                        for _ in range(6)]
        blood_amplitude = clutter_amplitude * 10 ** (-clutter_to_blood_db / 20)
        self.blood = [(rng.uniform(*x_span), rng.uniform(*z_span), blood_amplitude * rng.uniform(0.5, 1.5),
                       rng.uniform(0.05, 0.45)) for _ in range(12)]
        self.clutter_rf = []
        self.blood_rf = []
        for entry in cfg.angles:
            self.clutter_rf.append(self._echo(entry, [(x, z, a) for x, z, a in self.clutter]))
            self.blood_rf.append([self._echo(entry, [(x, z, a)]) for x, z, a, _ in self.blood])
        self.cache = {}

    def _echo(self, entry, targets):
        cfg = self.setup.acq
        xe = acquisition.element_positions(cfg, cfg.channels).astype(np.float64)
        time = np.arange(cfg.samples, dtype=np.float64)
        rf = np.zeros((cfg.channels, cfg.samples), dtype=np.complex128)
        for x, z, amplitude in targets:
            column = (x - cfg.grid_x0) / cfg.grid_dx
            row = (z - cfg.grid_z0) / cfg.grid_dz
            transmit = (entry.origin + column * entry.dcol + row * entry.drow) / 16.0
            delay = (np.hypot(x - xe, z) + transmit) / 16.0
            pulse = np.exp(-0.5 * ((time[None, :] - delay[:, None]) / 1.5) ** 2)
            rf += amplitude * pulse * np.exp(-2j * np.pi * cfg.demod_step * delay[:, None] / 4096.0)
        return rf

    def rf(self, group, angle):
        key = (group, angle)
        if key not in self.cache:
            rng = np.random.default_rng([self.seed, self.setup.ctx, group, angle])
            total = self.clutter_rf[angle] * np.exp(2j * np.pi * 0.003 * group)
            for echo, (_, _, _, doppler) in zip(self.blood_rf[angle], self.blood):
                total = total + echo * np.exp(2j * np.pi * doppler * group)
            total = total + 0.7 * (rng.standard_normal(total.shape) + 1j * rng.standard_normal(total.shape))
            if self.random_amplitude:
                total = total + self.random_amplitude * (rng.standard_normal(total.shape)
                                                         + 1j * rng.standard_normal(total.shape))
            real = np.clip(np.round(total.real), -32768, 32767)
            imag = np.clip(np.round(total.imag), -32768, 32767)
            self.cache[key] = np.stack([real, imag], axis=-1).astype(np.int64)
            if len(self.cache) > 512:
                self.cache.pop(next(iter(self.cache)))
        return self.cache[key]

    def frame(self, group):
        cfg = self.setup.acq
        return acquisition.acquire_group([self.rf(group, angle) for angle in range(cfg.angle_count)], cfg)

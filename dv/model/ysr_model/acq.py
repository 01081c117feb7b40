from dataclasses import dataclass, field

import numpy as np

COLUMN_INTERLEAVE = 8
LANES = 128
BEAT_CHANNELS = 16
WINDOW_ENTRIES = 64
TABLE_SIZE = 1024
MIN_PIXELS = 64
MAX_PIXELS = 32768
MAX_SAMPLES = 384
MAX_ANGLES = 16

TREE_BITS = 28
ACCUM_BITS = 24
OUT_BITS = 16
TX_DELAY_BITS = 24


@dataclass
class AngleEntry:
    origin: int = 0
    dcol: int = 0
    drow: int = 0


@dataclass
class AcqConfig:
    channels: int = 16
    samples: int = 64
    cols: int = 16
    rows: int = 16
    grid_x0: int = 0
    grid_z0: int = 256
    grid_dx: int = 16
    grid_dz: int = 16
    elem_x0: int = 0
    elem_pitch: int = 16
    fnum: int = 32
    demod_step: int = 0
    sum_shift: int = 0
    out_shift: int = 0
    angles: list = field(default_factory=lambda: [AngleEntry()])
    window: list = field(default_factory=lambda: [65535] * WINDOW_ENTRIES)

    @property
    def pixels(self):
        return self.cols * self.rows

    @property
    def angle_count(self):
        return len(self.angles)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def saturate(values, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return np.clip(values, low, high)


def config_errors(cfg):
    errors = []
    if cfg.cols % COLUMN_INTERLEAVE != 0 or cfg.cols <= 0:
        errors.append("cols not a multiple of the column interleave")
    if not MIN_PIXELS <= cfg.pixels <= MAX_PIXELS:
        errors.append("pixel count outside 64..32768")
    if not 16 <= cfg.grid_z0 < 1 << 16:
        errors.append("grid z0 outside 16..65535")
    if not -(1 << 15) <= cfg.grid_x0 < 1 << 15:
        errors.append("grid x0 outside signed 16 bits")
    if not 1 <= cfg.grid_dx <= 31 or not 1 <= cfg.grid_dz <= 31:
        errors.append("grid step outside 1..31")
    if cfg.channels % BEAT_CHANNELS != 0 or not 16 <= cfg.channels <= LANES:
        errors.append("channels not a multiple of 16 in 16..128")
    if not 2 <= cfg.samples <= MAX_SAMPLES:
        errors.append("samples outside 2..384")
    if not 1 <= cfg.angle_count <= MAX_ANGLES:
        errors.append("angle count outside 1..16")
    if len(cfg.window) != WINDOW_ENTRIES:
        errors.append("window table needs 64 entries")
    return errors


def check_config(cfg):
    errors = config_errors(cfg)
    if errors:
        raise ValueError("; ".join(errors))


# tables

def sine_table():
    k = np.arange(TABLE_SIZE)
    return np.round(32767.0 * np.sin(2.0 * np.pi * k / TABLE_SIZE)).astype(np.int64)


SIN = sine_table()
COS = np.roll(SIN, -256)


# geometry

def walk_order(cfg):
    position = np.arange(cfg.pixels)
    group = position // (COLUMN_INTERLEAVE * cfg.rows)
    row = (position // COLUMN_INTERLEAVE) % cfg.rows
    column = group * COLUMN_INTERLEAVE + position % COLUMN_INTERLEAVE
    return column, row


def walk_position(cfg, column, row):
    column = np.asarray(column)
    row = np.asarray(row)
    group = column // COLUMN_INTERLEAVE
    return group * COLUMN_INTERLEAVE * cfg.rows + row * COLUMN_INTERLEAVE + column % COLUMN_INTERLEAVE


def pixel_positions(cfg):
    column, row = walk_order(cfg)
    x = cfg.grid_x0 + column * cfg.grid_dx
    z = cfg.grid_z0 + row * cfg.grid_dz
    return x.astype(np.int64), z.astype(np.int64)


def element_positions(cfg, lanes=LANES):
    return cfg.elem_x0 + np.arange(lanes, dtype=np.int64) * cfg.elem_pitch


def isqrt_array(values):
    values = np.asarray(values, dtype=np.int64)
    root = np.floor(np.sqrt(values.astype(np.float64))).astype(np.int64)
    root = np.where(root * root > values, root - 1, root)
    root = np.where((root + 1) * (root + 1) <= values, root + 1, root)
    return root


def receive_distance(cfg, lanes=LANES):
    x, z = pixel_positions(cfg)
    lateral = x[:, None] - element_positions(cfg, lanes)[None, :]
    square = lateral * lateral + (z * z)[:, None]
    return (isqrt_array(4 * square) + 1) >> 1


def transmit_delay(cfg, angle_entry):
    column, row = walk_order(cfg)
    delay = angle_entry.origin + column * angle_entry.dcol + row * angle_entry.drow
    return delay.astype(np.int64)


def row_gain(cfg):
    _, z = pixel_positions(cfg)
    return ((1 << 20) * cfg.fnum) // z


def lane_controls(cfg, angle_entry, lanes=LANES):
    x, z = pixel_positions(cfg)
    lane = np.arange(lanes)
    receive = receive_distance(cfg, lanes)
    transmit = transmit_delay(cfg, angle_entry)
    delay = receive + (transmit >> 4)[:, None]
    sample = delay >> 4
    frac = delay & 15
    valid = (lane[None, :] < cfg.channels) & (delay >= 0) & (sample + 1 <= cfg.samples - 1)

    gain = ((1 << 20) * cfg.fnum) // z
    offset = np.abs(x[:, None] - element_positions(cfg, lanes)[None, :])
    index = (offset * gain[:, None]) >> 18
    window = np.asarray(cfg.window, dtype=np.int64)
    weight = np.where(index < WINDOW_ENTRIES, window[np.minimum(index, WINDOW_ENTRIES - 1)], 0)
    weight = np.where(valid, weight, 0)

    phase = ((delay * cfg.demod_step) & 0xFFFF) >> 6
    return dict(receive=receive, transmit=transmit, delay=delay, sample=sample, frac=frac,
                valid=valid, gain=gain, index=index, weight=weight, phase=phase)


# beamforming

def rf_array(rf):
    rf = np.asarray(rf)
    if np.iscomplexobj(rf):
        rf = np.stack([rf.real, rf.imag], axis=-1)
    rf = rf.astype(np.int64)
    if rf.ndim != 3 or rf.shape[2] != 2:
        raise ValueError("rf must be (channels, samples, 2) or complex (channels, samples)")
    if rf.min(initial=0) < -32768 or rf.max(initial=0) > 32767:
        raise ValueError("rf sample outside 16-bit signed")
    return rf


def lane_sums(rf, cfg, angle_entry):
    rf = rf_array(rf)
    if rf.shape[0] < cfg.channels or rf.shape[1] < cfg.samples:
        raise ValueError("rf smaller than channels x samples")
    lanes = cfg.channels
    control = lane_controls(cfg, angle_entry, lanes)
    valid = control["valid"]
    sample = np.where(valid, control["sample"], 0)
    frac = np.where(valid, control["frac"], 0)
    lane = np.broadcast_to(np.arange(lanes)[None, :], sample.shape)

    early = rf[lane, sample]
    late = rf[lane, sample + 1]
    interp = early * (16 - frac)[..., None] + late * frac[..., None]
    vi = interp[..., 0]
    vq = interp[..., 1]

    phase = control["phase"]
    weight = control["weight"]
    wc = (weight * COS[phase]) >> 16
    ws = (weight * SIN[phase]) >> 16

    re = (vi * wc - vq * ws) >> 15
    im = (vi * ws + vq * wc) >> 15
    re = np.where(valid, re, 0)
    im = np.where(valid, im, 0)
    return re, im


def beamform_firing(rf, cfg, angle_entry):
    re, im = lane_sums(rf, cfg, angle_entry)
    tree = np.stack([re.sum(axis=1), im.sum(axis=1)], axis=-1)
    limit = 1 << (TREE_BITS - 1)
    if tree.min(initial=0) < -limit or tree.max(initial=0) >= limit:
        raise OverflowError("tree sum outside 28-bit signed")
    return tree


def compound_group(tree_sums, cfg):
    accumulator = None
    for tree in tree_sums:
        scaled = saturate(np.asarray(tree, dtype=np.int64) >> cfg.sum_shift, ACCUM_BITS)
        if accumulator is None:
            accumulator = scaled
        else:
            accumulator = saturate(accumulator + scaled, ACCUM_BITS)
    if accumulator is None:
        raise ValueError("a group needs at least one firing")
    return saturate(accumulator >> cfg.out_shift, OUT_BITS)


def acquire_group(rf_per_angle, cfg):
    if len(rf_per_angle) != cfg.angle_count:
        raise ValueError("one rf firing per angle is needed")
    trees = [beamform_firing(rf, cfg, entry) for rf, entry in zip(rf_per_angle, cfg.angles)]
    return compound_group(trees, cfg)


def frame_complex(frame):
    frame = np.asarray(frame, dtype=np.int64)
    return frame[..., 0] + 1j * frame[..., 1]


def frame_grid(frame, cfg):
    column, row = walk_order(cfg)
    grid = np.zeros((cfg.rows, cfg.cols) + frame.shape[1:], dtype=frame.dtype)
    grid[row, column] = frame
    return grid


# rf packets

def beat_count(cfg):
    return cfg.channels // BEAT_CHANNELS * cfg.samples


def rf_beats(rf, cfg):
    rf = rf_array(rf)
    groups = cfg.channels // BEAT_CHANNELS
    words = (rf[:cfg.channels, :cfg.samples, 0] & 0xFFFF) | ((rf[:cfg.channels, :cfg.samples, 1] & 0xFFFF) << 16)
    beats = []
    for sample in range(cfg.samples):
        for group in range(groups):
            lanes = words[group * BEAT_CHANNELS:(group + 1) * BEAT_CHANNELS, sample]
            beats.append(int.from_bytes(lanes.astype("<u4").tobytes(), "little"))
    return beats


def rf_from_beats(beats, cfg):
    groups = cfg.channels // BEAT_CHANNELS
    rf = np.zeros((cfg.channels, cfg.samples, 2), dtype=np.int64)
    for number, beat in enumerate(beats):
        sample, group = divmod(number, groups)
        lanes = np.frombuffer(beat.to_bytes(64, "little"), dtype="<u4").astype(np.int64)
        channel = slice(group * BEAT_CHANNELS, (group + 1) * BEAT_CHANNELS)
        rf[channel, sample, 0] = ((lanes & 0xFFFF) ^ 0x8000) - 0x8000
        rf[channel, sample, 1] = ((lanes >> 16) ^ 0x8000) - 0x8000
    return rf


def rf_user(ctx, angle):
    return ((ctx & 7) << 4) | (angle & 15)


# stimulus

def point_target_rf(cfg, angle_entry, targets, rng=None, noise=0.0, carrier=None):
    # echoes sampled at the delay of each target, as the beamformer will look for them
    xe = element_positions(cfg, cfg.channels).astype(np.float64)
    time = np.arange(cfg.samples, dtype=np.float64)
    rf = np.zeros((cfg.channels, cfg.samples), dtype=np.complex128)
    step = cfg.demod_step if carrier is None else carrier
    for x, z, amplitude in targets:
        column = (x - cfg.grid_x0) / cfg.grid_dx
        row = (z - cfg.grid_z0) / cfg.grid_dz
        transmit = (angle_entry.origin + column * angle_entry.dcol + row * angle_entry.drow) / 16.0
        delay = (np.hypot(x - xe, z) + transmit) / 16.0
        pulse = np.exp(-0.5 * ((time[None, :] - delay[:, None]) / 1.5) ** 2)
        rotation = np.exp(-2j * np.pi * step * 16.0 * delay[:, None] / 65536.0)
        rf += amplitude * pulse * rotation
    if rng is not None and noise > 0:
        rf += noise * (rng.standard_normal(rf.shape) + 1j * rng.standard_normal(rf.shape))
    rf = np.clip(np.round(rf.real), -32768, 32767) + 1j * np.clip(np.round(rf.imag), -32768, 32767)
    return rf_array(rf)


def random_rf(cfg, rng, amplitude=4000):
    return rng.integers(-amplitude, amplitude + 1, size=(cfg.channels, cfg.samples, 2), dtype=np.int64)

from dataclasses import dataclass

import numpy as np
import scipy.linalg

from . import memory, svd

CODE_BITS = 12
PHASE_PI = 1 << 15
PHASE_TOLERANCE = 2
FLOOR_DEPTH_MAX = 320
FRAME_COUNT_BITS = 9
HEADER_BYTES = 64
ENTRY_BYTES = 8
RECORD_ALIGN = 256
BEAT_BYTES = 64
VECTOR_FRACTION_BITS = 15
VECTOR_LIMIT = (1 << 15) - 1
STATUS_RECORD_SKIPPED = 1 << 28


@dataclass
class Adapt:
    depth: bool = False
    doppler: bool = False
    floor: bool = False
    lo_max: int = 1
    clutter_depth: int = 0
    floor_depth: int = 0
    noise_margin: int = 0
    doppler_threshold: int = 0

    @property
    def on(self):
        return self.depth or self.doppler or self.floor

    def registers(self):
        # CUTOFF_ADAPT, CUTOFF_CURVE, CUTOFF_LEVELS
        adapt = int(self.depth) | int(self.doppler) << 1 | int(self.floor) << 2 | (self.lo_max & 0x1FF) << 16
        curve = (self.clutter_depth & 0xFFF) | (self.floor_depth & 0xFFF) << 16
        levels = (self.noise_margin & 0xFFF) | (self.doppler_threshold & 0xFFFF) << 16
        return adapt, curve, levels

    def packed(self):
        # adapt_cfg_t, first field in the top bit
        value = 0
        for width, field in ((1, self.depth), (1, self.doppler), (1, self.floor), (FRAME_COUNT_BITS, self.lo_max),
                             (CODE_BITS, self.clutter_depth), (CODE_BITS, self.floor_depth),
                             (CODE_BITS, self.noise_margin), (16, self.doppler_threshold)):
            value = value << width | (int(field) & ((1 << width) - 1))
        return value


# log2 code

def log2_code(bits):
    # exponent field and four mantissa bits of a positive normal FP32 value, else 0
    bits = np.asarray(bits, dtype=np.int64) & 0xFFFFFFFF
    exponent = (bits >> 23) & 0xFF
    positive = (bits >> 31) == 0
    return np.where(positive & (exponent >= 1), (bits >> 19) & 0xFFF, 0).astype(np.int64)


def fp32_bits(values):
    return np.asarray(values, dtype=np.float64).astype(np.float32).view(np.uint32).astype(np.int64)


# Doppler content

def vector_16(values):
    # V entries as the reconstruction's 16-bit operand: nearest even, 15 fraction bits, subnormals zero
    return svd.vector_fixed(values, VECTOR_FRACTION_BITS, -VECTOR_LIMIT, VECTOR_LIMIT)


def lag_one_column(v_re, v_im):
    # exact r = sum over t of v[t+1] conj(v[t]) of integer columns; several columns along axis 1
    v_re = np.asarray(v_re, dtype=np.int64)
    v_im = np.asarray(v_im, dtype=np.int64)
    r_re = np.sum(v_re[1:] * v_re[:-1] + v_im[1:] * v_im[:-1], axis=0)
    r_im = np.sum(v_im[1:] * v_re[:-1] - v_re[1:] * v_im[:-1], axis=0)
    return r_re, r_im


def ideal_phase(r_re, r_im):
    return svd.phase_code(r_re, r_im)


def phase_magnitude(phase):
    # 17 bits, so -32768 gives 32768
    return np.abs(np.asarray(phase, dtype=np.int64))


def candidate_phases(v_re, v_im, frames, lo_bound, lo_max):
    # ideal phases of every rank, zero outside [LO, LO_MAX]; v_re, v_im are 16-bit (N, N) by rank
    phases = np.zeros(frames, dtype=np.int64)
    ranks = np.arange(lo_bound, min(lo_max, frames - 1) + 1)
    if ranks.size:
        r_re, r_im = lag_one_column(np.asarray(v_re)[:frames, ranks], np.asarray(v_im)[:frames, ranks])
        phases[ranks] = ideal_phase(r_re, r_im)
    return phases


def phase_distance(a, b):
    return svd.code_distance(a, b)


# decision

def floor_code(codes, adapt):
    return max(int(codes[-1]), int(codes[0]) - int(adapt.floor_depth))


def rank_tests(codes, phases, adapt):
    codes = np.asarray(codes, dtype=np.int64)
    depth = (codes[0] - codes) >= adapt.clutter_depth
    doppler = phase_magnitude(phases) >= adapt.doppler_threshold
    floor = codes <= floor_code(codes, adapt) + adapt.noise_margin
    return depth, doppler, floor


def decide(eig_bits, phases, frames, lo_bound, hi_bound, adapt):
    # eigenvalue bits and phases in rank order, lambda_0 the largest
    codes = log2_code(eig_bits)[:frames]
    depth, doppler, floor = rank_tests(codes, np.asarray(phases)[:frames], adapt)
    lo = lo_bound
    if adapt.depth or adapt.doppler:
        lo = adapt.lo_max
        for rank in range(lo_bound, adapt.lo_max + 1):
            if (depth[rank] or not adapt.depth) and (doppler[rank] or not adapt.doppler):
                lo = rank
                break
    hi = hi_bound
    if adapt.floor:
        for rank in range(lo + 1, hi_bound):
            if floor[rank]:
                hi = rank
                break
    return lo, hi


def decide_candidates(eig_bits, phases, frames, lo_bound, hi_bound, adapt, tolerance=PHASE_TOLERANCE):
    # every decision that phases within the tolerance of the given ones can give
    phases = np.asarray(phases, dtype=np.int64)[:frames]
    window = [rank for rank in range(lo_bound, adapt.lo_max + 1)]
    uncertain = [rank for rank in window
                 if abs(int(phase_magnitude(phases[rank])) - adapt.doppler_threshold) <= tolerance]
    outcomes = set()
    for mask in range(1 << min(len(uncertain), 10)):
        trial = phases.copy()
        for bit, rank in enumerate(uncertain[:10]):
            above = (mask >> bit) & 1
            trial[rank] = adapt.doppler_threshold if above else adapt.doppler_threshold - 1
        outcomes.add(decide(eig_bits, trial, frames, lo_bound, hi_bound, adapt))
    return outcomes


def refused(frames, lo_bound, hi_bound, adapt):
    # REFUSE_CAUSE.CUTOFF
    if not lo_bound < hi_bound <= frames:
        return True
    if adapt.on and not lo_bound <= adapt.lo_max < hi_bound:
        return True
    return bool(adapt.floor and adapt.floor_depth > FLOOR_DEPTH_MAX)


def chosen_register(lo, hi):
    return (lo & 0x1FF) | (hi & 0x1FF) << 16


# cutoff record

def record_bytes(frames):
    return RECORD_ALIGN * -(-(HEADER_BYTES + ENTRY_BYTES * frames) // RECORD_ALIGN)


def record_beats(frames):
    return record_bytes(frames) // BEAT_BYTES


def record_offset(pixels, velocity):
    return memory.frame_bytes(pixels) + (memory.velocity_bytes(pixels) if velocity else 0)


def build_record(lo, hi, frames, eig_bits, phases):
    data = bytearray(record_bytes(frames))
    for index, word in enumerate((lo, hi, frames)):
        data[4 * index:4 * index + 4] = int(word).to_bytes(4, "little")
    for rank in range(frames):
        at = HEADER_BYTES + ENTRY_BYTES * rank
        data[at:at + 4] = (int(eig_bits[rank]) & 0xFFFFFFFF).to_bytes(4, "little")
        data[at + 4:at + 8] = (int(phases[rank]) & 0xFFFFFFFF).to_bytes(4, "little")
    return bytes(data)


def record_to_beats(data):
    return [int.from_bytes(data[at:at + BEAT_BYTES], "little") for at in range(0, len(data), BEAT_BYTES)]


def beats_to_record(beats):
    return b"".join(int(beat).to_bytes(BEAT_BYTES, "little") for beat in beats)


@dataclass
class Record:
    lo: int
    hi: int
    frames: int
    eig_bits: list
    phases: list
    problems: list


def parse_record(data):
    # fields and every layout fault found (reserved words, sign extension, padding)
    words = [int.from_bytes(data[at:at + 4], "little") for at in range(0, len(data) - len(data) % 4, 4)]
    problems = []
    if len(words) < HEADER_BYTES // 4:
        return Record(0, 0, 0, [], [], ["record shorter than its header"])
    lo, hi, frames = words[0], words[1], words[2]
    if any(words[3:16]):
        problems.append("header words 3 to 15 not zero")
    if frames > 1 << FRAME_COUNT_BITS or len(data) < record_bytes(frames):
        return Record(lo, hi, frames, [], [], problems + [f"record of {len(data)} bytes for N = {frames}"])
    eig_bits = []
    phases = []
    for rank in range(frames):
        eig_bits.append(words[16 + 2 * rank])
        word = words[17 + 2 * rank]
        phase = word - (1 << 32) if word >> 31 else word
        if not -PHASE_PI <= phase < PHASE_PI:
            problems.append(f"rank {rank} phase word {word:#010x} not a sign-extended 16-bit value")
        phases.append(phase)
    if any(words[16 + 2 * frames:record_bytes(frames) // 4]):
        problems.append("padding after the last entry not zero")
    return Record(lo, hi, frames, eig_bits, phases, problems)


def check_record(record, lo_bound, hi_bound, adapt):
    # the record's own consistency: decision rerun, bounds, zero phases outside the candidate ranks
    problems = list(record.problems)
    if record.frames == 0:
        return problems + ["record with N = 0"]
    decision = decide(record.eig_bits, record.phases, record.frames, lo_bound, hi_bound, adapt)
    if decision != (record.lo, record.hi):
        problems.append(f"record lo, hi = {record.lo}, {record.hi}, decision from its entries {decision}")
    if not lo_bound <= record.lo <= max(lo_bound, adapt.lo_max) or not record.lo < record.hi <= hi_bound:
        problems.append(f"record lo, hi = {record.lo}, {record.hi} outside the bounds")
    for rank, phase in enumerate(record.phases):
        if not lo_bound <= rank <= adapt.lo_max and phase != 0:
            problems.append(f"rank {rank} outside the candidates has phase {phase}")
    return problems


def image_outcome(req_count, pixels, velocity, frames, drop_before=False, gap=False):
    # the velocity outcome of the image buffer, extended by the record behind both images
    outcome = dict(memory.image_outcome(req_count, pixels, velocity, drop_before, gap))
    outcome["record"] = False
    outcome["record_skipped"] = False
    if outcome["kind"] == "dropped":
        return outcome
    end = record_offset(pixels, velocity) + record_bytes(frames)
    if outcome["kind"] == ("both" if velocity else "power") and req_count >= end:
        outcome["record"] = True
        outcome["status"] = (outcome["status"] & ~0xFFFFFF) | (req_count - end)
    else:
        outcome["record_skipped"] = True
        outcome["status"] |= STATUS_RECORD_SKIPPED
    return outcome


# cycles

def pass_cycles(frames, lo_bound, lo_max, latency=0):
    return -(-(lo_max - lo_bound + 1) // 2) * frames + latency


def scan_cycles(frames, latency=0):
    return frames + latency


def pass_requests(frames, lo_bound, lo_max):
    # (rank pair, frame) in request order; a second rank beyond N is not requested
    requests = []
    for first in range(lo_bound, lo_max + 1, 2):
        second = first + 1 if first + 1 < frames else None
        for frame in range(frames):
            requests.append((first, second, frame))
    return requests


# float64 chain

def float64_curve(frames):
    # eigenvalues descending (ties to the lower column) and eigenvectors of the exact Gram matrix
    gram_re, gram_im = svd.gram(frames)
    values, vectors = scipy.linalg.eigh(gram_re.astype(np.float64) + 1j * gram_im.astype(np.float64))
    order = np.argsort(-values, kind="stable")
    return values[order], vectors[:, order]


def float64_phases(vectors, lo_bound, lo_max):
    # phase of r_k in code units, unrounded, from float64 columns; zero outside [LO, LO_MAX]
    frames = vectors.shape[0]
    phases = np.zeros(frames)
    for rank in range(lo_bound, min(lo_max, frames - 1) + 1):
        column = vectors[:, rank]
        r = np.sum(column[1:] * column[:-1].conj())
        phases[rank] = 0.0 if r == 0 else np.angle(r) * PHASE_PI / np.pi
    return phases


UNIT_ROUNDOFF = 2.0 ** -24


def phase_bounds(values, vectors, lo_bound, lo_max, sweeps, offdiag):
    # per candidate rank, the bound in LSB of the record's phase against the float64 phase, or None where the
    # gap or the lag-one product is too small for one; values and vectors from float64_curve
    frames = values.size
    padded = frames + frames % 2
    norm = float(np.max(np.abs(values)))
    eigen_error = 8 * sweeps * padded * UNIT_ROUNDOFF * norm + padded * offdiag
    residual = 16 * sweeps * padded * UNIT_ROUNDOFF * norm + padded * offdiag
    bounds = {}
    for rank in range(lo_bound, min(lo_max, frames - 1) + 1):
        others = np.delete(values, rank)
        gap = float(np.min(np.abs(others - values[rank]))) - 2 * eigen_error if others.size else float("inf")
        column = vectors[:, rank]
        rho = abs(np.sum(column[1:] * column[:-1].conj()))
        if gap <= 0:
            bounds[rank] = None
            continue
        error = np.sqrt(2 * padded) * residual / gap + 8 * sweeps * padded * UNIT_ROUNDOFF
        distance = error + np.sqrt(2 * frames) * 2.0 ** -15
        spread = distance * (2 + distance)
        bounds[rank] = None if spread >= rho else 2 + PHASE_PI / np.pi * np.arcsin(spread / rho)
    return bounds


# accuracy domain of the power image at the chosen cutoffs
RESOLUTION = 2.0 ** -20
IMAGE_NRMSE_DB = -50.0
# the image moves by about 2 sin(theta) from the hi side and 2 sqrt(2) sin(theta) from the lo side
IMAGE_ANGLE_FACTOR = 2 + 2 * np.sqrt(2)


def accuracy_edge(skipped_relative):
    # least relative gap, and least lambda_lo / lambda_0, of the accuracy domain; skipped_relative is
    # JACOBI_THRESHOLD x trace / lambda_0
    residual = UNIT_ROUNDOFF + skipped_relative
    return 2 * RESOLUTION + IMAGE_ANGLE_FACTOR * 10 ** (-IMAGE_NRMSE_DB / 20) * residual


@dataclass
class Domain:
    gap_lo: float
    gap_hi: float
    level_lo: float
    edge: float

    @property
    def margin(self):
        # the smallest of the three figures over the edge; at least 1 inside the domain
        figures = [figure for figure in (self.gap_lo, self.gap_hi, self.level_lo) if figure is not None]
        return min(figures) / self.edge

    @property
    def inside(self):
        return self.margin >= 1.0

    def describe(self):
        def text(figure):
            return "none" if figure is None else f"{figure:.3g}"

        return (f"gaps at lo {text(self.gap_lo)} and hi {text(self.gap_hi)}, lambda_lo {text(self.level_lo)}, "
                f"edge {self.edge:.3g} (of lambda_0), margin {self.margin:.2f}")


def accuracy_domain(values, lo, hi, skipped):
    # relative gaps at lo and hi of the float64 curve (None where the selection has no neighbour on that side);
    # skipped is JACOBI_THRESHOLD x trace
    largest = float(values[0])
    size = values.size
    gap_lo = (values[lo - 1] - values[lo]) / largest if lo > 0 else None
    gap_hi = (values[hi - 1] - values[hi]) / largest if hi < size else None
    return Domain(None if gap_lo is None else float(gap_lo), None if gap_hi is None else float(gap_hi),
                  float(values[lo] / largest), accuracy_edge(skipped / largest))


@dataclass
class Prediction:
    lo: int
    hi: int
    codes: np.ndarray
    phases: np.ndarray
    depth_margin: float
    doppler_margin: float
    floor_margin: float


def predict(frames, lo_bound, hi_bound, adapt):
    # decision on float64 eigenvalues and eigenvectors, with the distance of every deciding test to its threshold
    values, vectors = float64_curve(frames)
    size = values.size
    eig_bits = fp32_bits(values)
    phases = float64_phases(vectors, lo_bound, adapt.lo_max)
    rounded = np.where(phases >= PHASE_PI - 0.5, -PHASE_PI, np.floor(phases + 0.5)).astype(np.int64)
    lo, hi = decide(eig_bits, rounded, size, lo_bound, hi_bound, adapt)

    # exact log2 in code units, so that a margin is measured against the solver's error and not the truncation
    with np.errstate(divide="ignore", invalid="ignore"):
        exact = np.where(values > 0, 16.0 * (np.log2(np.abs(values)) + 127.0), 0.0)
    inf = float("inf")
    depth_margin = doppler_margin = floor_margin = inf
    if adapt.depth or adapt.doppler:
        for rank in range(lo_bound, min(lo, adapt.lo_max) + 1):
            if adapt.depth:
                depth_margin = min(depth_margin, abs(exact[0] - exact[rank] - adapt.clutter_depth))
            if adapt.doppler:
                doppler_margin = min(doppler_margin, abs(abs(phases[rank]) - adapt.doppler_threshold))
    if adapt.floor:
        floor = max(exact[-1], exact[0] - adapt.floor_depth)
        for rank in range(lo + 1, min(hi + 1, hi_bound)):
            floor_margin = min(floor_margin, abs(exact[rank] - floor - adapt.noise_margin))
    return Prediction(lo, hi, log2_code(eig_bits), phases, depth_margin, doppler_margin, floor_margin)


def scene(pixels, frames, rng, clutter_rank=2, clutter_step=0.004, clutter_rms=3000.0, blood_db=50.0,
          blood_rank=4, noise_db=10.0, clutter_spread_db=6.0):
    # clutter of known rank drifting slowly, blood tones of known rank, white noise below the blood;
    # returns (N, P, 2) integer frames
    time = np.arange(frames)
    clutter = np.zeros((pixels, frames), dtype=np.complex128)
    drift = np.exp(2j * np.pi * clutter_step * time)
    for rank in range(clutter_rank):
        # slow cosine envelopes keep the clutter ranks apart even on short ensembles
        spatial = rng.standard_normal(pixels) + 1j * rng.standard_normal(pixels)
        amplitude = 10.0 ** (-clutter_spread_db * rank / 20.0)
        envelope = np.cos(np.pi * rank * (time + 0.5) / frames) * np.sqrt(2.0 if rank else 1.0)
        clutter += amplitude * spatial[:, None] * (envelope * drift)[None, :]
    clutter *= clutter_rms / np.sqrt(np.mean(np.abs(clutter) ** 2))

    blood = np.zeros_like(clutter)
    doppler = np.linspace(0.12, 0.42, blood_rank) * rng.choice([-1, 1], size=blood_rank)
    for rank in range(blood_rank):
        spatial = rng.standard_normal(pixels) + 1j * rng.standard_normal(pixels)
        amplitude = 10.0 ** (-2.0 * rank / 20.0)
        blood += amplitude * spatial[:, None] * np.exp(2j * np.pi * doppler[rank] * time)[None, :]
    blood_level = clutter_rms * 10.0 ** (-blood_db / 20.0)
    if blood_rank:
        blood *= blood_level / np.sqrt(np.mean(np.abs(blood) ** 2))

    sigma = blood_level * 10.0 ** (-noise_db / 20.0) / np.sqrt(2.0)
    total = clutter + blood + sigma * (rng.standard_normal(clutter.shape) + 1j * rng.standard_normal(clutter.shape))
    real = np.clip(np.round(total.real), -32768, 32767).astype(np.int64)
    imag = np.clip(np.round(total.imag), -32768, 32767).astype(np.int64)
    return np.stack([real.T, imag.T], axis=-1)


def solver_scatter(values, rng, resolution=2.0 ** -20):
    # eigenvalues as an FP32 solver may return them: errors of about resolution x lambda_0, so that the
    # smallest scatter around zero
    values = np.asarray(values, dtype=np.float64)
    noisy = values + rng.standard_normal(values.size) * resolution * values[0]
    return np.sort(noisy)[::-1]

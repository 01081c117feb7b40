import math
import struct
from dataclasses import dataclass, field

import numpy as np

# save area layout
HEADER_BYTES = 256
BLOCK_BYTES = 32
BEAT_BYTES = 64
CHUNK_BYTES = 256
BLOCKS_PER_CHUNK = CHUNK_BYTES // BLOCK_BYTES
HEADER_WORDS = ("CONTEXT", "ENSEMBLE", "FRAMES", "SWEEPS", "TRACE", "SKIP_LEVEL", "STOP_LEVEL", "STEPS", "SKIPS",
                "EQUAL")
CHECKED_WORDS = ("CONTEXT", "ENSEMBLE", "FRAMES", "SWEEPS")

# bus classes and kill events
SAVE_CLASS = 6
RESTORE_CLASS = 7
EVENT_SAVE_WRITE = 0x07
EVENT_RESTORE_READ = 0x08
EVENT_SAVE_WINDOW = 0x09
EVENT_RESTORE_WINDOW = 0x0A
EVENT_SAVE_HEADER = 0x0B

# scheduler figures
SAVE_WRITES_MIN = 2
HOLD_LIMIT = 256
SELECT_CYCLES = 16
DECISION_AGE = 8
STRIDE_ONE = 65536
READ_LIMIT_MAX = 16
REFUSE_SAVE = 1 << 9


# save image

def padded(frames):
    return frames + frames % 2


def half(frames):
    return padded(frames) // 2


def a_blocks(frames):
    count = half(frames)
    return count * (count + 1) // 2


def v_blocks(frames):
    return half(frames) ** 2


def store_blocks(frames):
    return a_blocks(frames) + v_blocks(frames)


def save_chunks(frames):
    return -(-store_blocks(frames) // BLOCKS_PER_CHUNK) + 1


def save_bytes(frames):
    return CHUNK_BYTES * save_chunks(frames)


def save_beats(frames):
    return save_bytes(frames) // BEAT_BYTES


def image_bytes_unpadded(frames):
    return HEADER_BYTES + BLOCK_BYTES * store_blocks(frames)


def block_order(frames):
    count = half(frames)
    order = [("A", a, b) for a in range(count) for b in range(a, count)]
    order += [("V", a, b) for a in range(count) for b in range(count)]
    return order


def store_position(sweeps, index, frames):
    # each sweep reverses the index order of the padded store
    return padded(frames) - 1 - index if sweeps % 2 else index


@dataclass
class Header:
    context: int = 0
    ensemble: int = 0
    frames: int = 0
    sweeps: int = 0
    trace: int = 0
    skip_level: int = 0
    stop_level: int = 0
    steps: int = 0
    skips: int = 0
    equal: int = 0
    unused_nonzero: list = field(default_factory=list)

    def words(self):
        return [self.context & 7, self.ensemble, self.frames, self.sweeps, self.trace, self.skip_level,
                self.stop_level, self.steps, self.skips, self.equal]

    def to_bytes(self):
        data = bytearray(HEADER_BYTES)
        struct.pack_into("<10I", data, 0, *[word & 0xFFFFFFFF for word in self.words()])
        return bytes(data)

    @classmethod
    def from_bytes(cls, data):
        words = struct.unpack_from(f"<{HEADER_BYTES // 4}I", data, 0)
        header = cls(*words[:len(HEADER_WORDS)])
        header.unused_nonzero = [4 * k for k in range(len(HEADER_WORDS), HEADER_BYTES // 4) if words[k]]
        return header

    def checked(self):
        return dict(zip(CHECKED_WORDS, self.words()[:len(CHECKED_WORDS)]))


def entry_bits(value):
    # complex64 entry as (real bits, imaginary bits)
    pair = np.array([value.real, value.imag], dtype=np.float32).view(np.uint32)
    return int(pair[0]), int(pair[1])


def pack_block(store, a, b, lower_zero=False):
    data = bytearray(BLOCK_BYTES)
    for r in (0, 1):
        for s in (0, 1):
            if lower_zero and r == 1 and s == 0:
                continue
            re_bits, im_bits = store[2 * a + r, 2 * b + s]
            struct.pack_into("<II", data, 8 * (2 * r + s), int(re_bits), int(im_bits))
    return bytes(data)


def build_image(header, a_store, v_store):
    """Save image from the stores by position, each (N', N', 2) FP32 bit pairs."""
    frames = header.frames
    body = bytearray(header.to_bytes())
    for kind, a, b in block_order(frames):
        store = a_store if kind == "A" else v_store
        body += pack_block(store, a, b, lower_zero=(kind == "A" and a == b))
    body += bytes(save_bytes(frames) - len(body))
    return bytes(body)


@dataclass
class SaveImage:
    header: Header
    a_store: np.ndarray
    v_store: np.ndarray
    problems: list

    def a_matrix(self):
        # Hermitian A by position from its upper blocks
        upper = fp32_complex(self.a_store)
        size = upper.shape[0]
        full = np.triu(upper)
        full = full + np.conj(np.triu(full, 1)).T
        full[np.diag_indices(size)] = full.diagonal().real
        return full

    def v_matrix(self):
        return fp32_complex(self.v_store)


def fp32_complex(store):
    values = store.astype(np.uint32).view(np.float32).astype(np.float64)
    return values[..., 0] + 1j * values[..., 1]


def parse_image(data, frames):
    """Header, stores and the layout problems of a save image of N frames."""
    problems = []
    if len(data) != save_bytes(frames):
        problems.append(f"save image of {len(data)} bytes, the save area of N = {frames} is {save_bytes(frames)}")
        data = bytes(data) + bytes(max(0, save_bytes(frames) - len(data)))
    header = Header.from_bytes(data)
    if header.unused_nonzero:
        problems.append(f"header words at offsets {header.unused_nonzero} are not zero")
    size = padded(frames)
    a_store = np.zeros((size, size, 2), dtype=np.uint32)
    v_store = np.zeros((size, size, 2), dtype=np.uint32)
    offset = HEADER_BYTES
    for kind, a, b in block_order(frames):
        block = data[offset:offset + BLOCK_BYTES]
        store = a_store if kind == "A" else v_store
        for r in (0, 1):
            for s in (0, 1):
                re_bits, im_bits = struct.unpack_from("<II", block, 8 * (2 * r + s))
                if kind == "A" and a == b and r == 1 and s == 0:
                    if re_bits or im_bits:
                        problems.append(f"lower quarter of diagonal block ({a}, {a}) of A is not zero")
                    continue
                store[2 * a + r, 2 * b + s] = (re_bits, im_bits)
        offset += BLOCK_BYTES
    if any(data[offset:]):
        problems.append(f"padding after byte {offset} of the save image is not zero")
    return SaveImage(header, a_store, v_store, problems)


# exact header values

def fp32_round(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def fp32_value(bits):
    return float(np.array([bits & 0xFFFFFFFF], dtype=np.uint32).view(np.float32)[0])


def fp32_flush(bits):
    return bits & 0x80000000 if (bits >> 23) & 0xFF == 0 else bits


def fp32_multiply(a_bits, b_bits):
    # one rounding to nearest even, subnormal operands and results flushed to zero
    a = fp32_value(fp32_flush(a_bits))
    b = fp32_value(fp32_flush(b_bits))
    exact = a * b
    if math.isnan(exact):
        return 0x7FC00000
    if exact != 0.0 and abs(exact) < 2.0 ** -126:
        return 0x80000000 if exact < 0 else 0
    with np.errstate(over="ignore"):
        return fp32_round(exact)


def int_to_fp32(value):
    # exact integer to FP32 with one rounding to nearest even
    sign = 0x80000000 if value < 0 else 0
    magnitude = abs(value)
    if magnitude == 0:
        return 0
    shift = magnitude.bit_length() - 24
    if shift > 0:
        kept = magnitude >> shift
        rest = magnitude - (kept << shift)
        halfway = 1 << (shift - 1)
        if rest > halfway or (rest == halfway and kept & 1):
            kept += 1
        if kept >> 24:
            kept >>= 1
            shift += 1
    else:
        kept = magnitude << -shift
    exponent = shift + 23 + 127
    return sign | (exponent << 23) | (kept & 0x7FFFFF)


def trace_bits(gram_re, frames=None):
    # the exact integer sum of the diagonal, rounded once
    frames = gram_re.shape[0] if frames is None else frames
    return int_to_fp32(sum(int(gram_re[i, i]) for i in range(frames)))


def converted_gram(gram_re, gram_im, frames):
    # FP32 conversion of the Gram store with the imaginary diagonal cleared, padded to N'
    size = padded(frames)
    matrix = np.zeros((size, size), dtype=np.complex128)
    real = gram_re.astype(np.float64).astype(np.float32).astype(np.float64)
    imag = gram_im.astype(np.float64).astype(np.float32).astype(np.float64)
    matrix[:frames, :frames] = real + 1j * imag
    matrix[np.diag_indices(frames)] = real.diagonal()
    return matrix


def pairs_per_sweep(frames):
    size = padded(frames)
    return size * (size - 1) // 2


def expected_header(ctx, first_frame, frames, sweeps, gram_re, threshold_bits, tolerance_bits):
    trace = trace_bits(gram_re)
    return Header(context=ctx & 7, ensemble=first_frame, frames=frames, sweeps=sweeps, trace=trace,
                  skip_level=fp32_multiply(threshold_bits, trace), stop_level=fp32_multiply(tolerance_bits, trace),
                  steps=sweeps * padded(frames))


def check_header(header, expected):
    problems = []
    for name in ("context", "ensemble", "frames", "sweeps", "trace", "skip_level", "stop_level", "steps"):
        seen, want = getattr(header, name), getattr(expected, name)
        if seen != want:
            problems.append(f"header {name.upper()} {seen:#x}, expected {want:#x}")
    bound = expected.sweeps * pairs_per_sweep(expected.frames)
    for name in ("skips", "equal"):
        if getattr(header, name) > bound:
            problems.append(f"header {name.upper()} {getattr(header, name)} above the {bound} pairs of "
                            f"{expected.sweeps} sweeps")
    return problems


# store consistency, float64 against the converted Gram matrix

UNIT_ROUNDOFF = 2.0 ** -24
SWEEP_FACTOR = 8.0


def check_store(image, gram_re, gram_im, frames):
    """The solver's state by position must satisfy A = V^H G V with V unitary to within roundoff."""
    problems = []
    matrix = converted_gram(gram_re, gram_im, frames)
    a_matrix = image.a_matrix()
    v_matrix = image.v_matrix()
    size = padded(frames)
    sweeps = max(1, image.header.sweeps)
    roundoff = SWEEP_FACTOR * sweeps * size * UNIT_ROUNDOFF
    norm = float(np.linalg.norm(matrix, 2)) or 1.0
    orthogonality = float(np.abs(v_matrix.conj().T @ v_matrix - np.eye(size)).max())
    if orthogonality > roundoff:
        problems.append(f"V of the save image is not unitary: {orthogonality:.3g} above {roundoff:.3g}")
    residual = float(np.abs(v_matrix.conj().T @ matrix @ v_matrix - a_matrix).max())
    if residual > 2 * roundoff * norm:
        problems.append(f"A of the save image differs from V^H G V by {residual:.3g}, above "
                        f"{2 * roundoff * norm:.3g}")
    trace = float(np.real(np.trace(matrix)))
    trace_error = abs(float(np.real(np.trace(a_matrix))) - trace)
    if trace_error > roundoff * abs(trace) + 1e-30:
        problems.append(f"trace of A moved by {trace_error:.3g} from {trace:.6g}")
    if frames % 2:
        pad = store_position(image.header.sweeps, frames, frames)
        if np.any(a_matrix[pad, :]) or np.any(a_matrix[:, pad]):
            problems.append(f"padded index at position {pad} of A is not zero")
    return problems


# run check

def refuse_save(preemptible, save_base, frames, window_base, window_limit, writes):
    """REFUSE_CAUSE.SAVE of a run set."""
    if not preemptible:
        return False
    end = save_base + save_bytes(frames)
    return save_base % CHUNK_BYTES != 0 or not window_base <= save_base or end > window_limit \
        or writes < SAVE_WRITES_MIN


# decision and selection

def stride(weight):
    divisor = weight or 1
    return (STRIDE_ONE + divisor // 2) // divisor


def charge(cycles, weight):
    return cycles * stride(weight)


@dataclass
class Suspended:
    first_frame: int
    sweeps: int
    answered: bool = False


@dataclass
class ContextState:
    ctx: int
    weight: int = 1
    virtual: int = 0
    ready: int = 0
    run: bool = True
    dead: bool = False
    stopping: bool = False
    settled: bool = True
    preemptible: bool = False
    suspended: Suspended = None

    def resumable(self):
        return self.suspended is not None and self.suspended.answered

    def selectable(self):
        if not self.run or self.dead or self.stopping or not self.settled:
            return False
        if self.suspended is not None:
            return self.suspended.answered
        return self.ready > 0

    def backlogged(self, running=False):
        return self.run and not self.dead and (self.ready > 0 or running or self.suspended is not None)


def is_preemption_point(sweeps_done, sweep_limit, stopped):
    return not stopped and sweeps_done < max(1, sweep_limit)


def decide(running, charge_so_far, contexts, enable, slack, cut=False, sweeps_done=1, sweep_limit=2,
           stopped=False):
    """Outcome at the end of a sweep of the running context's job: preempted, or the reason it was not."""
    if not is_preemption_point(sweeps_done, sweep_limit, stopped):
        return "last_sweep"
    if not enable or not running.preemptible:
        return "disabled"
    if cut:
        return "cut"
    level = running.virtual + charge_so_far
    others = [c for c in contexts if c.ctx != running.ctx and c.selectable()]
    if not others:
        return "none_selectable"
    if any(c.virtual + slack * stride(running.weight) < level for c in others):
        return "preempted"
    return "slack"


def select(contexts):
    """Context to start or resume when the engine is free, least virtual time, ties to the lower number."""
    candidates = [c for c in contexts if c.selectable()]
    if not candidates:
        return None, None
    chosen = min(candidates, key=lambda c: (c.virtual, c.ctx))
    return chosen, ("resume" if chosen.suspended is not None else "start")


def lift(joining, contexts):
    """Virtual time of a context that becomes backlogged: raised to the least of the other backlogged ones."""
    others = [c.virtual for c in contexts if c.ctx != joining.ctx and c.backlogged()]
    return max(joining.virtual, min(others)) if others else joining.virtual


@dataclass
class JobAccount:
    """Cycles of one job by segment; the charge up to each hand-over is applied there, the rest at the end."""
    weight: int
    segments: list = field(default_factory=list)

    def suspend(self, cycles):
        self.segments.append(("suspend", cycles))
        return charge(cycles, self.weight)

    def finish(self, cycles):
        self.segments.append(("end", cycles))
        return charge(cycles, self.weight)

    def engine_cycles(self):
        return sum(cycles for _, cycles in self.segments)

    def total_charge(self):
        return sum(charge(cycles, self.weight) for _, cycles in self.segments)


# timing

def effective_limit(value, most=None):
    value = max(1, value)
    return min(value, most) if most else value


def save_cycles_max(frames, writes, latency):
    """Preemption point to hand-over, with no other context on the bus."""
    writes = effective_limit(writes)
    return save_beats(frames) * max(1.0, (latency + 4) / (4 * writes)) + 2 * latency + 64


def restore_cycles_max(frames, reads, latency):
    """Selection to the first step of the next sweep, with no other context on the bus."""
    reads = effective_limit(reads, READ_LIMIT_MAX)
    transfer = save_beats(frames) * max(1.0, (latency + 4) / (4 * reads)) + latency
    return max(transfer, store_blocks(frames)) + 2 * latency + 128


def restore_cycles_min(frames):
    return v_blocks(frames)


def wait_bound(first, sweep, save, last, preemption_points=True, whole_job=None):
    """T_wait of a context that lies more than the slack behind the running one."""
    if not preemption_points:
        return whole_job + SELECT_CYCLES
    return max(first, sweep + save, last) + SELECT_CYCLES


# stream hold limit of a save

def save_hold_waits(frames, writes, latency, intake_cycles_per_beat=1):
    """Counted waits of each burst of a save that waits only for its own earlier bursts under the write limit.

    A burst is at the intake once its four beats have arrived behind the burst before it, one beat per cycle,
    and issues when fewer than WRITES bursts are open; each burst is answered latency cycles after its issue. Returns the per-burst waits, which the design counts each
    on its own, so that their maximum is the figure compared with the hold limit, and their sum, which a count
    over the whole save would reach.
    """
    writes = effective_limit(writes)
    bursts = save_chunks(frames)
    answers = []
    waits = []
    clock = 0
    for number in range(bursts):
        at_intake = max(clock, (number + 1) * 4 * intake_cycles_per_beat) if number else 4 * intake_cycles_per_beat
        issue = at_intake
        if len(answers) >= writes:
            issue = max(issue, answers[-writes])
        waits.append(issue - at_intake)
        answers.append(issue + latency)
        clock = issue + 4 * intake_cycles_per_beat
    return waits


def save_cut(frames, writes, latency, per_burst=True):
    waits = save_hold_waits(frames, writes, latency)
    counted = max(waits) if per_burst else sum(waits)
    return counted >= HOLD_LIMIT

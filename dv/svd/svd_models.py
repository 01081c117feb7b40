import numpy as np
from ysr_model.preempt import save_chunks, store_blocks  # noqa: F401

TILE_PIXELS = 64
BEAT_PIXELS = 16
TILE_BEATS = 4
GRAM_BITS = 48
COEF_BITS = 24
FLUSHED_TAG = None


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pack_pair(re, im, bits):
    mask = (1 << bits) - 1
    return ((im & mask) << bits) | (re & mask)


def unpack_pair(value, bits):
    return signed(value, bits), signed(value >> bits, bits)


def pack_pixels(pixels):
    # pixels: array (n, 2) of I, Q; pixel k in bits 32k+31:32k, I low
    word = 0
    for k, (i, q) in enumerate(pixels):
        word |= ((int(i) & 0xFFFF) | ((int(q) & 0xFFFF) << 16)) << (32 * k)
    return word


def tile_req_fields(value):
    return dict(tile=value & 0x1FF, row=(value >> 9) & 0xFF, ring_index=(value >> 17) & 0x1FF,
                tag=(value >> 26) & 0xF, ctx=(value >> 30) & 0x7, restore=(value >> 33) & 1)


def tile_rsp_value(tag, row, beat, flushed, data):
    return (tag << 523) | (row << 515) | (beat << 513) | (int(flushed) << 512) | data


class TilePort:
    """DMA tile port: random ready, random latency, four beats per request, in order within a context."""

    def __init__(self, dut, rng, ready_rate=0.7, latency=(4, 40), beat_rate=0.8, max_frames=32):
        self.dut = dut
        self.max_frames = max_frames
        # save areas by context: a list of 256-byte chunks as integers, byte 0 in the low bits
        self.save_areas = {}
        # restore reads answered with an error, by context and chunk, and what the DMA does then
        self.read_errors = set()
        self.on_read_error = None
        self.rng = rng
        self.ready_rate = ready_rate
        self.latency = latency
        self.beat_rate = beat_rate
        self.frames = {}
        self.queues = {}
        self.ready = 0
        self.accepted = []
        self.extra = []
        self.flush_ctx = set()
        self.returned = 0
        self.current = None
        self.driven_valid = None

    @property
    def queue(self):
        return [item for queue in self.queues.values() for item in queue]

    def frame_tile(self, ctx, ring_index, tile):
        frame = self.frames[(ctx, ring_index)]
        return frame[tile * TILE_PIXELS:(tile + 1) * TILE_PIXELS]

    def delay(self, ctx, cycles):
        # a late bus: everything outstanding for the context comes back much later
        for item in self.queues.get(ctx, []):
            item["due"] += cycles

    def drive(self, cycle):
        self.ready = int(self.rng.random() < self.ready_rate)
        self.dut.tile_req_ready.value = self.ready
        beat = None
        if self.extra and self.extra[0][0] <= cycle:
            beat = self.extra.pop(0)[1]
        else:
            # a burst is not interleaved with another context's
            if self.current is None:
                due = [ctx for ctx, queue in self.queues.items() if queue and queue[0]["due"] <= cycle]
                if due:
                    self.current = self.rng.choice(due)
            if self.current is not None and self.rng.random() < self.beat_rate:
                head = self.queues[self.current][0]
                index = head["next"]
                if head["flushed"] or head["ctx"] in self.flush_ctx:
                    beat = tile_rsp_value(head["tag"], head["row"], index, True, 0)
                elif head["restore"] and (head["ctx"], head["tile"] * self.max_frames + head["row"]) in self.read_errors:
                    self.read_errors.discard((head["ctx"], head["tile"] * self.max_frames + head["row"]))
                    self.on_read_error(head["ctx"])
                    beat = tile_rsp_value(head["tag"], head["row"], index, True, 0)
                elif head["restore"]:
                    chunk = self.save_areas[head["ctx"]][head["tile"] * self.max_frames + head["row"]]
                    data = (chunk >> (512 * index)) & ((1 << 512) - 1)
                    beat = tile_rsp_value(head["tag"], head["row"], index, False, data)
                else:
                    pixels = self.frame_tile(head["ctx"], head["ring_index"], head["tile"])
                    data = pack_pixels(pixels[index * BEAT_PIXELS:(index + 1) * BEAT_PIXELS])
                    beat = tile_rsp_value(head["tag"], head["row"], index, False, data)
                head["next"] += 1
                if head["next"] == TILE_BEATS:
                    self.queues[self.current].pop(0)
                    self.returned += 1
                    self.current = None
        valid = int(beat is not None)
        if valid or self.driven_valid != 0:
            self.dut.tile_rsp_valid.value = valid
            self.dut.tile_rsp.value = beat if beat is not None else 0
            self.driven_valid = valid

    def sample(self, cycle):
        if self.ready and int(self.dut.tile_req_valid.value):
            fields = tile_req_fields(int(self.dut.tile_req.value))
            fields.update(due=cycle + self.rng.randint(*self.latency), next=0, flushed=False)
            self.queues.setdefault(fields["ctx"], []).append(fields)
            self.accepted.append(dict(fields))

    def outstanding(self, ctx=None):
        if ctx is None:
            return sum(len(queue) for queue in self.queues.values())
        return len(self.queues.get(ctx, []))


def ensemble_tiles(frames, tiles):
    # frames: list of arrays (P, 2); returns X[p, t] complex int array padded to tiles*64
    count = len(frames)
    pixels = tiles * TILE_PIXELS
    matrix = np.zeros((pixels, count), dtype=np.complex128)
    for t, frame in enumerate(frames):
        matrix[:len(frame), t] = frame[:, 0] + 1j * frame[:, 1]
    return matrix


def gram_exact(frames):
    # independent integer Gram: G[i][j] = sum_p conj(X[p,i]) X[p,j]
    stack = np.stack(frames).astype(np.int64)
    real = stack[:, :, 0]
    imag = stack[:, :, 1]
    gram_re = real @ real.T + imag @ imag.T
    gram_im = real @ imag.T - imag @ real.T
    return gram_re, gram_im


def nrmse_db(measured, reference):
    measured = np.asarray(measured, dtype=np.float64)
    reference = np.asarray(reference, dtype=np.float64)
    error = np.linalg.norm(measured - reference)
    scale = np.linalg.norm(reference)
    if scale == 0.0:
        return float("-inf") if error == 0.0 else float("inf")
    if error == 0.0:
        return float("-inf")
    return float(20.0 * np.log10(error / scale))


SAVE_HEADER_WORDS = ("context", "ensemble", "frames", "sweeps", "trace", "skip_level", "stop_level", "steps", "skips",
                     "equal")


def save_block_beats(frames):
    # two 32-byte blocks a beat
    return (store_blocks(frames) + 1) // 2


def save_header(fields):
    # first beat of a save image: 32-bit little-endian words, unlisted words zero
    word = 0
    for index, name in enumerate(SAVE_HEADER_WORDS):
        word |= (fields.get(name, 0) & 0xFFFFFFFF) << (32 * index)
    return word


def save_image(fields, block_beats):
    # beats of a save image: the header, three zero beats, the block beats, zero beats to a multiple of four
    beats = [save_header(fields), 0, 0, 0] + list(block_beats)
    beats += [0] * (-len(beats) % 4)
    return beats


def solver_state_value(state):
    # solver_state_t packed from sweeps (high) to equal (low)
    value = state["sweeps"] & 0x1F
    for name in ("trace", "skip_level", "stop_level", "steps", "skips", "equal"):
        value = (value << 32) | (state[name] & 0xFFFFFFFF)
    return value


def solver_state_fields(value):
    fields = {}
    for name in ("equal", "skips", "steps", "stop_level", "skip_level", "trace"):
        fields[name] = value & 0xFFFFFFFF
        value >>= 32
    fields["sweeps"] = value & 0x1F
    return fields

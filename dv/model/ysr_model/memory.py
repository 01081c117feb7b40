from dataclasses import dataclass

import numpy as np

TILE_BYTES = 256
TILE_PIXELS = 64
BEAT_BYTES = 64
BEAT_PIXELS = 16
DESCRIPTOR_BYTES = 16
MAX_BLOCK = 8
IRQ_BIT = 28
STATUS_COMPLETE = 1 << 24
STATUS_DROP_BEFORE = 1 << 25
STATUS_GAP = 1 << 26
STATUS_VELOCITY_SKIPPED = 1 << 27


def padded_pixels(pixels):
    return -(-pixels // TILE_PIXELS) * TILE_PIXELS


def frame_bytes(pixels):
    return -(-4 * pixels // TILE_BYTES) * TILE_BYTES


image_bytes = frame_bytes


# frames and images

def pack_frame(frame):
    frame = np.asarray(frame, dtype=np.int64)
    words = (frame[:, 0] & 0xFFFF) | ((frame[:, 1] & 0xFFFF) << 16)
    padded = np.zeros(padded_pixels(frame.shape[0]), dtype="<u4")
    padded[:frame.shape[0]] = words
    return padded.tobytes()


def unpack_frame(data, pixels):
    words = np.frombuffer(bytes(data[:4 * pixels]), dtype="<u4").astype(np.int64)
    real = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    imag = ((words >> 16) ^ 0x8000) - 0x8000
    return np.stack([real, imag], axis=-1)


def frame_padding_clear(data, pixels):
    return not any(bytes(data[4 * pixels:frame_bytes(pixels)]))


def frame_beats(frame):
    data = pack_frame(frame)
    return [int.from_bytes(data[offset:offset + BEAT_BYTES], "little") for offset in range(0, len(data), BEAT_BYTES)]


def pack_image(power):
    values = np.asarray(power, dtype=np.float32)
    padded = np.zeros(padded_pixels(values.shape[0]), dtype="<f4")
    padded[:values.shape[0]] = values
    return padded.tobytes()


def unpack_image(data, pixels):
    return np.frombuffer(bytes(data[:4 * pixels]), dtype="<f4").astype(np.float32)


# descriptors

@dataclass
class Descriptor:
    req_count: int
    address: int
    irq: bool = False
    branch: int = 0
    status: int = 0

    def words(self):
        return [(self.req_count & 0xFFFFFF) | (int(self.irq) << IRQ_BIT), self.address & 0xFFFFFFFF,
                self.branch & 0xFFFFFFFF, self.status & 0xFFFFFFFF]

    def to_bytes(self):
        return b"".join(word.to_bytes(4, "little") for word in self.words())

    @classmethod
    def from_bytes(cls, data):
        w0, w1, w2, w3 = (int.from_bytes(data[4 * k:4 * k + 4], "little") for k in range(4))
        return cls(req_count=w0 & 0xFFFFFF, address=w1, irq=bool(w0 >> IRQ_BIT & 1), branch=w2, status=w3)


@dataclass
class Status:
    res_count: int
    complete: bool
    drop_before: bool
    gap: bool
    reserved: int
    velocity_skipped: bool = False


def parse_status(word):
    # reserved keeps bits 31:27, so bit 27 counts as reserved wherever velocity is off
    return Status(res_count=word & 0xFFFFFF, complete=bool(word & STATUS_COMPLETE),
                  drop_before=bool(word & STATUS_DROP_BEFORE), gap=bool(word & STATUS_GAP),
                  reserved=word >> 27, velocity_skipped=bool(word & STATUS_VELOCITY_SKIPPED))


def branch_word(block_address, z):
    if block_address & 15:
        raise ValueError("descriptor block must be 16-byte aligned")
    if not 0 <= z <= MAX_BLOCK:
        raise ValueError("Z outside 0..8")
    return (block_address & ~15 & 0xFFFFFFFF) | z


command_pointer = branch_word


def split_command_pointer(value):
    return value & ~15 & 0xFFFFFFFF, value & 15


@dataclass
class Buffer:
    address: int
    req_count: int
    irq: bool = False


@dataclass
class Program:
    command_pointer: int
    blocks: list
    image: dict

    def descriptor_addresses(self):
        return [address + DESCRIPTOR_BYTES * k for address, count in self.blocks for k in range(count)]

    def buffer_address(self, index):
        return self.descriptor_addresses()[index]

    def last_branch_address(self):
        address, count = self.blocks[-1]
        return address + DESCRIPTOR_BYTES * (count - 1) + 8

    def writes(self):
        return sorted(self.image.items())


def build_program(buffers, block_addresses, block_sizes):
    # buffers fill the blocks in order; the last descriptor of each block branches to the next block
    if sum(block_sizes) != len(buffers):
        raise ValueError("block sizes must add up to the buffer count")
    image = {}
    cursor = 0
    for number, (address, size) in enumerate(zip(block_addresses, block_sizes)):
        if not 1 <= size <= MAX_BLOCK:
            raise ValueError("block of 1..8 descriptors")
        for k in range(size):
            buffer = buffers[cursor + k]
            if buffer.address % TILE_BYTES or buffer.req_count % TILE_BYTES:
                raise ValueError("buffer address and size must be multiples of 256")
            branch = 0
            if k == size - 1 and number + 1 < len(block_addresses):
                branch = branch_word(block_addresses[number + 1], block_sizes[number + 1])
            descriptor = Descriptor(buffer.req_count, buffer.address, buffer.irq, branch)
            image[address + DESCRIPTOR_BYTES * k] = descriptor.to_bytes()
        cursor += size
    return Program(branch_word(block_addresses[0], block_sizes[0]), list(zip(block_addresses, block_sizes)), image)


def ring_buffers(data_base, pixels, buffer_count, frames_per_buffer, irq=False):
    size = frame_bytes(pixels) * frames_per_buffer
    return [Buffer(data_base + k * size, size, irq) for k in range(buffer_count)]


def image_buffers(data_base, pixels, buffer_count, irq=True, spare_bytes=0):
    size = image_bytes(pixels) + spare_bytes
    return [Buffer(data_base + k * size, size, irq) for k in range(buffer_count)]


def block_split(count, block_size):
    sizes = [block_size] * (count // block_size)
    if count % block_size:
        sizes.append(count % block_size)
    return sizes


def append_block(program, block_address, buffers):
    # a new last block, linked from the branch word of the old last block (software then writes wake)
    extra = build_program(buffers, [block_address], [len(buffers)])
    old_address, old_count = program.blocks[-1]
    link_address = old_address + DESCRIPTOR_BYTES * (old_count - 1)
    link = Descriptor.from_bytes(program.image[link_address])
    link.branch = branch_word(block_address, len(buffers))
    program.image[link_address] = link.to_bytes()
    program.image.update(extra.image)
    program.blocks.append((block_address, len(buffers)))
    return link_address + 8, link.branch


# ring placement

def frame_address(buffers, frames_per_buffer, pixels, number):
    buffer, slot = divmod(number, frames_per_buffer)
    if buffer >= len(buffers):
        return None
    return buffers[buffer].address + slot * frame_bytes(pixels)


def in_window(address, length, base, limit):
    return base <= address and address + length <= limit


# velocity image

def velocity_bytes(pixels):
    return TILE_BYTES * -(-pixels // (2 * TILE_PIXELS))


def pack_velocity(codes):
    values = np.asarray(codes, dtype=np.int64) & 0xFFFF
    padded = np.zeros(velocity_bytes(values.shape[0]) // 2, dtype="<u2")
    padded[:values.shape[0]] = values
    return padded.tobytes()


def unpack_velocity(data, pixels):
    return np.frombuffer(bytes(data[:2 * pixels]), dtype="<i2").astype(np.int64)


def image_outcome(req_count, pixels, velocity, drop_before=False, gap=False):
    # what an image buffer receives: "both", "power" (velocity skipped) or "dropped", with its status word
    power = image_bytes(pixels)
    flags = STATUS_DROP_BEFORE * drop_before | STATUS_GAP * gap
    if req_count < power:
        return dict(kind="dropped", status=req_count, skipped=False)
    if not velocity:
        return dict(kind="power", status=(req_count - power) | STATUS_COMPLETE | flags, skipped=False)
    needed = power + velocity_bytes(pixels)
    if req_count >= needed:
        return dict(kind="both", status=(req_count - needed) | STATUS_COMPLETE | flags, skipped=False)
    return dict(kind="power", status=(req_count - power) | STATUS_COMPLETE | STATUS_VELOCITY_SKIPPED | flags,
                skipped=True)


# filtered ensemble blocks

def block_bytes(frames):
    return frames * TILE_BYTES


def filtered_blocks(samples):
    # (P, N, 2) samples to one (64, N, 2) block per tile, pixels past P zero
    samples = np.asarray(samples, dtype=np.int64)
    padded = np.zeros((padded_pixels(samples.shape[0]),) + samples.shape[1:], dtype=np.int64)
    padded[:samples.shape[0]] = samples
    return [padded[start:start + TILE_PIXELS] for start in range(0, padded.shape[0], TILE_PIXELS)]


def pack_block(block):
    # frames 0 to N-1 in order, each the tile's 64 pixels, in-phase in the low half
    block = np.asarray(block, dtype=np.int64)
    words = (block[..., 0] & 0xFFFF) | ((block[..., 1] & 0xFFFF) << 16)
    return np.ascontiguousarray(words.T).astype("<u4").tobytes()


def unpack_block(data, frames):
    words = np.frombuffer(bytes(data[:block_bytes(frames)]), dtype="<u4").astype(np.int64)
    words = words.reshape(frames, TILE_PIXELS).T
    real = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    imag = ((words >> 16) ^ 0x8000) - 0x8000
    return np.stack([real, imag], axis=-1)


@dataclass
class Placement:
    job: int
    tile: int
    buffer: int
    offset: int


class FilteredProgram:
    # buffer-fill placement of filtered blocks, with statuses, drops, counts and causes as host software sees
    # them; buffers are numbered in program order, and the program ends after the last one
    def __init__(self, buffers):
        self.buffers = list(buffers)
        self.restart()
        self.blocks_written = 0
        self.blocks_dropped = 0
        self.filter_done = 0
        self.block_dropped_cause = False

    def restart(self):
        self.next = 0
        self.pending = []
        self.drop_before = False
        self.jobs = 0
        self.placements = []
        self.statuses = {}

    def append(self, buffers, dropping=False):
        # a new block and a wake; while a job drops its blocks the new buffers wait for the next job
        if dropping:
            self.pending.extend(buffers)
        else:
            self.buffers.extend(buffers)

    def _retire(self, index, used):
        buffer = self.buffers[index]
        word = buffer.req_count - used
        if used:
            word |= STATUS_COMPLETE
        if self.drop_before:
            word |= STATUS_DROP_BEFORE
            self.drop_before = False
        self.statuses[index] = word
        if buffer.irq:
            self.filter_done += 1

    def _drop(self, job, tile, dropped):
        dropped.append(tile)
        self.blocks_dropped += 1
        self.block_dropped_cause = True
        self.drop_before = True

    def job(self, tiles, frames, cut_at=None, stop_after=None, wakes=None):
        # cut_at: tile whose block the hold limit cuts; stop_after: blocks written before a kill or run clear
        # ends the job (no status for its open buffer); wakes: {tile: buffers} appended before that block
        number = self.jobs
        self.jobs += 1
        self.buffers.extend(self.pending)
        self.pending = []
        size = block_bytes(frames)
        current = None
        used = 0
        dropping = False
        dropped = []
        placed = []
        for tile in range(tiles):
            if stop_after is not None and tile >= stop_after:
                # the buffer being filled keeps no status and the next job writes it from its start
                if current is not None:
                    self.next = current
                return dict(job=number, placed=placed, dropped=dropped, aborted=True)
            if wakes and tile in wakes:
                self.append(wakes[tile], dropping)
            if dropping:
                self._drop(number, tile, dropped)
                continue
            while True:
                if current is None:
                    if self.next >= len(self.buffers):
                        break
                    current, used = self.next, 0
                    self.next += 1
                if self.buffers[current].req_count - used >= size:
                    break
                self._retire(current, used)
                current = None
            if current is None:
                dropping = True
                self._drop(number, tile, dropped)
                continue
            placement = Placement(number, tile, current, used)
            if tile == cut_at:
                dropping = True
                self._drop(number, tile, dropped)
                continue
            used += size
            placed.append(placement)
            self.placements.append(placement)
            self.blocks_written += 1
        if current is not None:
            self._retire(current, used)
        return dict(job=number, placed=placed, dropped=dropped, aborted=False)

    def address(self, placement):
        return self.buffers[placement.buffer].address + placement.offset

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


def parse_status(word):
    return Status(res_count=word & 0xFFFFFF, complete=bool(word & STATUS_COMPLETE),
                  drop_before=bool(word & STATUS_DROP_BEFORE), gap=bool(word & STATUS_GAP),
                  reserved=word >> 27)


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

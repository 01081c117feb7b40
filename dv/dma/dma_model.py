"""Reference behaviour of the descriptor programs, written from the interface description."""

from ysr_model.preempt import (EVENT_RESTORE_READ, EVENT_RESTORE_WINDOW, EVENT_SAVE_HEADER, EVENT_SAVE_WINDOW,
                               EVENT_SAVE_WRITE, HOLD_LIMIT, RESTORE_CLASS, SAVE_CLASS, save_bytes)

COMPLETE = 1 << 24
DROP_BEFORE = 1 << 25
GAP = 1 << 26
VELOCITY_SKIPPED = 1 << 27
RECORD_SKIPPED = 1 << 28


def status_word(residue, complete, drop_before, gap=False, skipped=False, record_skipped=False):
    return (residue | (COMPLETE if complete else 0) | (DROP_BEFORE if drop_before else 0) | (GAP if gap else 0)
            | (VELOCITY_SKIPPED if skipped else 0) | (RECORD_SKIPPED if record_skipped else 0))


def velocity_bytes(pixels):
    return 256 * ((pixels + 127) // 128)


def record_bytes(frames):
    """Cutoff record of a job of N frames: a 64-byte header and 8 bytes per rank, in whole 256-byte pages."""
    return 256 * ((64 + 8 * frames + 255) // 256)


class Program:
    """One descriptor program. read_word reads host memory at the moment the hardware would."""

    def __init__(self, read_word, cmdptr):
        self.read_word = read_word
        self.wake_flag = False
        self.buffers = []
        self.waiting = False
        self.last_block = None
        self.drop_before = False
        self._enter(cmdptr & ~0xF, cmdptr & 0xF)

    def _enter(self, address, z):
        if z == 0:
            self.waiting = True
            return
        block = []
        for index in range(z):
            descriptor = address + 16 * index
            block.append(dict(desc=descriptor, count=self.read_word(descriptor) & 0xFFFFFF,
                              irq=(self.read_word(descriptor) >> 28) & 1, data=self.read_word(descriptor + 4)))
        branch = self.read_word(address + 16 * (z - 1) + 8)
        self.buffers.extend(block)
        self.pending_branch = (address, z, branch)
        self._follow()

    def _follow(self):
        # the branch is followed when the block's last descriptor becomes the current buffer
        if len(self.buffers) != 1 or self.pending_branch is None:
            return
        address, z, branch = self.pending_branch
        self.pending_branch = None
        if branch & 0xF:
            self._enter(branch & ~0xF, branch & 0xF)
        else:
            self.last_block = (address, z)
            self._reread_if_woken()

    def _reread_if_woken(self):
        if self.last_block is not None and self.wake_flag:
            self.wake_flag = False
            address, z = self.last_block
            branch = self.read_word(address + 16 * (z - 1) + 8)
            if branch & 0xF:
                self.last_block = None
                self._enter(branch & ~0xF, branch & 0xF)

    def wake(self):
        self.wake_flag = True
        if not self.buffers or len(self.buffers) == 1 and self.pending_branch is None:
            self._reread_if_woken()

    def current(self):
        return self.buffers[0] if self.buffers else None

    def retire(self):
        self.buffers.pop(0)
        self._follow()
        if not self.buffers:
            self._reread_if_woken()


class RingModel:
    def __init__(self, program, tiles, ring_frames):
        self.program = program
        self.frame_bytes = tiles * 256
        self.ring_frames = ring_frames
        self.fill = 0
        self.number = 0
        self.gap_pending = False
        self.frames = []
        self.statuses = {}
        self.drops = 0

    def frame(self, held_out=False):
        """Returns the written frame (address, ring index, gap) or None if dropped. A frame held out is one that
        was dropped after holding the stream for the limit on its own account: it takes no space and no number."""
        buffer = self.program.current()
        if buffer is None or held_out:
            self.drops += 1
            self.gap_pending = True
            self.program.drop_before = True
            return None
        address = buffer["data"] + self.fill
        entry = dict(address=address, ring_index=self.number % self.ring_frames, gap=self.gap_pending,
                     number=self.number)
        self.number += 1
        self.gap_pending = False
        self.fill += self.frame_bytes
        if self.fill == buffer["count"]:
            self.statuses[buffer["desc"]] = status_word(0, True, self.program.drop_before)
            self.program.drop_before = False
            self.fill = 0
            self.program.retire()
        self.frames.append(entry)
        return entry


class ImageModel:
    def __init__(self, program, tiles, pixels=None):
        self.program = program
        self.image_bytes = tiles * 256
        self.velocity_bytes = velocity_bytes(tiles * 64 if pixels is None else pixels)
        self.statuses = {}
        self.drops = 0
        self.skipped = 0
        self.records_skipped = 0
        self.written = []
        self.velocity_address = None
        self.record_address = None

    def image(self, gap, held_out=False, velocity=False, record=0):
        """A held-out image is dropped after holding the stream for the limit; its buffer stays current. With
        velocity, velocity_address is where the velocity image goes, or None when it is skipped. record is the
        size in bytes of the image's cutoff record, and record_address is where it goes, or None when the
        buffer has no room for it."""
        self.velocity_address = None
        self.record_address = None
        buffer = self.program.current()
        if buffer is None or held_out:
            self.drops += 1
            self.program.drop_before = True
            return None
        if buffer["count"] < self.image_bytes:
            self.statuses[buffer["desc"]] = status_word(buffer["count"], False, self.program.drop_before)
            self.program.drop_before = True
            self.drops += 1
            self.program.retire()
            return None
        used = self.image_bytes
        skipped = False
        if velocity:
            if buffer["count"] >= self.image_bytes + self.velocity_bytes:
                used += self.velocity_bytes
                self.velocity_address = buffer["data"] + self.image_bytes
            else:
                skipped = True
                self.skipped += 1
        record_skipped = False
        if record:
            if not skipped and buffer["count"] >= used + record:
                self.record_address = buffer["data"] + used
                used += record
            else:
                record_skipped = True
                self.records_skipped += 1
        self.statuses[buffer["desc"]] = status_word(buffer["count"] - used, True, self.program.drop_before, gap,
                                                    skipped, record_skipped)
        self.program.drop_before = False
        self.program.retire()
        self.written.append(buffer["data"])
        return buffer["data"]


class FilteredModel:
    """The filtered program in buffer-fill mode: blocks of N x 256 bytes, never split, one job per buffer run."""

    def __init__(self, program):
        self.program = program
        self.block_bytes = 0
        self.fill = 0
        self.used = False
        self.dropping = False
        self.statuses = {}
        self.irqs = 0
        self.drops = 0
        self.written = []

    def _retire(self):
        buffer = self.program.current()
        self.statuses[buffer["desc"]] = status_word(buffer["count"] - self.fill, self.fill != 0,
                                                    self.program.drop_before)
        self.irqs += buffer["irq"]
        self.program.drop_before = False
        self.fill = 0
        self.used = False
        self.program.retire()

    def start(self, frames):
        self.block_bytes = 256 * frames
        self.dropping = False

    def block(self, held_out=False, cut=False):
        """Returns the address of the block, or None when it is dropped. A held-out block reached the hold limit
        before it started and a cut block after it took its place in a buffer. Either way it and the rest of its
        job are dropped, and a cut block's buffer keeps only the blocks before it and is retired at the job's
        end."""
        if self.dropping or held_out:
            self.dropping = True
            self.drops += 1
            self.program.drop_before = True
            return None
        if cut:
            fill = self.fill
            address = self.block()
            if address is not None:
                self.written.pop()
                self.fill = fill
                self.dropping = True
                self.drops += 1
                self.program.drop_before = True
            return None
        while True:
            buffer = self.program.current()
            if buffer is None:
                self.dropping = True
                self.drops += 1
                self.program.drop_before = True
                return None
            if self.fill + self.block_bytes <= buffer["count"]:
                address = buffer["data"] + self.fill
                self.fill += self.block_bytes
                self.used = True
                self.written.append(address)
                return address
            self._retire()

    def end(self):
        if self.used:
            self._retire()

    def abort(self):
        self.fill = 0
        self.used = False
        self.dropping = False


def ensemble_gap(gap_by_number, first, frames):
    return any(gap_by_number.get(number, False) for number in range(first + 1, first + frames))


# save and restore of a preempted job
SAVE_EVENTS = dict(save_write=EVENT_SAVE_WRITE, restore_read=EVENT_RESTORE_READ, save_window=EVENT_SAVE_WINDOW,
                   restore_window=EVENT_RESTORE_WINDOW, save_header=EVENT_SAVE_HEADER)


def save_bursts(base, beats):
    """Addresses of the 256-byte bursts of a save of the given beats, beat b at base + 64 b."""
    return [base + 256 * index for index in range(beats // 4)]


def restore_address(base, tile, row, max_frames):
    return base + 256 * (tile * max_frames + row)


def save_cut_burst(waits):
    """Index of the burst that cuts the save, given the cycles each burst waited at its context's write limit
    from the cycle its four beats were at the intake until its issue, or None. Each burst has its own count."""
    for index, wait in enumerate(waits):
        if wait >= HOLD_LIMIT:
            return index
    return None


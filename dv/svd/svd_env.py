import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from pyuvm import uvm_component, uvm_env

from cycle_watchdog import cycle_limit
from svd_models import GRAM_BITS, TilePort, unpack_pair
from ysr_model import svd as svd_model

# cycles from a projection port request to its words
STORE_READ_LATENCY = 4

CONTEXTS = 8
CLOCK_NS = 10
FP_TOLERANCE = 0x33D6BF95
ACQ_ROWS_LSB = 102
ACQ_COLS_LSB = 111
MODE_GRAM = 0
EVENT_DATA_READ = 0x02
EVENT_SAVE_WRITE = 0x07
EVENT_RESTORE_READ = 0x08
EVENT_SAVE_HEADER = 0x0B
# cycles that a save burst may wait for its context's write limit (stream hold limit)
HOLD_LIMIT = 256


def svd_cfg_value(frames, hop, lo, hi, threshold=0, tolerance=FP_TOLERANCE, sweeps=12):
    value = frames
    for field, width in ((hop, 9), (lo, 9), (hi, 9), (threshold, 32), (tolerance, 32), (sweeps, 5)):
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def acq_cfg_value(cols, rows):
    return (cols << ACQ_COLS_LSB) | (rows << ACQ_ROWS_LSB)


def filter_cfg_value(ensemble, velocity, shift):
    return (int(ensemble) << 6) | (int(velocity) << 5) | (shift & 0x1F)


def adapt_cfg_value(depth=False, doppler=False, floor=False, lo_max=1, clutter_depth=0, floor_depth=0,
                    noise_margin=0, doppler_threshold=0):
    value = (int(depth) << 2) | (int(doppler) << 1) | int(floor)
    for field, width in ((lo_max, 9), (clutter_depth, 12), (floor_depth, 12), (noise_margin, 12),
                         (doppler_threshold, 16)):
        value = (value << width) | (field & ((1 << width) - 1))
    return value


class ContextSetup:
    def __init__(self, ctx, frames=8, hop=4, lo=1, hi=8, cols=8, rows=8, ring=16, weight=1, sweeps=12,
                 threshold=0, tolerance=FP_TOLERANCE, ensemble=False, velocity=False, shift=0, adapt=None,
                 preemptible=False, writes=8):
        self.ctx = ctx
        self.preemptible = preemptible
        self.writes = writes
        self.adapt = adapt or {}
        self.ensemble = ensemble
        self.velocity = velocity
        self.shift = shift
        self.frames = frames
        self.hop = hop
        self.lo = lo
        self.hi = hi
        self.cols = cols
        self.rows = rows
        self.ring = ring
        self.weight = weight
        self.sweeps = sweeps
        self.threshold = threshold
        self.tolerance = tolerance

    @property
    def pixels(self):
        return self.cols * self.rows

    @property
    def tiles(self):
        return (self.pixels + 63) // 64


class FrameSource(uvm_component):
    """Writes frames into each context's ring in ring order and signals them; ring credits come back as releases."""

    def __init__(self, name, parent, dut, port, control, rng):
        super().__init__(name, parent)
        self.dut = dut
        self.port = port
        self.control = control
        self.rng = rng
        self.setups = {}
        self.generators = {}
        self.frames = {}
        self.written = {}
        self.released = {}
        self.start_index = {}
        self.next_due = {}
        self.period = {}
        self.limit = {}
        self.ahead = {}
        self.last_event = None
        self.release_log = []

    def configure(self, setup, generator, period=0, limit=None, ahead=None):
        ctx = setup.ctx
        self.setups[ctx] = setup
        self.generators[ctx] = generator
        self.frames[ctx] = []
        self.written[ctx] = 0
        self.released[ctx] = 0
        self.start_index[ctx] = self.rng.randrange(setup.ring)
        self.next_due[ctx] = 0
        self.period[ctx] = period
        self.limit[ctx] = limit
        self.ahead[ctx] = ahead or setup.ring

    def stop(self, ctx):
        self.setups.pop(ctx, None)

    def held(self, ctx):
        return self.written.get(ctx, 0) - self.released.get(ctx, 0)

    def drive(self, cycle):
        event = None
        candidates = [ctx for ctx in self.setups
                      if (self.control.run >> ctx) & 1 and self.held(ctx) < self.ahead[ctx] and cycle >= self.next_due[ctx]
                      and (self.limit[ctx] is None or self.written[ctx] < self.limit[ctx])]
        if candidates:
            ctx = self.rng.choice(candidates)
            setup = self.setups[ctx]
            number = self.written[ctx]
            if number >= len(self.frames[ctx]):
                self.frames[ctx].extend(self.generators[ctx](ctx))
            ring_index = (self.start_index[ctx] + number) % setup.ring
            frame = np.zeros((setup.tiles * 64, 2), dtype=np.int64)
            frame[:setup.pixels] = self.frames[ctx][number]
            self.port.frames[(ctx, ring_index)] = frame
            self.written[ctx] += 1
            self.next_due[ctx] = cycle + self.period[ctx]
            event = (ctx << 9) | ring_index
        if event is not None or self.last_event is not None:
            self.dut.frame_valid.value = int(event is not None)
            self.dut.frame_event.value = event or 0
        self.last_event = event

    def sample(self, cycle):
        if int(self.dut.release_valid.value):
            value = int(self.dut.release_data.value)
            ctx = value >> 10
            count = value & 0x3FF
            self.released[ctx] = self.released.get(ctx, 0) + count
            self.release_log.append((cycle, ctx, count))
            assert count > 0
            assert self.released[ctx] <= self.written.get(ctx, 0), f"context {ctx} released frames it never wrote"


class ImageSink(uvm_component):
    def __init__(self, name, parent, dut, rng, ready_rate=0.8):
        super().__init__(name, parent)
        self.dut = dut
        self.rng = rng
        self.ready_rate = ready_rate
        self.ready = 0
        self.open = {}
        self.images = []
        self.aborted = []
        self.starts = []

    def drive(self, cycle):
        self.ready = int(self.rng.random() < self.ready_rate)
        self.dut.image_ready.value = self.ready

    def sample(self, cycle):
        if int(self.dut.image_start_valid.value):
            ctx = int(self.dut.image_start_ctx.value)
            frame = int(self.dut.image_start_frame.value)
            assert ctx not in self.open, "image started while another of the context is open"
            self.open[ctx] = dict(ctx=ctx, frame=frame, beats=[], velocity_beats=[], record_beats=[], kinds=[],
                                  start=cycle, with_velocity=int(self.dut.image_start_velocity.value),
                                  with_record=int(self.dut.image_start_record.value),
                                  record_length=int(self.dut.image_start_record_beats.value))
            self.starts.append((ctx, frame))
        if int(self.dut.image_abort_valid.value):
            ctx = int(self.dut.image_abort_ctx.value)
            self.aborted.append(self.open.pop(ctx, dict(ctx=ctx)))
        if int(self.dut.image_valid.value) and self.ready:
            value = int(self.dut.image_beat.value)
            last = value & 1
            velocity = (value >> 1) & 1
            record = (value >> 2) & 1
            data = (value >> 3) & ((1 << 512) - 1)
            ctx = value >> 515
            assert ctx in self.open, f"image beat of context {ctx} without a start"
            image = self.open[ctx]
            assert not velocity or image["with_velocity"], "velocity beat in an image without velocity"
            assert not record or image["with_record"], "record beat in an image without a record"
            if record:
                image["record_beats"].append(data)
            else:
                assert not image["record_beats"], "image beat behind a record beat"
                image["kinds"].append(velocity)
                image["velocity_beats" if velocity else "beats"].append(data)
            if last:
                words = []
                for beat in image["beats"]:
                    words.extend((beat >> (32 * k)) & 0xFFFFFFFF for k in range(16))
                image["power"] = np.array(words, dtype=np.uint32).view(np.float32)
                image["end"] = cycle
                self.images.append(self.open.pop(ctx))


class FilteredSink(uvm_component):
    """Takes filtered beats with random backpressure and collects each job's blocks."""

    def __init__(self, name, parent, dut, rng, ready_rate=0.7):
        super().__init__(name, parent)
        self.dut = dut
        self.rng = rng
        self.ready_rate = ready_rate
        self.ready = 0
        self.open = {}
        self.jobs = []
        self.aborted = []

    def drive(self, cycle):
        self.ready = int(self.rng.random() < self.ready_rate)
        self.dut.filt_ready.value = self.ready

    def sample(self, cycle):
        if int(self.dut.filt_start_valid.value):
            ctx = int(self.dut.filt_start_ctx.value)
            assert ctx not in self.open, "filtered ensemble started while another of the context is open"
            self.open[ctx] = dict(ctx=ctx, frames=int(self.dut.filt_start_frames.value), blocks=[], beats=[],
                                  start=cycle)
        if int(self.dut.filt_abort_valid.value):
            ctx = int(self.dut.filt_abort_ctx.value)
            self.aborted.append(self.open.pop(ctx, dict(ctx=ctx)))
        if int(self.dut.filt_valid.value) and self.ready:
            value = int(self.dut.filt_beat.value)
            last = value & 1
            block_last = (value >> 1) & 1
            data = (value >> 2) & ((1 << 512) - 1)
            ctx = value >> 514
            assert ctx in self.open, f"filtered beat of context {ctx} without a start"
            job = self.open[ctx]
            job["beats"].append(data)
            assert block_last == (len(job["beats"]) == 4 * job["frames"]), "block_last out of place"
            if block_last:
                job["blocks"].append(job["beats"])
                job["beats"] = []
            if last:
                job["end"] = cycle
                self.jobs.append(self.open.pop(ctx))


class VectorMonitor(uvm_component):
    """Records the eigenvector entries read through the projection port and each job's selected columns."""

    def __init__(self, name, parent, dut):
        super().__init__(name, parent)
        self.pd = dut.u_svd.u_pd
        self.due = []
        self.jobs = []

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        pd = self.pd
        for item in [item for item in self.due if item[0] == cycle]:
            _, keys = item
            words = (int(pd.p_rd_a.value), int(pd.p_rd_b.value))
            for key, word in zip(keys, words):
                self.jobs[-1]["vectors"][key] = word
        self.due = [item for item in self.due if item[0] > cycle]
        if int(pd.rank_done.value):
            count = int(pd.u_rank.count_q.value)
            columns = [int(pd.u_rank.column_q[k].value) for k in range(count)]
            self.jobs.append(dict(ctx=int(pd.job_ctx.value), columns=columns, vectors={}))
        if int(pd.p_rd_valid.value) and self.jobs:
            keys = ((int(pd.p_rd_row.value), int(pd.p_rd_col_a.value)),
                    (int(pd.p_rd_row_b.value), int(pd.p_rd_col_b.value)))
            self.due.append((cycle + STORE_READ_LATENCY, keys))


class GramMonitor(uvm_component):
    """Watches the Gram port of the store; the last write of an entry in a job is its final value."""

    def __init__(self, name, parent, dut):
        super().__init__(name, parent)
        self.dut = dut
        self.gram = dut.u_svd.u_gram
        self.sched = dut.u_svd.u_sched
        self.current = None
        self.jobs = []

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        if int(self.sched.gram_start.value) and int(self.sched.gram_mode.value) == 0:
            self.current = dict(ctx=int(self.sched.job_ctx.value), entries={}, low_writes=0, done=False,
                                start=cycle)
            self.jobs.append(self.current)
        if self.current is not None and int(self.gram.g_wr_valid.value):
            row = int(self.gram.g_wr_row.value)
            col = int(self.gram.g_wr_col.value)
            mask = int(self.gram.g_wr_mask.value)
            for k in range(2):
                if mask >> k & 1:
                    if row + k > col:
                        self.current["low_writes"] += 1
                    self.current["entries"][(row + k, col)] = unpack_pair(int(self.gram.g_wr_data[k].value),
                                                                         GRAM_BITS)
        if self.current is not None and int(self.gram.done.value) and int(self.sched.gram_mode.value) == 0:
            self.current["done"] = True
            self.current["end"] = cycle


class JobMonitor(uvm_component):
    def __init__(self, name, parent, dut):
        super().__init__(name, parent)
        self.dut = dut
        self.cycles = [0] * CONTEXTS
        self.jobs = [0] * CONTEXTS
        self.results = []
        self.busy_cycles = 0
        self.order = []
        self.chosen = []

    def drive(self, cycle):
        pass

    def skip(self, cycles, served):
        # cycles passed while a job ran in the eigensolver, counted for its context
        for ctx in range(CONTEXTS):
            if served >> ctx & 1:
                self.cycles[ctx] += cycles
        self.busy_cycles += cycles if served else 0

    def sample(self, cycle):
        served = int(self.dut.cycle_served.value)
        done = int(self.dut.job_completed.value)
        for ctx in range(CONTEXTS):
            if served >> ctx & 1:
                self.cycles[ctx] += 1
            if done >> ctx & 1:
                self.jobs[ctx] += 1
                self.order.append(ctx)
                self.chosen.append((ctx, int(self.dut.chosen_lo.value), int(self.dut.chosen_hi.value)))
        self.busy_cycles += int(self.dut.engine_busy.value)
        if int(self.dut.result_valid.value):
            self.results.append((int(self.dut.result_ctx.value), int(self.dut.result_sweeps.value),
                                 int(self.dut.result_offdiag.value)))


class Control(uvm_component):
    """Run, dead, run set and clear pulses and kill events, as the registers and the DMA present them."""

    def __init__(self, name, parent, dut):
        super().__init__(name, parent)
        self.dut = dut
        self.run = 0
        self.dead = 0
        self.pulses = []
        self.last = None

    def set_run(self, ctx):
        self.pulses.append(("run_set", ctx))

    def clear_run(self, ctx):
        self.pulses.append(("run_clear", ctx))

    def kill(self, ctx, event=EVENT_DATA_READ):
        self.pulses.append(("kill", ctx, event))

    def drive(self, cycle):
        run_set = run_clear = 0
        kill = None
        event = 0
        if self.pulses:
            kind, ctx, *code = self.pulses.pop(0)
            if kind == "run_set":
                run_set = 1 << ctx
                self.run |= 1 << ctx
            elif kind == "run_clear":
                run_clear = 1 << ctx
                self.run &= ~(1 << ctx)
            else:
                kill = ctx
                event = code[0]
                self.dead |= 1 << ctx
        values = (self.run, self.dead, run_set, run_clear, kill, event)
        if values != self.last:
            self.dut.run.value = self.run
            self.dut.dead.value = self.dead
            self.dut.run_set.value = run_set
            self.dut.run_clear.value = run_clear
            self.dut.kill_valid.value = int(kill is not None)
            self.dut.kill_ctx.value = kill or 0
            self.dut.kill_event.value = event
            self.last = values

    def sample(self, cycle):
        pass


class SaveDma(uvm_component):
    """DMA side of the save stream and the save areas in memory. Bursts of four beats wait for the context's
    write limit, each with its own count against the stream hold limit, and are written when issued. Write
    responses come after a random latency and may carry an error, which kills the context. The engine gets
    the issued, cut and done pulses and the kill of a refused header."""

    def __init__(self, name, parent, dut, rng, port, control):
        super().__init__(name, parent)
        self.dut = dut
        self.rng = rng
        self.port = port
        self.control = control
        self.writes = {}
        self.latency = (20, 60)
        self.ready_rate = 0.9
        self.error_bursts = set()
        self.ready = 0
        self.open = None
        self.outstanding = {}
        self.pulses = {"issued": [], "cut": [], "done": []}
        self.driven = {}
        self.saves = []
        self.aborts = []
        self.cuts = []
        self.header_kills = []
        self.dead = set()
        port.on_read_error = lambda ctx: self.kill(ctx, EVENT_RESTORE_READ)

    def active(self):
        return self.open is not None or any(self.outstanding.values()) or any(self.pulses.values())

    def kill(self, ctx, event):
        if ctx in self.dead:
            return
        self.dead.add(ctx)
        self.port.flush_ctx.add(ctx)
        self.control.kill(ctx, event)

    def revive(self, ctx):
        self.dead.discard(ctx)
        self.port.flush_ctx.discard(ctx)

    def drive(self, cycle):
        waiting = self.open is not None and self.open["pending"]
        self.ready = int(not waiting and self.rng.random() < self.ready_rate)
        self.dut.save_ready.value = self.ready
        for kind, queue in self.pulses.items():
            ctx = queue.pop(0) if queue else None
            values = (int(ctx is not None), ctx or 0)
            if self.driven.get(kind) != values:
                getattr(self.dut, f"save_{kind}_valid").value = values[0]
                getattr(self.dut, f"save_{kind}_ctx").value = values[1]
                self.driven[kind] = values

    def sample(self, cycle):
        dut = self.dut
        if int(dut.save_start_valid.value):
            ctx = int(dut.save_start_ctx.value)
            assert self.open is None, "save started while another is open"
            self.open = dict(ctx=ctx, start=cycle, burst=[], pending=[], issued=0, answered=0, last=False,
                             cut=False, error=False, beats=0)
            self.port.save_areas[ctx] = []
        save = self.open
        if int(dut.save_abort_valid.value):
            assert not int(dut.save_valid.value), "save beat in the cycle of its abort"
            ctx = int(dut.save_abort_ctx.value)
            if save is not None and save["ctx"] == ctx:
                self.aborts.append(dict(save, end=cycle))
                self.open = None
                save = None
        elif int(dut.save_valid.value) and self.ready:
            value = int(dut.save_beat.value)
            last = value & 1
            data = (value >> 1) & ((1 << 512) - 1)
            ctx = value >> 513
            assert save is not None and ctx == save["ctx"], "save beat without an open save of its context"
            save["beats"] += 1
            if not save["cut"] and ctx not in self.dead:
                save["burst"].append(data)
                if len(save["burst"]) == 4:
                    save["pending"].append(dict(beats=save["burst"], hold=0, last=bool(last)))
                    save["burst"] = []
            if last:
                assert len(save["burst"]) == 0 or save["cut"] or ctx in self.dead, "last beat inside a burst"
                save["last"] = True
                if save["cut"] or ctx in self.dead:
                    self.open = None
        if save is not None and self.open is save:
            self.issue(save, cycle)
        self.respond(cycle)

    def issue(self, save, cycle):
        ctx = save["ctx"]
        if ctx in self.dead:
            save["pending"] = []
            return
        if not save["pending"]:
            return
        burst = save["pending"][0]
        queue = self.outstanding.setdefault(ctx, [])
        if len(queue) < max(1, self.writes.get(ctx, 8)):
            save["pending"].pop(0)
            index = save["issued"]
            chunk = sum(beat << (512 * k) for k, beat in enumerate(burst["beats"]))
            self.port.save_areas[ctx].append(chunk)
            error = (ctx, index) in self.error_bursts
            queue.append(dict(due=cycle + self.rng.randint(*self.latency), save=save, error=error))
            save["issued"] += 1
            if burst["last"]:
                self.pulses["issued"].append(ctx)
                self.saves.append(save)
                self.open = None
            return
        burst["hold"] += 1
        if burst["hold"] >= HOLD_LIMIT:
            save["cut"] = True
            save["pending"] = []
            self.cuts.append(dict(save, end=cycle))
            self.pulses["cut"].append(ctx)

    def respond(self, cycle):
        for ctx, queue in self.outstanding.items():
            while queue and queue[0]["due"] <= cycle:
                response = queue.pop(0)
                save = response["save"]
                save["answered"] += 1
                if response["error"]:
                    save["error"] = True
                    self.kill(ctx, EVENT_SAVE_WRITE)
                elif (save["last"] and not save["cut"] and save["answered"] == save["issued"] and not save["error"]
                      and ctx not in self.dead and save in self.saves):
                    save["done"] = cycle
                    self.pulses["done"].append(ctx)


class PreemptMonitor(uvm_component):
    """Suspensions, resumptions and cut saves as the engine counts them, and the header kills."""

    def __init__(self, name, parent, dut, save_dma):
        super().__init__(name, parent)
        self.dut = dut
        self.save_dma = save_dma
        self.suspended = [0] * CONTEXTS
        self.resumed = [0] * CONTEXTS
        self.cut = [0] * CONTEXTS
        self.events = []

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        dut = self.dut
        for name, counts in (("job_suspended", self.suspended), ("job_resumed", self.resumed),
                             ("save_cut_count", self.cut)):
            value = int(getattr(dut, name).value)
            for ctx in range(CONTEXTS):
                if value >> ctx & 1:
                    counts[ctx] += 1
                    self.events.append((cycle, name, ctx))
        if int(dut.header_kill_valid.value):
            ctx = int(dut.header_kill_ctx.value)
            self.events.append((cycle, "header_kill", ctx))
            self.save_dma.header_kills.append(ctx)
            self.save_dma.kill(ctx, EVENT_SAVE_HEADER)


class SvdEnv(uvm_env):
    def __init__(self, name, parent, dut, seed):
        super().__init__(name, parent)
        self.dut = dut
        self.seed = seed

    def build_phase(self):
        self.rng = random.Random(self.seed)
        self.port = TilePort(self.dut, self.rng)
        self.control = Control("control", self, self.dut)
        self.source = FrameSource("source", self, self.dut, self.port, self.control, self.rng)
        self.sink = ImageSink("sink", self, self.dut, self.rng)
        self.gram = GramMonitor("gram", self, self.dut)
        self.jobs = JobMonitor("jobs", self, self.dut)
        # an rng of its own keeps the other models' draws as they were
        self.filtered = FilteredSink("filtered", self, self.dut, random.Random(self.seed + 1))
        self.vectors = VectorMonitor("vectors", self, self.dut)
        # its own rng again, so that the models above draw as before
        self.save_dma = SaveDma("save_dma", self, self.dut, random.Random(self.seed + 2), self.port, self.control)
        self.preempt = PreemptMonitor("preempt", self, self.dut, self.save_dma)
        self.models = [self.control, self.port, self.source, self.sink, self.gram, self.jobs, self.filtered,
                       self.vectors, self.save_dma, self.preempt]
        self.preempt_on = False
        self.preemptible_mask = 0
        self.cycle = 0
        self.watchers = []

    def configure(self, setup):
        dut = self.dut
        dut.svd_cfg[setup.ctx].value = svd_cfg_value(setup.frames, setup.hop, setup.lo, setup.hi, setup.threshold,
                                                     setup.tolerance, setup.sweeps)
        dut.acq_cfg[setup.ctx].value = acq_cfg_value(setup.cols, setup.rows)
        dut.weight[setup.ctx].value = setup.weight
        dut.ring_frames[setup.ctx].value = setup.ring
        dut.filter_cfg[setup.ctx].value = filter_cfg_value(setup.ensemble, setup.velocity, setup.shift)
        dut.adapt_cfg[setup.ctx].value = adapt_cfg_value(**setup.adapt)
        # keep the mask here, because a write to the port is seen there only after the time step
        self.preemptible_mask = (self.preemptible_mask & ~(1 << setup.ctx)) | (int(setup.preemptible) << setup.ctx)
        dut.preemptible.value = self.preemptible_mask
        self.save_dma.writes[setup.ctx] = setup.writes
        self.preempt_on = self.preempt_on or setup.preemptible

    def reseed(self, seed):
        self.rng.seed(seed)
        self.filtered.rng.seed(seed + 1)
        self.save_dma.rng.seed(seed + 2)

    def set_preempt(self, enable, slack=0):
        self.dut.preempt_enable.value = int(enable)
        self.dut.preempt_slack.value = slack
        self.preempt_on = self.preempt_on or enable

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for name in ("preemptible", "preempt_enable", "preempt_slack", "save_ready", "save_issued_valid",
                     "save_issued_ctx", "save_cut_valid", "save_cut_ctx", "save_done_valid", "save_done_ctx"):
            getattr(dut, name).value = 0
        self.preemptible_mask = 0
        for ctx in range(CONTEXTS):
            self.configure(ContextSetup(ctx))
        for name in ("run", "dead", "run_set", "run_clear", "kill_valid", "kill_ctx", "kill_event", "frame_valid",
                     "frame_event", "tile_req_ready", "tile_rsp_valid", "tile_rsp", "image_ready", "filt_ready"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
            assert int(dut.tile_req_valid.value) == 0 and int(dut.image_valid.value) == 0
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        self.time_origin = get_sim_time("ns") + CLOCK_NS
        self.cycle = 0
        cocotb.start_soon(self.check_gram_starts())

    async def check_gram_starts(self):
        # the power Doppler units take their start at the projection, and must already be idle at the Gram start
        pd = self.dut.u_svd.u_pd
        busy = {"reconstruction drain": pd.u_recon.drain_q, "reconstruction queue": pd.u_recon.count_q,
                "reserved beats": pd.u_recon.reserved_q, "power banks": pd.u_power.bank_full_q,
                "power drain": pd.u_power.draining_q, "power copy": pd.u_power.copy_pending_q,
                "power output": pd.u_power.out_busy_q, "image group": pd.u_image.locked_q}
        while True:
            await RisingEdge(self.dut.u_svd.gram_start)
            await ReadOnly()
            if int(self.dut.u_svd.gram_mode.value) != MODE_GRAM:
                continue
            held = [name for name, handle in busy.items() if int(handle.value)]
            assert not held, f"Gram start near cycle {self.cycle} with the power Doppler units busy: {', '.join(held)}"

    def idle_span(self):
        # cycles that can pass without the models: only the eigensolver works, nothing is due on any port
        sched = self.dut.u_svd.u_sched
        if self.watchers or self.control.pulses or self.port.queue or self.port.extra or self.preempt_on:
            return 0
        if int(sched.phase_q.value) != 3 or int(self.dut.release_valid.value):
            return 0
        span = 256
        for ctx in self.source.setups:
            if not (self.control.run >> ctx) & 1 or self.source.held(ctx) >= self.source.ahead[ctx]:
                continue
            if self.source.limit[ctx] is not None and self.source.written[ctx] >= self.source.limit[ctx]:
                continue
            span = min(span, self.source.next_due[ctx] - self.cycle)
        return span if span > 2 else 0

    async def run_until(self, done, expected, name="run"):
        start = self.cycle
        limit = cycle_limit(expected)
        sched = self.dut.u_svd.u_sched
        while self.cycle - start < limit:
            span = self.idle_span()
            if span:
                served = int(self.dut.cycle_served.value)
                await First(ClockCycles(self.dut.clk, span), sched.phase_q.value_change)
            await FallingEdge(self.dut.clk)
            now = int(round((get_sim_time("ns") - self.time_origin) / CLOCK_NS))
            skipped = now - self.cycle
            assert skipped == 0 or span, "testbench lost a cycle"
            if skipped:
                self.jobs.skip(skipped, served)
                self.cycle = now
            for model in self.models:
                model.drive(self.cycle)
            await Timer(1, unit="ns")
            for model in self.models:
                model.sample(self.cycle)
            for watcher in self.watchers:
                watcher(self.cycle)
            self.cycle += 1
            if done():
                self.dut._log.info(f"cycle watchdog: {name} took {self.cycle - start} of {limit} cycles "
                                   f"({expected} expected)")
                return self.cycle - start
        sched = self.dut.u_svd.u_sched
        self.dut._log.info(f"watchdog state: phase {sched.phase_q.value} ctx {sched.job_ctx.value} "
                           f"images {len(self.sink.images)} jobs {self.jobs.jobs} written {self.source.written} "
                           f"released {self.source.released} grams {len(self.gram.jobs)} "
                           f"results {len(self.jobs.results)} ready {[int(sched.ready_q[c].value) for c in range(8)]}")
        raise AssertionError(f"cycle watchdog: {name} did not finish within {self.cycle - start} cycles, "
                             f"{expected} expected")

    # checks

    def ensemble(self, ctx, first, size):
        return np.stack(self.source.frames[ctx][first:first + size])

    def check_gram(self, job, setup, first):
        frames = self.ensemble(job["ctx"], first, setup.frames)
        expected = svd_model.gram_upper(frames)
        assert job["low_writes"] == 0, "entry below the diagonal written"
        for (i, j), value in expected.items():
            assert job["entries"].get((i, j)) == value, f"G[{i}][{j}] = {job['entries'].get((i, j))}, model {value}"
        gram_re = np.zeros((setup.frames, setup.frames), dtype=np.int64)
        gram_im = np.zeros_like(gram_re)
        for (i, j), (re, im) in job["entries"].items():
            gram_re[i, j], gram_im[i, j] = re, im
            gram_re[j, i], gram_im[j, i] = re, -im
        assert svd_model.is_hermitian(gram_re, gram_im)
        assert all(gram_im[i, i] == 0 for i in range(setup.frames)), "diagonal not real"

    def image_error(self, image, setup):
        frames = self.ensemble(image["ctx"], image["frame"], setup.frames)
        hi = min(setup.hi, setup.frames)
        if setup.lo >= hi:
            reference = np.zeros(setup.pixels)
        else:
            reference = svd_model.power_doppler_reference(frames, setup.lo, hi, "svd")
        measured = image["power"][:setup.pixels].astype(np.float64)
        padding = image["power"][setup.pixels:]
        assert len(image["power"]) == setup.tiles * 64
        assert np.all(padding == 0.0), "padding pixels carry power"
        return svd_model.nrmse_db(measured, reference), reference, measured

import bisect
import logging
import os
import random
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
for path in (HERE, HERE.parent, HERE.parent / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import ClockCycles, Timer  # noqa: E402
from cocotb.utils import get_sim_time  # noqa: E402
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db  # noqa: E402
from cocotbext.axi import AxiLiteBus, AxiLiteMaster  # noqa: E402
from pyuvm import uvm_env, uvm_test  # noqa: E402

from board import Board  # noqa: E402
from cycle_watchdog import cycle_limit, own_expected  # noqa: E402
from host_memory import HostMemory  # noqa: E402
from regmap import (ACTIVE_BIT, DEAD_BIT, EVENT_FIELD, REGMAP, RUN_BIT, WAKE_BIT)  # noqa: E402
from scene import Scene  # noqa: E402
from ysr_model import acq as acquisition  # noqa: E402
from ysr_model import ingress, memory, svd  # noqa: E402

CLOCK_NS = 2

# contexts and channels of each build that the top-level tests run, chosen by YSR_TOP_BUILD
BUILD_SIZES = {"simulation": (8, 32), "layout": (2, 16)}
NRMSE_LIMIT_DB = -50.0
AXI_OKAY = 0
AXI_SLVERR = 2


# coverage points

CONTEXTS = list(range(8))
FAULTS = ["none", "short", "overlong", "misorder", "skip", "stall"]
REQUESTS = ["descriptor_read", "status_write", "frame_write", "tile_read", "image_write", "filtered_write"]
ERRORS = ["descriptor", "status", "frame", "tile", "image", "filtered"]
JOB_PHASES = ["none", "gram", "solve", "power"]
DESCRIPTORS = ["ring_buffer", "ring_branch", "ring_end", "image_buffer", "image_branch", "image_end"]
CLASS_NAMES = {0: "descriptor", 1: "status", 2: "frame", 3: "tile", 4: "image", 5: "filtered"}


@CoverPoint("top.firing.fault", xf=lambda grant: grant.fault or "none", bins=FAULTS)
@CoverPoint("top.firing.angle", xf=lambda grant: grant.angle, bins=list(range(3)))
@CoverPoint("top.firing.context", xf=lambda grant: grant.ctx, bins=CONTEXTS)
@CoverCross("top.firing.context_x_fault", items=["top.firing.context", "top.firing.fault"])
def cover_grant(grant):
    pass


@CoverPoint("top.bus.class",
            xf=lambda request: f"{CLASS_NAMES.get(request.traffic_class)}_{'write' if request.write else 'read'}",
            bins=REQUESTS)
def cover_request(request):
    pass


@CoverPoint("top.bus.error", xf=lambda request: CLASS_NAMES.get(request.traffic_class), bins=ERRORS)
@CoverPoint("top.bus.error_context", xf=lambda request: request.ctx, bins=CONTEXTS)
@CoverCross("top.bus.context_x_error", items=["top.bus.error_context", "top.bus.error"])
def cover_bus_error(request):
    pass


@CoverPoint("top.context.event", xf=lambda ctx, event, phase: event, bins=list(range(1, 7)))
@CoverPoint("top.kill.context", xf=lambda ctx, event, phase: ctx, bins=CONTEXTS)
@CoverPoint("top.kill.phase", xf=lambda ctx, event, phase: phase, bins=JOB_PHASES)
@CoverCross("top.kill.context_x_event", items=["top.kill.context", "top.context.event"])
@CoverCross("top.kill.context_x_phase", items=["top.kill.context", "top.kill.phase"])
def cover_kill(ctx, event, phase):
    pass


@CoverPoint("top.clear.context", xf=lambda ctx, phase: ctx, bins=CONTEXTS)
@CoverPoint("top.clear.phase", xf=lambda ctx, phase: phase, bins=JOB_PHASES)
@CoverCross("top.clear.context_x_phase", items=["top.clear.context", "top.clear.phase"])
def cover_clear(ctx, phase):
    pass


@CoverPoint("top.descriptor.kind", xf=lambda ctx, kind: kind, bins=DESCRIPTORS)
@CoverPoint("top.descriptor.context", xf=lambda ctx, kind: ctx, bins=CONTEXTS)
@CoverCross("top.descriptor.context_x_kind", items=["top.descriptor.context", "top.descriptor.kind"])
def cover_descriptor(ctx, kind):
    pass


@CoverPoint("top.frame.outcome", xf=lambda outcome: outcome, bins=["exact", "dropped", "broken"])
def cover_frame(outcome):
    pass


@CoverPoint("top.image.outcome", xf=lambda outcome: outcome, bins=["within", "zero", "stale_wake"])
def cover_image(outcome):
    pass


@CoverPoint("top.scenario", xf=lambda name: name,
            bins=["end_to_end", "backpressure", "reset_traffic", "first_cycle", "beyond_samples", "run_clear",
                  "stale_wake", "window_kill", "write_error", "isolation_flood", "isolation_kill", "credits",
                  "packet_count", "flood_burst", "slow_neighbour", "target_busy", "target_switch",
                  "target_fairness", "bus_error", "program_error"])
def cover_scenario(name):
    pass


def coverage_counts():
    counts = {}
    for name, item in coverage_db.items():
        if not isinstance(item, (CoverPoint, CoverCross)):
            continue
        for key, hits in item.detailed_coverage.items():
            label = "/".join(str(part) for part in key) if isinstance(key, tuple) else str(key)
            counts[(name, label)] = hits
    return counts


def write_coverage(path, counts, baseline):
    # one line per bin: point, bin and the hits of this test alone, separated by tabs
    lines = [f"{name}\t{label}\t{hits - baseline.get((name, label), 0)}"
             for (name, label), hits in sorted(counts.items())]
    Path(path).write_text("\n".join(lines) + "\n")


# host

class Host:
    def __init__(self, dut, clock):
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), clock, dut.rst_n,
                                    reset_active_level=False)
        self.master.write_if.log.setLevel(logging.WARNING)
        self.master.read_if.log.setLevel(logging.WARNING)
        self.on_stop = None

    async def write(self, address, value, expect=AXI_OKAY):
        response = await self.master.write(address, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        if expect is not None and int(response.resp) != expect:
            raise AssertionError(f"write {address:#06x} <= {value:#x}: response {int(response.resp)}, "
                                 f"expected {expect}")
        return int(response.resp)

    async def read(self, address, expect=AXI_OKAY):
        response = await self.master.read(address, 4)
        if expect is not None and int(response.resp) != expect:
            raise AssertionError(f"read {address:#06x}: response {int(response.resp)}, expected {expect}")
        return int.from_bytes(response.data, "little")

    async def write_global(self, name, value, **kwargs):
        return await self.write(REGMAP.global_address(name), value, **kwargs)

    async def read_global(self, name):
        return await self.read(REGMAP.global_address(name))

    async def write_context(self, ctx, name, value, **kwargs):
        return await self.write(REGMAP.context_address(ctx, name), value, **kwargs)

    async def read_context(self, ctx, name):
        return await self.read(REGMAP.context_address(ctx, name))

    async def control(self, ctx):
        value = await self.read_context(ctx, "CONTROL_SET")
        return dict(run=bool(value & RUN_BIT), active=bool(value & ACTIVE_BIT), dead=bool(value & DEAD_BIT),
                    event=(value >> EVENT_FIELD.lsb) & ((1 << EVENT_FIELD.width) - 1), raw=value)

    async def program(self, setup):
        ctx = setup.ctx
        cfg = setup.acq
        regs = REGMAP.context
        write = self.write_context
        for index, entry in enumerate(cfg.angles):
            for word, value in enumerate((entry.origin, entry.dcol, entry.drow)):
                await self.write(REGMAP.table_address(ctx, "ANGLE", index, word), value & 0xFFFFFF)
        for index, weight in enumerate(cfg.window):
            await self.write(REGMAP.table_address(ctx, "WINDOW", index), weight)
        await write(ctx, "CHANNELS", regs["CHANNELS"].pack(channels=cfg.channels, samples=cfg.samples))
        await write(ctx, "GRID", regs["GRID"].pack(cols=cfg.cols, rows=cfg.rows))
        await write(ctx, "GRID_ORIGIN", regs["GRID_ORIGIN"].pack(x0=cfg.grid_x0, z0=cfg.grid_z0))
        await write(ctx, "GRID_STEP", regs["GRID_STEP"].pack(dx=cfg.grid_dx, dz=cfg.grid_dz,
                                                             angles=cfg.angle_count))
        await write(ctx, "ELEMENTS", regs["ELEMENTS"].pack(x0=cfg.elem_x0, pitch=cfg.elem_pitch, fnum=cfg.fnum))
        await write(ctx, "DEMOD", regs["DEMOD"].pack(step=cfg.demod_step, sum_shift=cfg.sum_shift,
                                                     out_shift=cfg.out_shift))
        await write(ctx, "RING_FRAMES", setup.ring_frames)
        await write(ctx, "ENSEMBLE", regs["ENSEMBLE"].pack(frames=setup.frames, hop=setup.hop))
        await write(ctx, "CUTOFF", regs["CUTOFF"].pack(lo=setup.lo, hi=setup.hi))
        await write(ctx, "JACOBI_THRESHOLD", setup.threshold)
        await write(ctx, "JACOBI_TOLERANCE", setup.tolerance)
        await write(ctx, "JACOBI_SWEEPS", setup.sweeps)
        await write(ctx, "WINDOW_BASE", setup.base)
        await write(ctx, "WINDOW_LIMIT", setup.limit)
        await write(ctx, "BUS_LIMITS", regs["BUS_LIMITS"].pack(reads=setup.bus_reads, writes=setup.bus_writes))
        await write(ctx, "RING_CMDPTR", setup.ring_program.command_pointer)
        await write(ctx, "IMAGE_CMDPTR", setup.image_program.command_pointer)
        await write(ctx, "WEIGHT", regs["WEIGHT"].pack(acq=setup.weight_acq, svd=setup.weight_svd))
        await write(ctx, "IRQ_ENABLE", setup.irq_enable)

    async def run(self, ctx):
        await self.write_context(ctx, "CONTROL_SET", RUN_BIT)
        refused = await self.read_context(ctx, "REFUSE_CAUSE")
        state = await self.control(ctx)
        if refused or not state["run"]:
            raise AssertionError(f"run of context {ctx} refused: cause {refused:#x}, control {state['raw']:#x}")

    async def stop(self, ctx):
        if self.on_stop is not None:
            self.on_stop(ctx)
        await self.write_context(ctx, "CONTROL_CLEAR", RUN_BIT)

    async def wake(self, ctx):
        await self.write_context(ctx, "CONTROL_SET", WAKE_BIT)


# environment

class TopEnv(uvm_env):
    def __init__(self, name, parent, dut):
        super().__init__(name, parent)
        self.dut = dut

    def build_phase(self):
        self.clock = self.dut.clk
        self.board = Board("board", self, self.dut, self.clock)
        self.memory = HostMemory("memory", self, self.dut, self.clock)

    def connect_phase(self):
        self.host = Host(self.dut, self.clock)


class TopTest(uvm_test):
    seed = 1

    def build_phase(self):
        self.dut = cocotb.top
        self.env = TopEnv("env", self, self.dut)
        self.errors = []
        self.setups = {}
        self.scenes = {}
        self.cycle_limit = 400_000
        self.rng = random.Random(self.seed)
        self.coverage_baseline = coverage_counts()
        self.clears = []
        self.kills = []

    @property
    def host(self):
        return self.env.host

    @property
    def board(self):
        return self.env.board

    @property
    def memory(self):
        return self.env.memory

    def end_of_elaboration_phase(self):
        self.host.on_stop = lambda ctx: self.clears.append((ctx, self.memory.cycle))

    async def run_phase(self):
        self.raise_objection()
        try:
            # a falling reset edge before the first clock edge, so that no flop or assertion starts from the
            # random initial state of the ports
            self._idle_inputs()
            self.dut.rst_n.value = 1
            await Timer(1, unit="ns")
            self.dut.rst_n.value = 0
            await Timer(1, unit="ns")
            cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
            await self.reset()
            self.board.start()
            self.memory.start()
            cocotb.start_soon(self._watchdog())
            if os.environ.get("YSR_PROGRESS_CYCLES"):
                cocotb.start_soon(self._progress(int(os.environ["YSR_PROGRESS_CYCLES"])))
            await self.scenario()
        finally:
            self.drop_objection()

    def check_phase(self):
        self.watchdog_report()
        self.sample_coverage()
        problems = self.errors + self.board.log_errors + self.memory.violations
        if problems:
            for problem in problems[:40]:
                self.logger.error(problem)
            raise AssertionError(f"{len(problems)} check failures, first: {problems[0]}")

    def sample_coverage(self):
        for request in self.memory.requests:
            cover_request(request)
            if self.memory.errored(request):
                cover_bus_error(request)
            if not request.write and request.traffic_class == 0:
                for kind in self.descriptor_kinds(request):
                    cover_descriptor(request.ctx, kind)
        for grant in self.board.history + self.board.grants:
            cover_grant(grant)
        for ctx, cycle in self.clears:
            cover_clear(ctx, self.job_phase(ctx, cycle))
        for ctx, event, cycle in self.kills:
            cover_kill(ctx, event, self.job_phase(ctx, cycle))
        folder = os.environ.get("YSR_BUILD_DIR", os.getcwd())
        write_coverage(os.path.join(folder, f"coverage_{type(self).__name__}.tsv"), coverage_counts(),
                       self.coverage_baseline)

    def note_kill(self, ctx, event, since=0):
        # the kill is placed at the first failing request of the context, or where dead was first read; a test
        # that arms an error range while the context runs passes the arming cycle as since, because requests
        # issued before it fall inside the range as well
        failing = [r.cycle for r in self.memory.requests_of(ctx) if r.cycle >= since and self.memory.errored(r)]
        self.kills.append((ctx, event, min(failing) if failing else self.memory.cycle))

    def job_phase(self, ctx, cycle):
        # from the context's own requests: tile reads up to one pass of N rows per tile are the Gram phase, a
        # completed pass with no further read the solve, and a second pass and the image writes the power phase
        setup = self.setups.get(ctx)
        if setup is None:
            return "none"
        tiles = memory.frame_bytes(setup.pixels) // memory.TILE_BYTES
        reads = 0
        image_bursts = 0
        origin = self.job_origin(ctx, cycle)
        for request in self.memory.requests_of(ctx):
            if request.cycle > cycle:
                break
            if request.cycle < origin:
                continue
            if not request.write and request.traffic_class == 3:
                if image_bursts:
                    reads, image_bursts = 0, 0
                reads += 1
            elif request.write and request.traffic_class == 4:
                image_bursts += 1
                if image_bursts == tiles:
                    reads, image_bursts = 0, 0
        if image_bursts:
            return "power"
        if reads == 0:
            return "none"
        if reads < setup.frames * tiles:
            return "gram"
        if reads == setup.frames * tiles:
            return "solve"
        return "power"

    def job_origin(self, ctx, cycle):
        # first cycle whose requests count towards the job phase at cycle; a test that restarts a context
        # after a kill gives the cycle of that run set
        return 0

    def descriptor_kinds(self, request):
        setup = self.setups.get(request.ctx)
        if setup is None:
            return []
        kinds = []
        for name, program in (("ring", setup.ring_program), ("image", setup.image_program)):
            for address, count in program.blocks:
                for index in range(count):
                    where = address + memory.DESCRIPTOR_BYTES * index
                    if not request.address <= where < request.address + request.bytes:
                        continue
                    if index < count - 1:
                        kinds.append(f"{name}_buffer")
                        continue
                    offset = where - request.address
                    branch = int.from_bytes(request.data[offset + 8:offset + 12], "little")
                    kinds.append(f"{name}_branch" if branch & 15 else f"{name}_end")
        return kinds

    async def scenario(self):
        raise NotImplementedError

    def _idle_inputs(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.fire_ready.value = 0
        for name in ("s_axis_rf_tvalid", "s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid", "s_axil_bready",
                     "s_axil_rready", "m_axi_awready", "m_axi_wready", "m_axi_bvalid", "m_axi_arready",
                     "m_axi_rvalid"):
            getattr(dut, name).value = 0

    async def reset(self, cycles=8):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, 4)

    def watchdog_limit(self):
        # expected_cycles were measured on the simulation build; another build, and a test without a figure of
        # its own, keep cycle_limit
        expected = own_expected(self)
        if expected is None or os.environ.get("YSR_TOP_BUILD", "simulation") != "simulation":
            return self.cycle_limit
        return cycle_limit(expected)

    async def _watchdog(self):
        self.watchdog_start = get_sim_time("ns")
        self.watchdog_cycles = self.watchdog_limit()
        await ClockCycles(self.dut.clk, self.watchdog_cycles)
        raise AssertionError(f"cycle watchdog: test still running after {self.watchdog_cycles} cycles "
                             f"({own_expected(self)} expected)")

    def watchdog_report(self):
        if getattr(self, "watchdog_start", None) is not None:
            used = round((get_sim_time("ns") - self.watchdog_start) / CLOCK_NS)
            self.logger.info(f"cycle watchdog: {used} cycles used of {self.watchdog_cycles} "
                             f"({own_expected(self)} expected)")

    async def _progress(self, every):
        # a gate-level run is slow enough that a run cut short must still tell how far it got
        start = time.monotonic()
        while True:
            await ClockCycles(self.dut.clk, every)
            groups = len([g for g in self.board.grants if g.angle == 0])
            done = ", ".join(f"context {ctx} {self.frames_written(setup)} frames {self.images_done(setup)} images"
                             for ctx, setup in self.setups.items())
            self.logger.info(f"progress: cycle {self.memory.cycle}, {time.monotonic() - start:.0f} s, "
                             f"{groups} groups granted, {done or 'no context started'}")

    # setup helpers

    def add_context(self, setup, scene=None):
        scene = scene or Scene(self.seed, setup)
        self.setups[setup.ctx] = setup
        self.scenes[setup.ctx] = scene
        self.board.scenes[setup.ctx] = scene
        self.memory.windows[setup.ctx] = (setup.base, setup.limit)
        self.load_programs(setup)
        return scene

    def load_programs(self, setup):
        for program in (setup.ring_program, setup.image_program):
            for address, data in program.writes():
                self.memory.write_bytes(address, data)
        for buffer in setup.ring + setup.images:
            self.memory.write_bytes(buffer.address, bytes(buffer.req_count))
            self.memory.forget(buffer.address, buffer.req_count)

    async def build_sizes(self):
        # the contexts and channels of the build under test, which differ between the RTL and a netlist
        fields = REGMAP.globals["BUILD"].unpack(await self.host.read_global("BUILD"))
        sizes = (fields["CONTEXTS"], fields["CHANNELS"])
        build = os.environ.get("YSR_TOP_BUILD", "simulation")
        if sizes != BUILD_SIZES[build]:
            self.errors.append(f"BUILD reads {sizes[0]} contexts and {sizes[1]} channels, the {build} build has "
                               f"{BUILD_SIZES[build][0]} and {BUILD_SIZES[build][1]}")
        return sizes

    async def start_context(self, setup, scene=None):
        self.add_context(setup, scene)
        await self.host.program(setup)
        await self.host.run(setup.ctx)

    async def wait_for(self, predicate, what, cycles=200_000, step=64):
        waited = 0
        while not await predicate():
            if waited >= cycles:
                raise AssertionError(f"watchdog: {what} not reached within {cycles} cycles")
            await ClockCycles(self.dut.clk, step)
            waited += step

    # observation

    def frames_written(self, setup):
        count = 0
        size = memory.frame_bytes(setup.pixels)
        while True:
            address = setup.frame_address(count)
            if address is None or not self.memory.region_written(address, size):
                return count
            count += 1

    def captured_frame(self, setup, number):
        address = setup.frame_address(number)
        data = self.memory.read_bytes(address, memory.frame_bytes(setup.pixels))
        if not memory.frame_padding_clear(data, setup.pixels):
            self.errors.append(f"context {setup.ctx} frame {number}: padding not zero")
        if self.memory.region_rewritten(address, len(data)):
            self.errors.append(f"context {setup.ctx} frame {number}: slot written more than once")
        return memory.unpack_frame(data, setup.pixels)

    def image_status(self, setup, number):
        if number >= len(setup.images):
            return None
        address = setup.image_program.buffer_address(number) + 12
        return memory.parse_status(self.memory.read_word(address))

    def images_done(self, setup):
        count = 0
        while True:
            status = self.image_status(setup, count)
            if status is None or not status.complete:
                return count
            count += 1

    async def wait_frames(self, setup, count, cycles=200_000):
        async def enough():
            return self.frames_written(setup) >= count

        await self.wait_for(enough, f"{count} frames of context {setup.ctx}", cycles)

    async def wait_images(self, setup, count, cycles=300_000):
        async def enough():
            return self.images_done(setup) >= count

        await self.wait_for(enough, f"{count} images of context {setup.ctx}", cycles, step=256)

    # checks

    def model_frames(self, ctx, result):
        # groups whose every grant ended with a full token, as paired by the ingress model, each with the
        # board grants whose packets filled its angles; a misordered packet fills another grant's angle
        sent = sorted((g for g in self.board.grants if g.start_cycle >= 0 and g.end_cycle >= 0),
                      key=lambda g: g.start_cycle)
        starts = [g.start_cycle for g in sent]
        angles = self.board.configs(ctx).angle_count
        groups = {}
        for record in result.grants:
            if record.ctx != ctx:
                continue
            sender = None
            if record.outcome == "full":
                packet = result.packets[record.packet]
                index = bisect.bisect_right(starts, packet.start) - 1
                if index >= 0 and packet.start <= sent[index].end_cycle:
                    sender = sent[index]
            groups.setdefault(record.key.group, {})[record.key.angle] = sender
        return [(group, [senders[a] for a in range(angles)]) for group, senders in sorted(groups.items())
                if len(senders) == angles and all(senders.values())]

    def check_model_frames(self, setup, result):
        # the frames written must be exactly those of the model's full groups, beamformed from the packets
        # that filled them
        scene = self.scenes[setup.ctx]
        expected = self.model_frames(setup.ctx, result)
        count = self.frames_written(setup)
        if count != len(expected):
            self.errors.append(f"context {setup.ctx}: {count} frames written, {len(expected)} groups complete in "
                               f"the ingress model")
        captured = []
        for number in range(min(count, len(expected))):
            group, senders = expected[number]
            frame = self.captured_frame(setup, number)
            captured.append(frame)
            reference = acquisition.acquire_group([scene.rf(g.group, g.angle) for g in senders], setup.acq)
            if np.array_equal(frame, reference):
                cover_frame("exact")
            else:
                self.errors.append(self._frame_difference(setup, number, group, reference, frame))
        return captured

    def check_frames(self, setup, allowed_skips=0, required=1):
        # written frames must be the model frames of complete groups, in order, skipping only dropped groups
        scene = self.scenes[setup.ctx]
        count = self.frames_written(setup)
        if count < required:
            self.errors.append(f"context {setup.ctx}: {count} frames written, {required} required")
        candidates = self.board.complete_groups(setup.ctx)
        captured = []
        position = 0
        skips = 0
        for number in range(count):
            frame = self.captured_frame(setup, number)
            captured.append(frame)
            matched = False
            while position < len(candidates):
                group = candidates[position]
                position += 1
                expected = scene.frame(group)
                if np.array_equal(frame, expected):
                    matched = True
                    cover_frame("exact")
                    break
                if skips >= allowed_skips:
                    self.errors.append(self._frame_difference(setup, number, group, expected, frame))
                    matched = True
                    break
                skips += 1
                cover_frame("dropped")
            if not matched:
                self.errors.append(f"context {setup.ctx} frame {number}: no granted complete group left to match")
        for grant in self.board.grants:
            if grant.ctx == setup.ctx and grant.fault:
                cover_frame("broken")
        return captured

    def _frame_difference(self, setup, number, group, expected, seen):
        wrong = np.nonzero(np.any(expected != seen, axis=1))[0]
        pixel = int(wrong[0])
        return (f"context {setup.ctx} frame {number} (group {group}): {wrong.size} pixels differ, first at walk "
                f"position {pixel}: expected {tuple(expected[pixel])}, seen {tuple(seen[pixel])}")

    def check_images(self, setup, frames, required=1):
        done = self.images_done(setup)
        if done < required:
            self.errors.append(f"context {setup.ctx}: {done} images written, {required} required")
        results = []
        for number in range(done):
            start = number * setup.hop
            if start + setup.frames > len(frames):
                self.errors.append(f"context {setup.ctx} image {number}: written before its ensemble's frames")
                continue
            status = self.image_status(setup, number)
            expected_rest = setup.images[number].req_count - memory.image_bytes(setup.pixels)
            if status.res_count != expected_rest or status.reserved:
                self.errors.append(f"context {setup.ctx} image {number}: status {status}")
            data = self.memory.read_bytes(setup.images[number].address, memory.image_bytes(setup.pixels))
            image = memory.unpack_image(data, setup.pixels)
            if any(data[4 * setup.pixels:]):
                self.errors.append(f"context {setup.ctx} image {number}: padding not zero")
            ensemble = np.stack(frames[start:start + setup.frames])
            reference = svd.power_doppler_reference(ensemble, setup.lo, setup.hi)
            error = svd.nrmse_db(image, reference)
            results.append(error)
            if not np.any(reference):
                cover_image("zero")
                if np.any(image):
                    self.errors.append(f"context {setup.ctx} image {number}: nonzero image of a zero ensemble")
            elif error > NRMSE_LIMIT_DB:
                self.errors.append(f"context {setup.ctx} image {number}: NRMSE {error:.1f} dB above "
                                   f"{NRMSE_LIMIT_DB} dB")
            else:
                cover_image("within")
        return results

    def ingress(self, doomed=()):
        # the ingress model over this epoch's grants and beats; doomed contexts are treated as dead throughout,
        # which releases their slots at the earliest point the rules allow
        counts = {ctx: ingress.packet_beats(setup.acq.channels, setup.acq.samples)
                  for ctx, setup in self.setups.items()}
        grants = [ingress.GrantRecord(g.ctx, g.angle, g.cycle, g.offered, key=g) for g in self.board.grants
                  if g.fault != "invalid"]
        model = ingress.Ingress(counts, self.board.fire_timeout, dead=doomed)
        return model.run(grants, self.board.beats, self.board.cycle)

    def check_credits(self, contexts, doomed=()):
        # as seen at the ports: grants in angle order, at most three firings granted and not yet delivered or
        # retired by the rules of the ingress model
        result = self.ingress(doomed)
        peak, cycle = ingress.in_flight_peak(result, self.board.cycle)
        self.logger.info(f"at most {peak} firings granted and not yet delivered or retired")
        if peak > 3:
            self.errors.append(f"more than three firings granted and not yet delivered or retired ({peak} at "
                               f"cycle {cycle})")
        for ctx in contexts:
            setup = self.setups[ctx]
            started = [g for g in self.board.grants if g.ctx == ctx and g.angle == 0]
            images = self.images_done(setup)
            # a broken group gives its ring frame back when it closes
            broken = {r.key.group for r in result.grants if r.ctx == ctx and r.outcome != "full"}
            if len(started) > setup.ring_frames + setup.hop * (images + 1) + len(broken):
                self.errors.append(f"context {ctx}: {len(started)} groups granted with a ring of "
                                   f"{setup.ring_frames}, {images} images and {len(broken)} broken groups")
        return result

    def granted_groups(self, ctx, grants=None):
        grants = self.board.grants if grants is None else grants
        return len([g for g in grants if g.ctx == ctx and g.angle == 0])

    async def group_counters(self, ctx):
        return (await self.host.read_context(ctx, "GROUPS_DONE"), await self.host.read_context(ctx, "PIXEL_FIRINGS"))

    async def check_group_counters(self, ctx, base=(0, 0), unpresented=0, grants=None):
        # every group whose angle 0 was granted closes once, broken or not, and every grant adds one grid of
        # pixel-firings; a kill can leave up to two admitted groups that are never presented and close on empty
        # tokens, which is the allowance given by unpresented
        grants = self.board.grants if grants is None else grants
        groups = self.granted_groups(ctx, grants)
        firings = len([g for g in grants if g.ctx == ctx and g.fault != "invalid"])
        done, pixel_firings = await self.group_counters(ctx)
        done -= base[0]
        pixel_firings -= base[1]
        self.logger.info(f"context {ctx}: GROUPS_DONE {done} for {groups} groups granted, PIXEL_FIRINGS "
                         f"{pixel_firings} for {firings} grants")
        if not groups <= done <= groups + unpresented:
            allowed = f"{groups}" if not unpresented else f"{groups} to {groups + unpresented}"
            self.errors.append(f"context {ctx} GROUPS_DONE counts {done} groups, expected {allowed} for "
                               f"{groups} groups granted")
        expected = firings * self.setups[ctx].pixels
        if pixel_firings != expected:
            self.errors.append(f"context {ctx} PIXEL_FIRINGS counts {pixel_firings}, expected {expected} for "
                               f"{firings} grants of {self.setups[ctx].pixels} pixels")

    async def check_ingress_counters(self, result, contexts):
        for ctx in contexts:
            await self.check_counters(ctx, firings_lost=result.lost.get(ctx, 0),
                                      packets_discarded=result.discarded.get(ctx, 0))

    async def check_counters(self, ctx, **expected):
        for name, value in expected.items():
            seen = await self.host.read_context(ctx, name.upper())
            if callable(value):
                if not value(seen):
                    self.errors.append(f"context {ctx} {name.upper()} = {seen} fails its check")
            elif seen != value:
                self.errors.append(f"context {ctx} {name.upper()} = {seen}, expected {value}")

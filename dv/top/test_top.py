import random

import cocotb
import numpy as np
import pyuvm
from cocotb.regression import Test, TestGenerator
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiStreamFrame

from tb import AXI_SLVERR, NRMSE_LIMIT_DB, TopTest, cover_image, cover_scenario
from regmap import (DEAD_BIT, EVENT_DATA_WRITE, EVENT_DESCRIPTOR_READ, EVENT_PROGRAM, EVENT_STATUS_WRITE,
                    EVENT_WINDOW, IRQ_DEAD, IRQ_IMAGE_DONE, IRQ_IMAGE_DROPPED, IRQ_PACKET_DISCARDED,
                    IRQ_RUN_REFUSED, IRQ_STOPPED, REGMAP, RUN_BIT)
from scene import ContextSetup, Scene, default_acq
import test_top_filtered
import test_top_filtered_drain
from ysr_model import acq, memory, svd

REFUSE_DEAD = REGMAP.field("REFUSE_CAUSE", "DEAD").mask
REFUSE_ACTIVE = REGMAP.field("REFUSE_CAUSE", "ACTIVE").mask


class SingleContextTest(TopTest):
    async def end_to_end(self, setup, groups, images, scene=None):
        self.board.stop_after[setup.ctx] = groups
        base = await self.group_counters(setup.ctx)
        await self.start_context(setup, scene)
        await self.wait_frames(setup, groups)
        await self.wait_images(setup, images)
        await ClockCycles(self.dut.clk, 200)
        frames = self.check_frames(setup, required=groups)
        self.check_images(setup, frames, required=images)
        self.check_credits([setup.ctx])
        await self.check_group_counters(setup.ctx, base)
        return frames

    async def wait_state(self, ctx, key, value, cycles=100_000):
        async def reached():
            return (await self.host.control(ctx))[key] == value

        await self.wait_for(reached, f"context {ctx} {key} = {value}", cycles, step=128)


@pyuvm.test()
class EndToEnd(SingleContextTest):
    expected_cycles = 22_500

    async def scenario(self):
        cover_scenario("end_to_end")
        identifier = await self.host.read_global("ID")
        if identifier != REGMAP.globals["ID"].reset:
            self.errors.append(f"ID reads {identifier:#x}")
        _, channels = await self.build_sizes()
        setup = ContextSetup(0, default_acq(channels=channels))
        await self.end_to_end(setup, groups=16, images=2)
        await self.check_counters(0, frames_written=16, images_written=2, firings_lost=0, packets_discarded=0,
                                  frames_dropped=0, images_dropped=0, jobs_done=2)

        cause = await self.host.read_context(0, "IRQ_CAUSE")
        if not cause & IRQ_IMAGE_DONE or not int(self.dut.irq.value):
            self.errors.append(f"image done did not raise the interrupt: cause {cause:#x}, irq {self.dut.irq.value}")
        status = await self.host.read_global("IRQ_STATUS")
        if not status & 1:
            self.errors.append(f"IRQ_STATUS {status:#x} lacks context 0")
        await self.host.write_context(0, "IRQ_CAUSE", 0xFF)
        await ClockCycles(self.dut.clk, 4)
        if int(self.dut.irq.value):
            self.errors.append("irq still high after every cause was cleared")

        started = len([g for g in self.board.grants if g.angle == 0])
        await self.host.stop(0)
        self.board.hold = False
        self.board.stop_after.clear()
        await self.wait_state(0, "active", False)
        await ClockCycles(self.dut.clk, 2000)
        late = len([g for g in self.board.grants if g.angle == 0]) - started
        if late > 2:
            self.errors.append(f"{late} groups granted after run was cleared")
        await self.check_group_counters(0)


class RandomTest(SingleContextTest):
    def random_setup(self, rng):
        cols = rng.choice([8, 16, 24])
        rows = rng.choice([r for r in range(6, 18) if cols * r >= 64])
        cfg = default_acq(channels=rng.choice([16, 32]), samples=rng.choice([48, 64, 96]), cols=cols, rows=rows)
        cfg.angles = cfg.angles[:rng.choice([1, 2, 3])]
        cfg.demod_step = rng.randrange(0, 1 << 16)
        cfg.grid_dx = rng.randint(8, 31)
        cfg.grid_dz = rng.randint(8, 31)
        cfg.grid_x0 = -cfg.grid_dx * cols // 2
        cfg.fnum = rng.randint(16, 80)
        cfg.window = [rng.randrange(1 << 16) for _ in range(64)]
        frames = rng.choice([8, 12, 16])
        hop = rng.choice([frames // 2, frames])
        setup = ContextSetup(0, cfg, frames=frames, hop=hop, lo=1, hi=frames, ring_frames=frames + hop,
                             frames_per_buffer=rng.choice([1, 2, 3]), ring_block=rng.randint(1, 8),
                             image_block=rng.randint(1, 8), ring_buffers=48)
        return setup

    async def scenario(self):
        cover_scenario("backpressure")
        rng = random.Random(self.seed)
        self.board.rng.seed(self.seed)
        self.memory.rng.seed(self.seed)
        self.board.ready_probability = 0.7
        self.board.max_start_delay = 150
        self.memory.set_backpressure(0.3)
        self.memory.set_latency(0.2, 40)
        setup = self.random_setup(rng)
        scene = None
        if rng.random() < 0.5:
            scene = Scene(self.seed, setup, random_amplitude=800)
        groups = setup.frames + setup.hop
        await self.end_to_end(setup, groups=groups, images=2, scene=scene)
        await self.check_counters(0, firings_lost=0, packets_discarded=0, frames_dropped=0)


@pyuvm.test()
class RandomSeed1(RandomTest):
    expected_cycles = 17_300
    seed = 11


@pyuvm.test()
class RandomSeed2(RandomTest):
    expected_cycles = 13_400
    seed = 12


@pyuvm.test()
class RandomSeed3(RandomTest):
    expected_cycles = 13_400
    seed = 13


@pyuvm.test()
class FiringFaults(SingleContextTest):
    expected_cycles = 33_800
    seed = 21

    async def scenario(self):
        cover_scenario("credits")
        await self.host.write_global("FIRE_TIMEOUT", 3000)
        self.board.fire_timeout = 3000
        self.board.plan.rate = 0.12
        self.board.plan.contexts = (0,)
        self.board.plan.kinds = ("short", "overlong", "misorder", "skip")
        self.board.rng.seed(self.seed)
        setup = ContextSetup(0, ring_frames=16)
        self.board.stop_after[0] = 40
        await self.start_context(setup)

        async def settled():
            return len([g for g in self.board.grants if g.angle == 0]) >= 40 and not self.board.pending

        await self.wait_for(settled, "40 groups granted and sent", 400_000, step=256)
        await ClockCycles(self.dut.clk, 6000)
        faults = [g for g in self.board.grants if g.fault]
        if not faults:
            self.errors.append("fault plan produced no faulty firing")
        result = self.check_credits([0])
        frames = self.check_model_frames(setup, result)
        self.check_images(setup, frames, required=0)
        await self.check_ingress_counters(result, [0])
        kinds = {kind: len([g for g in faults if g.fault == kind]) for kind in self.board.plan.kinds}
        self.logger.info(f"faults {kinds}, model FIRINGS_LOST {result.lost.get(0, 0)}, "
                         f"PACKETS_DISCARDED {result.discarded.get(0, 0)}")
        written = await self.host.read_context(0, "FRAMES_WRITTEN")
        if written != len(frames):
            self.errors.append(f"FRAMES_WRITTEN {written}, {len(frames)} frames seen in memory")
        await self.check_group_counters(0)


class PacketFaultCount(SingleContextTest):
    # one faulty firing in an otherwise clean run; it must count once in each counter
    fault = ""
    seed = 22
    angles = 3

    async def scenario(self):
        cover_scenario("packet_count")
        cfg = default_acq()
        cfg.angles = cfg.angles[:self.angles]
        setup = ContextSetup(0, cfg, ring_frames=16)
        self.board.rng.seed(self.seed)
        self.board.plan.fixed[(0, 2, min(1, self.angles - 1))] = self.fault
        self.board.stop_after[0] = 6
        await self.start_context(setup)

        async def settled():
            return len([g for g in self.board.grants if g.angle == 0]) >= 6 and not self.board.pending

        await self.wait_for(settled, "6 groups granted and sent", 200_000, step=256)
        await ClockCycles(self.dut.clk, 3000)
        frames = self.check_frames(setup, required=5)
        if len(frames) != 5:
            self.errors.append(f"{len(frames)} frames written, expected the 5 intact groups")
        result = self.check_credits([0])
        if result.lost.get(0, 0) != 1 or result.discarded.get(0, 0) != 1:
            self.errors.append(f"model counts {result.lost} lost and {result.discarded} discarded for one "
                               f"{self.fault} packet")
        await self.check_counters(0, firings_lost=1, packets_discarded=1, frames_written=5)
        await self.check_group_counters(0)


@pyuvm.test()
class ShortPacketCount(PacketFaultCount):
    expected_cycles = 6_990
    fault = "short"


@pyuvm.test()
class OverlongPacketCount(PacketFaultCount):
    expected_cycles = 6_990
    fault = "overlong"


@pyuvm.test()
class OverlongPacketOneAngle(PacketFaultCount):
    # with one angle the next group's grant has the same TUSER, so the beats past the count must not take it
    expected_cycles = 4_400
    fault = "overlong"
    angles = 1


@pyuvm.test()
class BeyondSamples(SingleContextTest):
    expected_cycles = 15_500

    async def scenario(self):
        cover_scenario("beyond_samples")
        cfg = default_acq(samples=40, rows=24)
        cfg.angles = [acq.AngleEntry(-9000, 0, 0), acq.AngleEntry(4000, -60, 30), acq.AngleEntry(0, 0, 0)]
        setup = ContextSetup(0, cfg, frames=8, hop=8, hi=8)
        valid = [acq.lane_controls(cfg, entry, cfg.channels)["valid"] for entry in cfg.angles]
        negative = [acq.lane_controls(cfg, entry, cfg.channels)["delay"] < 0 for entry in cfg.angles]
        late = [(acq.lane_controls(cfg, entry, cfg.channels)["sample"] + 1 > cfg.samples - 1) for entry in cfg.angles]
        if not (any(v.any() for v in valid) and any(n.any() for n in negative) and any(t.any() for t in late)):
            raise AssertionError("stimulus does not reach delays before and beyond the recorded samples")
        await self.end_to_end(setup, groups=8, images=1)


@pyuvm.test()
class ResetInTraffic(SingleContextTest):
    expected_cycles = 15_600

    async def scenario(self):
        cover_scenario("reset_traffic")
        setup = ContextSetup(0)
        self.board.stop_after[0] = 16
        await self.start_context(setup)
        await self.wait_frames(setup, 3)
        await Timer(self.rng.randint(1, 2 * 1000 - 1), unit="ps")
        self.dut.rst_n.value = 0
        for _ in range(6):
            await RisingEdge(self.dut.clk)
            self.check_quiet_in_reset()
        self.board.reset_state(clear_history=True)
        self.board.hold = False

        # every port in the first cycle after release
        self.dut.rst_n.value = 1
        read = cocotb.start_soon(self.host.read_global("ID"))
        stray = AxiStreamFrame(tdata=bytes(64 * 2), tuser=acq.rf_user(3, 0))
        await self.board.source.send(stray)
        identifier = await read
        if identifier != REGMAP.globals["ID"].reset:
            self.errors.append(f"ID reads {identifier:#x} after reset")
        state = await self.host.control(0)
        if state["run"] or state["active"] or state["dead"]:
            self.errors.append(f"context 0 control {state['raw']:#x} after reset")
        for name in ("FRAMES_WRITTEN", "IMAGES_WRITTEN", "FIRINGS_LOST"):
            value = await self.host.read_context(0, name)
            if value:
                self.errors.append(f"{name} = {value} after reset")
        await ClockCycles(self.dut.clk, 200)
        await self.check_counters(3, packets_discarded=1)

        fresh = ContextSetup(0)
        fresh.rebuild_programs(ring_descriptor_offset=0x400, image_descriptor_offset=0xC00,
                               ring_data_offset=0x40000, image_data_offset=0xC0000)
        await self.end_to_end(fresh, groups=8, images=1)

    def check_quiet_in_reset(self):
        for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
                     "s_axis_rf_tready", "fire_valid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid",
                     "m_axi_bready", "m_axi_rready"):
            if str(getattr(self.dut, name).value) != "0":
                self.errors.append(f"{name} = {getattr(self.dut, name).value} while rst_n is low")


@pyuvm.test()
class FirstCycleAfterReset(ResetInTraffic):
    expected_cycles = 12_400

    async def scenario(self):
        cover_scenario("first_cycle")
        self.dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.clk)
            self.check_quiet_in_reset()
        self.dut.rst_n.value = 1
        read = cocotb.start_soon(self.host.read_global("ID"))
        write = cocotb.start_soon(self.host.write_global("QUANTUM", 0x800))
        await self.board.source.send(AxiStreamFrame(tdata=bytes(64), tuser=acq.rf_user(2, 1)))
        if await read != REGMAP.globals["ID"].reset:
            self.errors.append("ID read in the first cycle after reset returned a wrong value")
        await write
        if await self.host.read_global("QUANTUM") != 0x800:
            self.errors.append("QUANTUM write in the first cycle after reset was lost")
        await ClockCycles(self.dut.clk, 100)
        await self.check_counters(2, packets_discarded=1)
        await self.end_to_end(ContextSetup(0), groups=8, images=1)


@pyuvm.test()
class RunClearedMidEnsemble(SingleContextTest):
    expected_cycles = 17_000

    async def scenario(self):
        cover_scenario("run_clear")
        setup = ContextSetup(0)
        await self.start_context(setup)
        # up to two admitted groups and the groups already in the pipeline still finish after the clear
        await self.wait_frames(setup, 2)
        started = len([g for g in self.board.grants if g.angle == 0])
        await self.host.stop(0)
        await self.wait_state(0, "active", False)
        late = len([g for g in self.board.grants if g.angle == 0]) - started
        if late > 2:
            self.errors.append(f"{late} groups granted after run was cleared")
        frames = self.check_frames(setup, required=2)
        if len(frames) >= setup.frames:
            self.errors.append(f"{len(frames)} frames written; the test needs the clear before frame {setup.frames}")
        if self.images_done(setup):
            self.errors.append("an image was written for an ensemble abandoned by run clear")
        self.check_credits([0])
        await self.check_group_counters(0)

        self.board.reset_state(clear_history=True)
        fresh = ContextSetup(0)
        fresh.rebuild_programs(ring_descriptor_offset=0x400, image_descriptor_offset=0xC00,
                               ring_data_offset=0x40000, image_data_offset=0xC0000)
        await self.end_to_end(fresh, groups=8, images=1)


@pyuvm.test()
class WakeAfterStalePrefetch(SingleContextTest):
    expected_cycles = 23_500

    async def scenario(self):
        cover_scenario("stale_wake")
        setup = ContextSetup(0, ring_buffers=4, frames_per_buffer=2, ring_block=4, image_buffers=1, image_block=1)
        await self.start_context(setup)
        await self.wait_images(setup, 1)

        async def dropping():
            return await self.host.read_context(0, "FRAMES_DROPPED") >= 1

        await self.wait_for(dropping, "a frame dropped at the end of the ring program", 50_000)
        await ClockCycles(self.dut.clk, 300)

        ring_extra = memory.ring_buffers(setup.base + 0x40000, setup.pixels, 4, 2)
        image_extra = memory.image_buffers(setup.base + 0xC0000, setup.pixels, 1)
        for buffer in ring_extra + image_extra:
            self.memory.write_bytes(buffer.address, bytes(buffer.req_count))
        ring_branch = memory.append_block(setup.ring_program, setup.base + 0x400, ring_extra)
        image_branch = memory.append_block(setup.image_program, setup.base + 0xC00, image_extra)
        for address, data in setup.ring_program.writes() + setup.image_program.writes():
            if address in (setup.base + 0x400 + 16 * k for k in range(4)) or address == setup.base + 0xC00:
                self.memory.write_bytes(address, data)
        for address, word in (ring_branch, image_branch):
            self.memory.write_bytes(address, word.to_bytes(4, "little"))
        dropped_before_wake = await self.host.read_context(0, "FRAMES_DROPPED")
        await self.host.wake(0)
        setup.ring.extend(ring_extra)
        setup.images.extend(image_extra)

        await self.wait_images(setup, 2)
        dropped = await self.host.read_context(0, "FRAMES_DROPPED")
        frames = self.check_frames(setup, allowed_skips=dropped, required=16)
        self.check_images(setup, frames, required=2)
        # the ring program reports its own drops; image 1's ensemble starts at the first frame after the drop,
        # so neither its drop-before nor its gap bit is set
        ring_status = memory.parse_status(self.memory.read_word(setup.ring_program.buffer_address(4) + 12))
        status = self.image_status(setup, 1)
        if not ring_status.drop_before:
            self.errors.append(f"first ring buffer after the wake {ring_status}: drop-before expected")
        elif status.drop_before or status.gap:
            self.errors.append(f"image 1 status {status}: neither drop-before nor gap expected")
        else:
            cover_image("stale_wake")
        if dropped < dropped_before_wake:
            self.errors.append("FRAMES_DROPPED went down")
        self.check_credits([0])


class KillTest(SingleContextTest):
    async def kill_and_recover(self, setup, event, good_frames, when_inactive=None):
        await self.start_context(setup)

        async def dead():
            return (await self.host.control(0))["dead"]

        await self.wait_for(dead, f"context {setup.ctx} dead", 200_000, step=128)
        state = await self.host.control(0)
        self.note_kill(0, state["event"])
        if state["event"] != event:
            self.errors.append(f"event {state['event']:#x}, expected {event:#x}")
        cause = await self.host.read_context(0, "IRQ_CAUSE")
        if not cause & IRQ_DEAD or not int(self.dut.irq.value):
            self.errors.append(f"dead cause not raised: IRQ_CAUSE {cause:#x}")
        started = len([g for g in self.board.grants if g.angle == 0])
        await ClockCycles(self.dut.clk, 3000)
        late = len([g for g in self.board.grants if g.angle == 0]) - started
        if late > 1:
            self.errors.append(f"{late} groups granted to a dead context")
        allowed = good_frames if isinstance(good_frames, range) else range(good_frames, good_frames + 1)
        frames = self.check_frames(setup, required=allowed.start)
        if len(frames) not in allowed:
            self.errors.append(f"{len(frames)} frames written, {list(allowed)} expected before the kill")

        await self.host.write_context(0, "CONTROL_CLEAR", DEAD_BIT, expect=None)
        if not (await self.host.control(0))["dead"]:
            self.errors.append("dead cleared while run was still set")
        await self.host.stop(0)
        await self.wait_state(0, "active", False)
        await self.check_group_counters(0, unpresented=2)
        if when_inactive is not None:
            await when_inactive()
        await self.host.write_context(0, "CONTROL_CLEAR", DEAD_BIT)
        if (await self.host.control(0))["dead"]:
            self.errors.append("dead not cleared with run clear and active low")


@pyuvm.test()
class WindowViolation(KillTest):
    expected_cycles = 9_240

    async def scenario(self):
        cover_scenario("window_kill")
        setup = ContextSetup(0, frames=16, hop=16, hi=16, ring_frames=32)
        setup.ring[3].address = setup.limit
        sizes = memory.block_split(setup.ring_buffers, setup.ring_block)
        blocks = [setup.base + 0x80 * k for k in range(len(sizes))]
        setup.ring_program = memory.build_program(setup.ring, blocks, sizes)
        await self.kill_and_recover(setup, EVENT_WINDOW, good_frames=3 * setup.frames_per_buffer)


@pyuvm.test()
class WriteErrorResponse(KillTest):
    expected_cycles = 7_650

    async def scenario(self):
        cover_scenario("write_error")
        setup = ContextSetup(0, frames=16, hop=16, hi=16, ring_frames=32)
        bad = setup.ring[2]
        self.memory.error_ranges.append((bad.address, bad.address + bad.req_count, "write"))
        await self.kill_and_recover(setup, EVENT_DATA_WRITE, good_frames=2 * setup.frames_per_buffer)


@pyuvm.test()
class DescriptorReadError(KillTest):
    expected_cycles = 3_560

    async def scenario(self):
        cover_scenario("bus_error")
        setup = ContextSetup(0, frames=16, hop=16, hi=16, ring_frames=32)
        address, count = setup.ring_program.blocks[0]
        self.memory.error_ranges.append((address, address + memory.DESCRIPTOR_BYTES * count, "read"))
        await self.kill_and_recover(setup, EVENT_DESCRIPTOR_READ, good_frames=0)


@pyuvm.test()
class StatusWriteError(KillTest):
    expected_cycles = 7_120

    async def scenario(self):
        cover_scenario("bus_error")
        setup = ContextSetup(0, frames=16, hop=16, hi=16, ring_frames=32)
        status = setup.ring_program.buffer_address(1) + 12
        self.memory.error_ranges.append((status, status + 4, "write"))
        # the frames of buffer 2 may finish their data writes before the failed status kills the context
        await self.kill_and_recover(setup, EVENT_STATUS_WRITE, good_frames=range(4, 6))


@pyuvm.test()
class MalformedDescriptor(KillTest):
    expected_cycles = 7_120

    async def scenario(self):
        cover_scenario("program_error")
        setup = ContextSetup(0, frames=16, hop=16, hi=16, ring_frames=32)
        where = setup.ring_program.buffer_address(2)
        descriptor = memory.Descriptor.from_bytes(setup.ring_program.image[where])
        descriptor.req_count += 16
        setup.ring_program.image[where] = descriptor.to_bytes()
        # buffer 2 becomes current once frame 3 has left for the bus, so frame 3 counts only if its last write
        # response beats the kill, which depends on the memory's latency
        await self.kill_and_recover(setup, EVENT_PROGRAM, good_frames=range(3, 5))


@pyuvm.test()
class DeadRunRefused(KillTest):
    expected_cycles = 14_300

    async def scenario(self):
        cover_scenario("window_kill")
        setup = ContextSetup(0, frames=16, hop=16, hi=16, ring_frames=32)
        bad = 5
        setup.ring[bad].address = setup.limit
        sizes = memory.block_split(setup.ring_buffers, setup.ring_block)
        blocks = [setup.base + 0x80 * k for k in range(len(sizes))]
        setup.ring_program = memory.build_program(setup.ring, blocks, sizes)
        block = next(k for k in range(len(sizes)) if bad < sum(sizes[:k + 1]))
        ring_pointer = memory.command_pointer(*setup.ring_program.blocks[block])

        async def refused_while_dead():
            # program positions after the kill
            pointers = {"RING_CMDPTR": ring_pointer, "IMAGE_CMDPTR": setup.image_program.command_pointer}
            for name, expected in pointers.items():
                seen = await self.host.read_context(0, name)
                if seen != expected:
                    self.errors.append(f"{name} reads {seen:#x} after the kill, expected {expected:#x}")

            # run set on a dead, inactive context
            await self.host.write_context(0, "IRQ_CAUSE", 0xFF)
            before = await self.host.control(0)
            requests = len(self.memory.requests)
            grants = len(self.board.grants)
            await self.host.write_context(0, "CONTROL_SET", RUN_BIT)
            refused = await self.host.read_context(0, "REFUSE_CAUSE")
            state = await self.host.control(0)
            cause = await self.host.read_context(0, "IRQ_CAUSE")
            if refused != REFUSE_DEAD:
                self.errors.append(f"REFUSE_CAUSE {refused:#x} for a run set while dead, expected {REFUSE_DEAD:#x}")
            if state["raw"] != before["raw"]:
                self.errors.append(f"control {state['raw']:#x} after a refused run set, {before['raw']:#x} before")
            if not cause & IRQ_RUN_REFUSED:
                self.errors.append(f"run refused cause not raised: IRQ_CAUSE {cause:#x}")
            await ClockCycles(self.dut.clk, 2000)
            if len(self.board.grants) != grants or len(self.memory.requests) != requests:
                self.errors.append("a run set refused for a dead context led to grants or bus requests")

        await self.kill_and_recover(setup, EVENT_WINDOW, good_frames=bad * setup.frames_per_buffer,
                                    when_inactive=refused_while_dead)


@pyuvm.test()
class ConfigWriteWhileActive(SingleContextTest):
    expected_cycles = 14_200

    async def scenario(self):
        cover_scenario("run_clear")
        setup = ContextSetup(0)
        neighbour = ContextSetup(1)
        self.board.stop_after[0] = 8
        await self.start_context(setup)
        await self.wait_frames(setup, 2)

        # refused while running, and the context goes on unchanged
        await self.check_refused_writes(setup, "running")
        await self.host.write_context(0, "IRQ_ENABLE", 0x7F)
        enable = await self.host.read_context(0, "IRQ_ENABLE")
        if enable != 0x7F:
            self.errors.append(f"IRQ_ENABLE of a running context reads {enable:#x} after a write of 0x7f")
        await self.host.write_context(0, "IRQ_ENABLE", setup.irq_enable)
        grid = REGMAP.context["GRID"].pack(cols=8, rows=8)
        await self.host.write_context(neighbour.ctx, "GRID", grid)
        await self.host.write(REGMAP.table_address(neighbour.ctx, "ANGLE", 1, 0), 0x123456)
        seen = (await self.host.read_context(neighbour.ctx, "GRID"),
                await self.host.read(REGMAP.table_address(neighbour.ctx, "ANGLE", 1, 0)))
        if seen != (grid, 0x123456):
            self.errors.append(f"idle context 1 did not take configuration writes: GRID and ANGLE read {seen}")

        await self.wait_frames(setup, 8)
        await self.wait_images(setup, 1)
        frames = self.check_frames(setup, required=8)
        self.check_images(setup, frames, required=1)

        # the board holds the next grant, so the admitted group keeps ACTIVE set after the clear
        started = self.granted_groups(0)
        await self.host.stop(0)
        await self.host.write_context(0, "IRQ_CAUSE", 0xFF)
        state = await self.host.control(0)
        if state["run"] or not state["active"]:
            self.errors.append(f"control {state['raw']:#x} after run clear with a grant held, expected active")
        await self.check_refused_writes(setup, "active")
        await self.host.write_context(0, "CONTROL_SET", RUN_BIT)
        refused = await self.host.read_context(0, "REFUSE_CAUSE")
        state = await self.host.control(0)
        cause = await self.host.read_context(0, "IRQ_CAUSE")
        if refused != REFUSE_ACTIVE:
            self.errors.append(f"REFUSE_CAUSE {refused:#x} for a run set while active, expected {REFUSE_ACTIVE:#x}")
        if state["run"]:
            self.errors.append(f"run set while active took effect: control {state['raw']:#x}")
        if not cause & IRQ_RUN_REFUSED:
            self.errors.append(f"run refused cause not raised: IRQ_CAUSE {cause:#x}")

        self.board.hold = False
        self.board.stop_after.clear()
        await self.wait_state(0, "active", False)
        late = self.granted_groups(0) - started
        if late > 2:
            self.errors.append(f"{late} groups granted after run was cleared and a run set was refused")
        cause = await self.host.read_context(0, "IRQ_CAUSE")
        if not cause & IRQ_STOPPED:
            self.errors.append(f"stopped cause not raised when ACTIVE fell: IRQ_CAUSE {cause:#x}")
        await self.host.write_context(0, "GRID", grid)
        if await self.host.read_context(0, "GRID") != grid:
            self.errors.append("GRID write refused after ACTIVE fell")
        await self.check_group_counters(0)

    async def check_refused_writes(self, setup, how):
        regs = REGMAP.context
        writes = [(REGMAP.context_address(0, "GRID"), regs["GRID"].pack(cols=8, rows=8)),
                  (REGMAP.context_address(0, "WEIGHT"), regs["WEIGHT"].pack(acq=3, svd=3)),
                  (REGMAP.context_address(0, "RING_FRAMES"), setup.ring_frames + 8),
                  (REGMAP.context_address(0, "WINDOW_LIMIT"), setup.base + 0x100),
                  (REGMAP.context_address(0, "RING_CMDPTR"), setup.ring_program.command_pointer + 0x100),
                  (REGMAP.table_address(0, "ANGLE", 1, 0), 0x123456),
                  (REGMAP.table_address(0, "WINDOW", 0), 0x1234)]
        for address, value in writes:
            before = await self.host.read(address)
            response = await self.host.write(address, value, expect=None)
            after = await self.host.read(address)
            if response != AXI_SLVERR:
                self.errors.append(f"configuration write {address:#06x} to a {how} context answered {response}, "
                                   f"expected SLVERR")
            if after != before and not address == REGMAP.context_address(0, "RING_CMDPTR"):
                self.errors.append(f"configuration write {address:#06x} to a {how} context changed it from "
                                   f"{before:#x} to {after:#x}")


@pyuvm.test()
class BrokenGroupsBetweenFrames(SingleContextTest):
    # about half the groups are broken by a short packet, so a broken group's ring release often falls near
    # the last beat of the frame before it; write stalls, packet lengths and board delays move that beat
    # across the release from pair to pair
    expected_cycles = 24_700
    seed = 23
    groups = 128

    async def scenario(self):
        cover_scenario("packet_count")
        cfg = default_acq(channels=16, samples=48, cols=8, rows=8)
        cfg.angles = cfg.angles[:1]
        setup = ContextSetup(0, cfg, ring_frames=16)
        self.board.rng.seed(self.seed)
        self.memory.rng.seed(self.seed)
        self.memory.set_backpressure(0.3)
        pattern = random.Random(self.seed)
        broken = [group for group in range(self.groups) if group % 2 or pattern.random() < 0.25]
        for group in broken:
            self.board.plan.fixed[(0, group, 0)] = "short"
        self.board.stop_after[0] = self.groups
        await self.start_context(setup)

        async def settled():
            return self.granted_groups(0) >= self.groups and not self.board.pending

        await self.wait_for(settled, f"{self.groups} groups granted and sent", 200_000, step=256)
        await self.wait_images(setup, 1)
        await ClockCycles(self.dut.clk, 2000)
        intact = self.groups - len(broken)
        frames = self.check_frames(setup, required=intact)
        if len(frames) != intact:
            self.errors.append(f"{len(frames)} frames written, expected the {intact} intact groups")
        self.check_images(setup, frames, required=1)
        self.check_credits([0])
        await self.check_counters(0, frames_written=intact, frames_dropped=0, firings_lost=len(broken),
                                  packets_discarded=len(broken))
        await self.check_group_counters(0)


@pyuvm.test()
class ResetRegisterValues(ResetInTraffic):
    expected_cycles = 29_500

    async def scenario(self):
        cover_scenario("reset_traffic")
        setups = [ContextSetup(0), ContextSetup(4, frames=8, hop=4, hi=8, ring_frames=12)]
        for setup in setups:
            await self.start_context(setup)
        await self.wait_images(setups[0], 1)
        if not int(self.dut.irq.value):
            self.errors.append("irq not high before reset, so its reset is not tested")

        await Timer(self.rng.randint(1, 2 * 1000 - 1), unit="ps")
        self.dut.rst_n.value = 0
        for _ in range(6):
            await RisingEdge(self.dut.clk)
            self.check_quiet_in_reset()
            if str(self.dut.irq.value) != "0":
                self.errors.append(f"irq = {self.dut.irq.value} while rst_n is low")
        self.board.reset_state(clear_history=True)
        self.board.hold = False

        # a read, a write and a packet wait from the release on
        watch = cocotb.start_soon(self.first_transfers())
        self.dut.rst_n.value = 1
        read = cocotb.start_soon(self.host.read_global("ID"))
        write = cocotb.start_soon(self.host.write_global("QUANTUM", 0x2000))
        await self.board.source.send(AxiStreamFrame(tdata=bytes(64), tuser=acq.rf_user(3, 2)))
        await read
        await write
        first = await watch
        self.logger.info(f"first transfers after reset release, in cycles from the release: {first}")
        if len(first) != 4 or len(set(first.values())) != 1:
            self.errors.append(f"first transfers after reset release in cycles {first}, expected one cycle for "
                               f"every port")
        await ClockCycles(self.dut.clk, 100)

        # every register at its reset value
        expected_globals = {name: register.reset for name, register in REGMAP.globals.items()}
        expected_globals["QUANTUM"] = 0x2000
        # BUILD holds the sizes of this build and CYCLES runs from the release
        del expected_globals["BUILD"], expected_globals["CYCLES"]
        for name, value in expected_globals.items():
            seen = await self.host.read_global(name)
            if seen != value:
                self.errors.append(f"{name} reads {seen:#x} after reset, expected {value:#x}")
        for ctx in range(REGMAP.context_count):
            for name, register in REGMAP.context.items():
                value = register.reset
                if ctx == 3 and name == "PACKETS_DISCARDED":
                    value = 1
                elif ctx == 3 and name == "IRQ_CAUSE":
                    value = IRQ_PACKET_DISCARDED
                seen = await self.host.read_context(ctx, name)
                if seen != value:
                    self.errors.append(f"context {ctx} {name} reads {seen:#x} after reset, expected {value:#x}")

        fresh = ContextSetup(0)
        fresh.rebuild_programs(ring_descriptor_offset=0x400, image_descriptor_offset=0xC00,
                               ring_data_offset=0x40000, image_data_offset=0xC0000)
        await self.end_to_end(fresh, groups=8, images=1)

    async def first_transfers(self, cycles=16):
        # sampled mid-cycle, where inputs and registered outputs of the same cycle are both settled
        pairs = {"read": ("s_axil_arvalid", "s_axil_arready"), "write": ("s_axil_awvalid", "s_axil_awready"),
                 "data": ("s_axil_wvalid", "s_axil_wready"), "stream": ("s_axis_rf_tvalid", "s_axis_rf_tready")}
        first = {}
        for cycle in range(cycles):
            await FallingEdge(self.dut.clk)
            for name, (valid, ready) in pairs.items():
                ready_high = int(getattr(self.dut, ready).value)
                if cycle < 2 and ready_high:
                    self.errors.append(f"{ready} high in cycle {cycle} after reset release, inside the "
                                       f"synchronizer")
                if name not in first and ready_high and int(getattr(self.dut, valid).value):
                    first[name] = cycle
        return first


@pyuvm.test()
class ImageLargerThanBuffer(SingleContextTest):
    # the first image buffer holds a quarter of the image; ensemble 0's frames must still be released, or the
    # ring of 16 frames could not take the third ensemble
    expected_cycles = 24_700
    groups = 24

    async def scenario(self):
        setup = ContextSetup(0, ring_frames=16)
        image_bytes = memory.image_bytes(setup.pixels)
        setup.images[0].req_count = image_bytes // 4
        sizes = memory.block_split(setup.image_buffers, setup.image_block)
        blocks = [setup.base + 0x800 + 0x80 * k for k in range(len(sizes))]
        setup.image_program = memory.build_program(setup.images, blocks, sizes)
        self.board.stop_after[0] = self.groups
        await self.start_context(setup)
        await self.wait_frames(setup, self.groups)

        async def written():
            return await self.host.read_context(0, "IMAGES_WRITTEN") >= 2

        await self.wait_for(written, "two images written", 200_000, step=256)
        await ClockCycles(self.dut.clk, 500)
        frames = self.check_frames(setup, required=self.groups)

        # buffer 0 retired unused, ensembles 1 and 2 in buffers 1 and 2
        status = self.image_status(setup, 0)
        if status.complete or status.res_count != setup.images[0].req_count:
            self.errors.append(f"image buffer 0 status {status}, expected res_count {setup.images[0].req_count} "
                               f"and complete clear")
        for number in (1, 2):
            status = self.image_status(setup, number)
            if not status.complete or status.res_count != setup.images[number].req_count - image_bytes:
                self.errors.append(f"image buffer {number} status {status}")
                continue
            data = self.memory.read_bytes(setup.images[number].address, image_bytes)
            image = memory.unpack_image(data, setup.pixels)
            ensemble = np.stack(frames[number * setup.hop:number * setup.hop + setup.frames])
            error = svd.nrmse_db(image, svd.power_doppler_reference(ensemble, setup.lo, setup.hi))
            if error > NRMSE_LIMIT_DB:
                self.errors.append(f"image of ensemble {number}: NRMSE {error:.1f} dB")
        if self.image_status(setup, 3).complete:
            self.errors.append("image buffer 3 written, but only ensembles 0 to 2 were acquired")
        await self.check_counters(0, images_dropped=1, images_written=2, frames_written=self.groups,
                                  frames_dropped=0)
        cause = await self.host.read_context(0, "IRQ_CAUSE")
        if not cause & IRQ_IMAGE_DROPPED:
            self.errors.append(f"image dropped cause not raised: IRQ_CAUSE {cause:#x}")
        self.check_credits([0])
        await self.check_group_counters(0)


class SilentScene(Scene):
    def rf(self, group, angle):
        cfg = self.setup.acq
        return np.zeros((cfg.channels, cfg.samples, 2), dtype=np.int64)


@pyuvm.test()
class ZeroEnsemble(SingleContextTest):
    # every channel sample is zero, so the frames, the Gram matrix and the power image are all zero
    async def scenario(self):
        cover_scenario("end_to_end")
        setup = ContextSetup(3)
        scene = SilentScene(self.seed, setup)
        if any(np.any(scene.frame(group)) for group in range(setup.frames)):
            raise AssertionError("the model gives a nonzero frame for the silent scene")
        await self.end_to_end(setup, groups=setup.frames, images=1, scene=scene)

        # a zero trace stops the solver after its first sweep with every pair skipped
        image_bytes = memory.image_bytes(setup.pixels)
        data = self.memory.read_bytes(setup.images[0].address, image_bytes)
        if any(data):
            self.errors.append(f"image of the zero ensemble has {sum(1 for b in data if b)} nonzero bytes")
        word = self.memory.read_word(setup.image_program.buffer_address(0) + 12)
        expected = (setup.images[0].req_count - image_bytes) | memory.STATUS_COMPLETE
        if word != expected:
            self.errors.append(f"image status {word:#010x}, expected {expected:#010x}")
        if self.image_status(setup, 1).complete:
            self.errors.append("a second image written from one ensemble")
        await self.check_counters(3, frames_written=setup.frames, images_written=1, jobs_done=1, frames_dropped=0,
                                  images_dropped=0, firings_lost=0, packets_discarded=0, jacobi_result=1,
                                  jacobi_offdiag=0,
                                  cutoff_chosen=REGMAP.context["CUTOFF_CHOSEN"].pack(lo=setup.lo, hi=setup.hi))
        cause = await self.host.read_context(3, "IRQ_CAUSE")
        if cause != IRQ_IMAGE_DONE:
            self.errors.append(f"IRQ_CAUSE {cause:#x}, expected image done alone")


@pyuvm.test()
class RunSetWhileRunning(SingleContextTest):
    expected_cycles = 18_300
    counters = ("FRAMES_WRITTEN", "FRAMES_DROPPED", "IMAGES_WRITTEN", "IMAGES_DROPPED", "PACKETS_DISCARDED",
                "FIRINGS_LOST", "GROUPS_DONE", "PIXEL_FIRINGS", "SVD_CYCLES", "JOBS_DONE", "GROUP_WAIT_MAX")

    async def scenario(self):
        cover_scenario("end_to_end")
        setup = ContextSetup(0)
        self.board.stop_after[0] = 16
        await self.start_context(setup)
        await self.wait_frames(setup, 3)

        # a restart would send frame 3 to the first ring buffer again and refill the ring count
        await self.host.write_context(0, "CONTROL_SET", RUN_BIT)
        state = await self.host.control(0)
        refused = await self.host.read_context(0, "REFUSE_CAUSE")
        cause = await self.host.read_context(0, "IRQ_CAUSE")
        if not state["run"] or refused or cause & IRQ_RUN_REFUSED:
            self.errors.append(f"run set while running: control {state['raw']:#x}, REFUSE_CAUSE {refused:#x}, "
                               f"IRQ_CAUSE {cause:#x}")
        await self.wait_frames(setup, 16)
        await self.wait_images(setup, 2)
        await ClockCycles(self.dut.clk, 200)
        frames = self.check_frames(setup, required=16)
        self.check_images(setup, frames, required=2)
        self.check_credits([0])
        await self.check_counters(0, frames_written=16, images_written=2, jobs_done=2)
        await self.check_group_counters(0)

        # with the next grant held nothing moves, so every counter must read zero after the clear
        sweeps = await self.host.read_context(0, "JACOBI_RESULT")
        offdiag = await self.host.read_context(0, "JACOBI_OFFDIAG")
        if not 1 <= sweeps <= setup.sweeps:
            self.errors.append(f"JACOBI_RESULT {sweeps} outside 1 to the sweep limit {setup.sweeps}")
        start = self.board.cycle
        await self.host.write_global("COUNTER_CLEAR", 1)
        for name in self.counters:
            value = await self.host.read_context(0, name)
            if value:
                self.errors.append(f"{name} reads {value} after COUNTER_CLEAR")
        for name in ("BF_BUSY", "SVD_BUSY"):
            value = await self.host.read_global(name)
            if value:
                self.errors.append(f"{name} reads {value} after COUNTER_CLEAR")
        cycles = await self.host.read_global("CYCLES")
        if not 0 < cycles <= self.board.cycle - start:
            self.errors.append(f"CYCLES reads {cycles}, {self.board.cycle - start} cycles after COUNTER_CLEAR "
                               f"was issued")
        kept = (await self.host.read_context(0, "JACOBI_RESULT"), await self.host.read_context(0, "JACOBI_OFFDIAG"))
        if kept != (sweeps, offdiag):
            self.errors.append(f"JACOBI_RESULT and JACOBI_OFFDIAG changed by COUNTER_CLEAR: {(sweeps, offdiag)} to "
                               f"{kept}")


@pyuvm.test()
class BusAttributes(SingleContextTest):
    expected_cycles = 12_000

    # ring blocks of eight descriptors start 16 bytes past a 64-byte line, so their reads take three beats
    async def scenario(self):
        cover_scenario("end_to_end")
        setup = ContextSetup(0, ring_block=8, image_block=8)
        setup.rebuild_programs(ring_descriptor_offset=0x10)
        await self.end_to_end(setup, groups=8, images=1)

        requests = self.memory.requests_of(0)
        kinds = set()
        for request in requests:
            kind = (request.traffic_class, request.write)
            kinds.add(kind)
            problems = []
            if request.cache != 0b0011 or request.prot:
                problems.append(f"AxCACHE {request.cache:#06b}, AxPROT {request.prot:#05b}")
            if kind in ((2, True), (3, False), (4, True)) and (request.length != 3 or request.size != 6):
                problems.append("not four 512-bit beats")
            elif kind == (0, False) and (request.length > 2 or request.size != 6):
                problems.append("descriptor read beyond three 512-bit beats")
            elif kind == (1, True) and (request.length or request.size != 2):
                problems.append("status write not a single 4-byte beat")
            elif kind not in ((2, True), (3, False), (4, True), (0, False), (1, True)):
                problems.append("traffic class in the wrong direction")
            if problems:
                self.errors.append(f"{request}: {', '.join(problems)}")
        if len(kinds) != 5:
            self.errors.append(f"only traffic of {sorted(kinds)} was seen")
        longest = max((r.length + 1 for r in requests if r.traffic_class == 0), default=0)
        if longest != 3:
            self.errors.append(f"the longest descriptor read took {longest} beats, the stimulus needs three")


@pyuvm.test()
class ImageProgramEnded(SingleContextTest):
    # one image buffer without the irq bit: ensembles 1 to 3 find the program ended, and their ring frames
    # must still come back for 32 groups to pass a ring of 16
    expected_cycles = 32_600
    groups = 32

    async def scenario(self):
        setup = ContextSetup(0, ring_frames=16, image_buffers=1, image_block=1, image_irq=False)
        # the end branch carries an address with Z = 0, so the position read back after the end is told apart
        # from an empty word
        end_branch = setup.base + 0xF00
        last = setup.image_program.blocks[-1][0]
        descriptor = memory.Descriptor.from_bytes(setup.image_program.image[last])
        descriptor.branch = end_branch
        setup.image_program.image[last] = descriptor.to_bytes()
        self.board.stop_after[0] = self.groups
        await self.start_context(setup)
        await self.wait_frames(setup, self.groups)

        async def dropped():
            return await self.host.read_context(0, "IMAGES_DROPPED") >= 3

        await self.wait_for(dropped, "three images dropped", 200_000, step=256)
        await ClockCycles(self.dut.clk, 500)
        frames = self.check_frames(setup, required=self.groups)
        self.check_images(setup, frames, required=1)
        status = self.image_status(setup, 0)
        if status.drop_before or status.gap:
            self.errors.append(f"image buffer 0 status {status}, neither drop-before nor gap expected")
        for number in range(self.groups // setup.frames_per_buffer):
            status = memory.parse_status(self.memory.read_word(setup.ring_program.buffer_address(number) + 12))
            if not status.complete or status.res_count or status.drop_before or status.gap or status.reserved:
                self.errors.append(f"ring buffer {number} status {status}, expected complete with res_count 0")
        await self.check_counters(0, images_written=1, images_dropped=3, frames_written=self.groups,
                                  frames_dropped=0)
        cause = await self.host.read_context(0, "IRQ_CAUSE")
        if cause & IRQ_IMAGE_DONE or not cause & IRQ_IMAGE_DROPPED:
            self.errors.append(f"IRQ_CAUSE {cause:#x}: image dropped expected, and no image done without w0.irq")
        self.check_credits([0])
        await self.check_group_counters(0)

        # program positions once inactive
        self.board.hold = False
        self.board.stop_after.clear()
        await self.host.stop(0)
        await self.wait_state(0, "active", False)
        current = self.frames_written(setup) // setup.frames_per_buffer
        first = 0
        for address, count in setup.ring_program.blocks:
            if current < first + count:
                ring_pointer = memory.command_pointer(address, count)
                break
            first += count
        for name, expected in (("RING_CMDPTR", ring_pointer), ("IMAGE_CMDPTR", end_branch)):
            seen = await self.host.read_context(0, name)
            if seen != expected:
                self.errors.append(f"{name} reads {seen:#x} once inactive, expected {expected:#x}")


# the filtered tests run in this suite; the test decorator leaves each test in the module that defines it
globals().update({name: test for name, test in vars(test_top_filtered).items() if isinstance(test, (Test, TestGenerator))})
globals().update({name: test for name, test in vars(test_top_filtered_drain).items()
                  if isinstance(test, (Test, TestGenerator))})

import logging
import random

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from pyuvm import uvm_test

from cycle_watchdog import WatchedTest
import ysr_regmap as regmap
from ysr_model.preempt import refuse_save, save_bytes

OKAY, SLVERR, DECERR = 0, 2, 3
GLOBAL = regmap.GLOBAL_REGISTERS
CONTEXT = regmap.CONTEXT_REGISTERS
CONTEXTS = regmap.CONTEXT_COUNT
BUSY_PORTS = 4
KILL_PORTS = 2
COUNTER_NAMES = ["FRAMES_WRITTEN", "FRAMES_DROPPED", "IMAGES_WRITTEN", "IMAGES_DROPPED", "PACKETS_DISCARDED",
                 "FIRINGS_LOST", "GROUPS_DONE", "PIXEL_FIRINGS", "SVD_CYCLES", "JOBS_DONE", "BLOCKS_WRITTEN",
                 "BLOCKS_DROPPED", "VELOCITIES_SKIPPED"]
CAUSE = {name: spec["lsb"] for name, spec in CONTEXT["IRQ_CAUSE"]["fields"].items()}
CAUSE_W = max(CAUSE.values()) + 1
CAUSE_ALL = (1 << CAUSE_W) - 1
REFUSE = {name: spec["lsb"] for name, spec in CONTEXT["REFUSE_CAUSE"]["fields"].items()}
RUN = 1 << CONTEXT["CONTROL_SET"]["fields"]["RUN"]["lsb"]
WAKE = 1 << CONTEXT["CONTROL_SET"]["fields"]["WAKE"]["lsb"]
DEAD = 1 << CONTEXT["CONTROL_CLEAR"]["fields"]["DEAD"]["lsb"]
ACTIVE = 1 << CONTEXT["CONTROL_SET"]["fields"]["ACTIVE"]["lsb"]
# ACTIVE is set for at least this many cycles from the run_clear pulse, the pulse cycle included
STOP_HOLD = 2
EVT_DATA_WRITE = 0x03
EVT_WINDOW = 0x05
EVT_PREEMPT = {"EvtSaveWrite": 0x07, "EvtRestoreRead": 0x08, "EvtSaveWindow": 0x09, "EvtRestoreWindow": 0x0A,
               "EvtSaveHeader": 0x0B}
PREEMPT_COUNTERS = {"JOBS_SUSPENDED": "job_suspended", "JOBS_RESUMED": "job_resumed", "SAVES_CUT": "save_cut_count"}

# build limits of the default configuration, as the specification states them
BUILD = dict(frames=256, channels=128, samples=384, angles=16, ring=512, pixels=32768, min_pixels=64,
             interleave=8)

# a configuration that every run check accepts
GOOD = dict(
    WINDOW_BASE=dict(ADDR=0x1000),
    WINDOW_LIMIT=dict(ADDR=0x2000),
    CHANNELS=dict(CHANNELS=32, SAMPLES=128),
    GRID=dict(COLS=16, ROWS=16),
    GRID_ORIGIN=dict(X0=0, Z0=256),
    GRID_STEP=dict(DX=16, DZ=16, ANGLES=3),
    RING_FRAMES=None,
    ENSEMBLE=dict(FRAMES=8, HOP=4),
    CUTOFF=dict(LO=1, HI=8),
)


def expected_refuse(config, dead=False, active=False):
    frames, hop = config["ENSEMBLE"]["FRAMES"], config["ENSEMBLE"]["HOP"]
    ring = config["RING_FRAMES"]
    channels, samples = config["CHANNELS"]["CHANNELS"], config["CHANNELS"]["SAMPLES"]
    cols, rows = config["GRID"]["COLS"], config["GRID"]["ROWS"]
    angles = config["GRID_STEP"]["ANGLES"]
    pixels = cols * rows
    lo, hi = config["CUTOFF"]["LO"], config["CUTOFF"]["HI"]
    bits = 0
    if ring < frames + hop:
        bits |= 1 << REFUSE["RING"]
    if hop == 0 or hop > frames:
        bits |= 1 << REFUSE["HOP"]
    if (frames > BUILD["frames"] or frames < 2 or channels == 0 or channels % 16 or channels > BUILD["channels"]
            or samples > BUILD["samples"] or samples < 2 or angles == 0 or angles > BUILD["angles"]
            or ring > BUILD["ring"] or pixels > BUILD["pixels"]):
        bits |= 1 << REFUSE["SIZE"]
    if not (lo < hi <= frames):
        bits |= 1 << REFUSE["CUTOFF"]
    if config["WINDOW_BASE"]["ADDR"] >= config["WINDOW_LIMIT"]["ADDR"]:
        bits |= 1 << REFUSE["WINDOW"]
    if pixels < BUILD["min_pixels"]:
        bits |= 1 << REFUSE["GRID_MIN"]
    if (cols % BUILD["interleave"] or config["GRID_STEP"]["DX"] == 0 or config["GRID_STEP"]["DZ"] == 0
            or config["GRID_ORIGIN"]["Z0"] < 16):
        bits |= 1 << REFUSE["GEOMETRY"]
    if dead:
        bits |= 1 << REFUSE["DEAD"]
    if active:
        bits |= 1 << REFUSE["ACTIVE"]
    if config.get("PREEMPT_CFG", {}).get("PREEMPTIBLE", 0):
        window_base = config["WINDOW_BASE"]["ADDR"] << 8
        window_limit = config["WINDOW_LIMIT"]["ADDR"] << 8
        if refuse_save(True, config["SAVE_BASE"], frames, window_base, window_limit, config["BUS_LIMITS"]["WRITES"]):
            bits |= 1 << REFUSE["SAVE"]
    return bits


def good_config():
    config = {name: (dict(value) if isinstance(value, dict) else value) for name, value in GOOD.items()}
    config["RING_FRAMES"] = 12
    return config


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.master = None

    async def start(self, use_master=True):
        dut = self.dut
        self.idle_inputs()
        self.idle_bus()

        # a falling reset edge before the first clock edge, because the random initial state may hold rst_n low
        dut.clk.value = 0
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        if use_master:
            self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                        reset_active_level=False)
            self.master.write_if.log.setLevel(logging.WARNING)
            self.master.read_if.log.setLevel(logging.WARNING)
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def idle_bus(self):
        for name in ("awaddr", "awprot", "awvalid", "wdata", "wstrb", "wvalid", "araddr", "arprot", "arvalid"):
            getattr(self.dut, f"s_axil_{name}").value = 0
        self.dut.s_axil_bready.value = 1
        self.dut.s_axil_rready.value = 1

    async def wait_for(self, name, limit=200):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if int(getattr(self.dut, name).value):
                return
        raise AssertionError(f"{name} not seen within {limit} cycles")

    async def raw_write(self, address, value):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.s_axil_awaddr.value = address
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = value
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_wvalid.value = 1
        await self.wait_for("s_axil_awready")
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        await self.wait_for("s_axil_bvalid")
        return int(dut.s_axil_bresp.value)

    async def raw_read(self, address):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.s_axil_araddr.value = address
        dut.s_axil_arvalid.value = 1
        await self.wait_for("s_axil_arready")
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        dut.s_axil_arvalid.value = 0
        await self.wait_for("s_axil_rvalid")
        return int(dut.s_axil_rresp.value), int(dut.s_axil_rdata.value)

    def idle_inputs(self):
        dut = self.dut
        for name in ("unit_busy", "kill_valid", "kill_ctx", "kill_event", "dma_ring_cmdptr", "dma_image_cmdptr",
                     "dma_filter_cmdptr",
                     "jacobi_done_valid", "jacobi_done_ctx", "jacobi_done_sweeps", "jacobi_done_offdiag",
                     "count_inc", "served_valid", "served_ctx", "served_pixels", "group_wait_max", "bf_busy_inc",
                     "svd_busy_inc", "cause_set", "tbl_rd_valid", "tbl_rd_ctx", "tbl_rd_is_window",
                     "tbl_rd_index", "cutoff_chosen_valid", "cutoff_chosen_lo", "cutoff_chosen_hi",
                     "irq_record_skipped", "suspended", "job_suspended", "job_resumed", "save_cut_count"):
            getattr(dut, name).value = 0

    async def write(self, address, value, expect=OKAY):
        if self.master is None:
            resp = await self.raw_write(address, int(value & 0xFFFFFFFF))
        else:
            result = await self.master.write(address, int(value & 0xFFFFFFFF).to_bytes(4, "little"))
            resp = int(result.resp)
        assert resp == expect, f"write 0x{address:04x}: resp {resp}, expected {expect}"

    async def read(self, address, expect=OKAY):
        if self.master is None:
            resp, data = await self.raw_read(address)
        else:
            result = await self.master.read(address, 4)
            resp, data = int(result.resp), int.from_bytes(result.data, "little")
        assert resp == expect, f"read 0x{address:04x}: resp {resp}, expected {expect}"
        return data

    async def write_config(self, ctx, config):
        for name, value in config.items():
            word = value if isinstance(value, int) else regmap.field_word(CONTEXT[name], **value)
            await self.write(regmap.address(name, ctx), word)

    def set_busy(self, port, ctx, level):
        value = int(self.dut.unit_busy.value)
        bit = 1 << (port * CONTEXTS + ctx)
        self.dut.unit_busy.value = (value | bit) if level else (value & ~bit)

    async def kill(self, ctx, code, port=0):
        await FallingEdge(self.dut.clk)
        self.dut.kill_valid.value = 1 << port
        self.dut.kill_ctx.value = ctx << (3 * port)
        self.dut.kill_event.value = code << (5 * port)
        await FallingEdge(self.dut.clk)
        self.dut.kill_valid.value = 0

    async def write_racing(self, address, value, action, expect=OKAY):
        # action runs in the cycle in which the register core executes the write
        async def watch():
            while True:
                await RisingEdge(self.dut.clk)
                await ReadOnly()
                if int(self.dut.s_axil_awvalid.value) and int(self.dut.s_axil_awready.value):
                    break
            await RisingEdge(self.dut.clk)
            await Timer(1, unit="ns")
            action(True)
            await RisingEdge(self.dut.clk)
            await Timer(1, unit="ns")
            action(False)

        task = cocotb.start_soon(watch())
        await self.write(address, value, expect)
        await task

    async def pulses(self, signal, cycles):
        seen = []
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            seen.append(int(getattr(self.dut, signal).value))
        return seen


class RegsTest(WatchedTest, uvm_test):
    use_master = True

    async def run_phase(self):
        self.raise_objection()
        self.bench = Bench(cocotb.top)
        self.random = random.Random(cocotb.RANDOM_SEED)
        await self.bench.start(self.use_master)
        await self.body()
        self.drop_objection()

    async def body(self):
        raise NotImplementedError


async def check_reset_values(bench, contexts):
    for name, spec in GLOBAL.items():
        value = await bench.read(regmap.address(name))
        if name == "CYCLES":
            assert 0 < value < 10_000, f"CYCLES {value} after reset"
        else:
            assert value == spec["reset"], f"{name}: 0x{value:08x}, reset 0x{spec['reset']:08x}"
    for ctx in contexts:
        for name, spec in CONTEXT.items():
            value = await bench.read(regmap.address(name, ctx))
            assert value == spec["reset"], f"ctx {ctx} {name}: 0x{value:08x}, reset 0x{spec['reset']:08x}"


@pyuvm.test()
class ResetValues(RegsTest):
    expected_cycles = 1_520

    async def body(self):
        await check_reset_values(self.bench, range(CONTEXTS))
        assert int(cocotb.top.irq.value) == 0


@pyuvm.test()
class AccessTypes(RegsTest):
    expected_cycles = 2_770

    async def body(self):
        bench = self.bench
        rng = self.random
        for name, spec in GLOBAL.items():
            address = regmap.address(name)
            before = await bench.read(address)
            pattern = rng.getrandbits(32)
            await bench.write(address, pattern if name != "COUNTER_CLEAR" else 0)
            after = await bench.read(address)
            if spec["access"] == "rw":
                assert after == pattern & spec["mask"], f"{name}: 0x{after:08x}"
            elif spec["access"] == "wo":
                assert after == 0, f"{name} reads 0x{after:08x}"
            elif name not in ("CYCLES",):
                assert after == before, f"read-only {name} changed to 0x{after:08x}"
        for ctx in rng.sample(range(CONTEXTS), 3):
            for name, spec in CONTEXT.items():
                address = regmap.address(name, ctx)
                if spec["access"] == "rw":
                    pattern = rng.getrandbits(32)
                    await bench.write(address, pattern)
                    after = await bench.read(address)
                    assert after == pattern & spec["mask"], f"ctx {ctx} {name}: 0x{after:08x}"
                    # byte strobes
                    await bench.master.write(address + 1, bytes([0xA5]))
                    after = await bench.read(address)
                    expected = ((pattern & ~0xFF00) | 0xA500) & spec["mask"]
                    assert after == expected, f"ctx {ctx} {name} strobe: 0x{after:08x}"
                    await bench.write(address, spec["reset"])
                elif spec["access"] == "ro":
                    await bench.write(address, 0xFFFFFFFF)
                    after = await bench.read(address)
                    assert after == spec["reset"], f"ctx {ctx} read-only {name} changed to 0x{after:08x}"
            # tables
            for table_name, table in regmap.CONTEXT_TABLES.items():
                entries = rng.sample(range(table["entries"]), 6)
                values = {}
                for entry in entries:
                    for word, word_spec in table["words"].items():
                        value = rng.getrandbits(32)
                        await bench.write(regmap.table_address(table_name, ctx, entry, word), value)
                        values[(entry, word)] = value & ((1 << word_spec["width"]) - 1)
                for (entry, word), value in values.items():
                    got = await bench.read(regmap.table_address(table_name, ctx, entry, word))
                    assert got == value, f"{table_name}[{entry}].{word}: 0x{got:08x} != 0x{value:08x}"
                entry, word = next(iter(values))
                result = await bench.master.write(regmap.table_address(table_name, ctx, entry, word), b"\x11")
                assert int(result.resp) == SLVERR, "partial table write accepted"
                got = await bench.read(regmap.table_address(table_name, ctx, entry, word))
                assert got == values[(entry, word)], "partial table write changed the entry"
        # unmapped addresses
        context_base = regmap.CONTEXT_BASE
        for address in (0x028, 0x0FFC, context_base + 0x0D0, context_base + 0x0FC, context_base + 0x10C,
                        context_base + 0x300, context_base + CONTEXTS * regmap.CONTEXT_STRIDE):
            assert await bench.read(address, expect=DECERR) == 0
            await bench.write(address, 0xFFFFFFFF, expect=DECERR)


@pyuvm.test()
class RunRefuse(RegsTest):
    expected_cycles = 4_460

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        rng = self.random
        ctx = 5
        control = regmap.address("CONTROL_SET", ctx)
        refuse = regmap.address("REFUSE_CAUSE", ctx)
        cause = regmap.address("IRQ_CAUSE", ctx)

        # the reset configuration is refused (ring below frames plus hop, empty window)
        await bench.write(control, RUN)
        assert await bench.read(refuse) == (1 << REFUSE["RING"]) | (1 << REFUSE["WINDOW"])
        assert (await bench.read(control)) & RUN == 0

        breakers = [
            ("RING", lambda c: c.update(RING_FRAMES=c["ENSEMBLE"]["FRAMES"] + c["ENSEMBLE"]["HOP"] - 1)),
            ("HOP zero", lambda c: c["ENSEMBLE"].update(HOP=0)),
            ("HOP above", lambda c: c["ENSEMBLE"].update(HOP=9)),
            ("FRAMES above", lambda c: c["ENSEMBLE"].update(FRAMES=257)),
            ("FRAMES below", lambda c: c["ENSEMBLE"].update(FRAMES=1, HOP=1)),
            ("CHANNELS zero", lambda c: c["CHANNELS"].update(CHANNELS=0)),
            ("CHANNELS odd", lambda c: c["CHANNELS"].update(CHANNELS=24)),
            ("CHANNELS above", lambda c: c["CHANNELS"].update(CHANNELS=144)),
            ("SAMPLES above", lambda c: c["CHANNELS"].update(SAMPLES=385)),
            ("SAMPLES below", lambda c: c["CHANNELS"].update(SAMPLES=1)),
            ("COLS", lambda c: c["GRID"].update(COLS=20)),
            ("PIXELS above", lambda c: c["GRID"].update(COLS=256, ROWS=129)),
            ("PIXELS below", lambda c: c["GRID"].update(COLS=8, ROWS=7)),
            ("ANGLES zero", lambda c: c["GRID_STEP"].update(ANGLES=0)),
            ("ANGLES above", lambda c: c["GRID_STEP"].update(ANGLES=17)),
            ("CUTOFF order", lambda c: c["CUTOFF"].update(LO=4, HI=4)),
            ("CUTOFF above", lambda c: c["CUTOFF"].update(HI=9)),
            ("WINDOW", lambda c: c["WINDOW_LIMIT"].update(ADDR=0x1000)),
            ("DX", lambda c: c["GRID_STEP"].update(DX=0)),
            ("DZ", lambda c: c["GRID_STEP"].update(DZ=0)),
            ("Z0", lambda c: c["GRID_ORIGIN"].update(Z0=15)),
            ("RING_FRAMES above", lambda c: c.update(RING_FRAMES=513)),
        ]
        for label, breaker in breakers:
            config = good_config()
            breaker(config)
            expected = expected_refuse(config)
            assert expected, f"{label}: the breaker breaks nothing"
            await bench.write_config(ctx, config)
            await bench.write(cause, CAUSE_ALL)
            await self.attempt(ctx, expected, label)

        for trial in range(40):
            config = good_config()
            config["ENSEMBLE"] = dict(FRAMES=rng.choice([1, 2, 8, 255, 256, 257, rng.randrange(512)]),
                                      HOP=rng.choice([0, 1, 4, 8, rng.randrange(512)]))
            config["RING_FRAMES"] = rng.choice([8, 12, 16, 512, 513, rng.randrange(1024)])
            config["CHANNELS"] = dict(CHANNELS=rng.choice([0, 16, 32, 128, 144, rng.randrange(256)]),
                                      SAMPLES=rng.choice([1, 2, 384, 385, rng.randrange(1024)]))
            config["GRID"] = dict(COLS=rng.choice([8, 16, 12, 256, rng.randrange(512)]),
                                  ROWS=rng.choice([1, 8, 16, 128, 129, rng.randrange(512)]))
            config["GRID_STEP"] = dict(DX=rng.randrange(32), DZ=rng.randrange(32),
                                       ANGLES=rng.choice([0, 1, 3, 16, 17, rng.randrange(32)]))
            config["GRID_ORIGIN"] = dict(X0=rng.getrandbits(16), Z0=rng.choice([0, 15, 16, rng.getrandbits(16)]))
            config["CUTOFF"] = dict(LO=rng.randrange(16), HI=rng.randrange(16))
            config["WINDOW_LIMIT"] = dict(ADDR=rng.choice([0x800, 0x1000, 0x1001, rng.getrandbits(24)]))
            await bench.write_config(ctx, config)
            expected = expected_refuse(config)
            await bench.write(cause, CAUSE_ALL)
            accepted = await self.attempt(ctx, expected, f"random {trial}")
            if accepted:
                await self.stop(ctx)

        # dead context
        await bench.write_config(ctx, good_config())
        await bench.kill(ctx, EVT_WINDOW)
        await bench.write(cause, CAUSE_ALL)
        await self.attempt(ctx, 1 << REFUSE["DEAD"], "dead")
        await bench.write(regmap.address("CONTROL_CLEAR", ctx), DEAD)
        assert (await bench.read(control)) & DEAD == 0

        # run clear while a unit is still busy
        await self.attempt(ctx, 0, "good")
        bench.set_busy(2, ctx, True)
        await bench.write(regmap.address("CONTROL_CLEAR", ctx), RUN)
        await self.attempt(ctx, 1 << REFUSE["ACTIVE"], "active")
        bench.set_busy(2, ctx, False)
        await ClockCycles(dut.clk, 2)
        await self.attempt(ctx, 0, "good again")
        await self.stop(ctx)

        # a run set while running changes nothing
        await self.attempt(ctx, 0, "good")
        pulses = cocotb.start_soon(bench.pulses("run_set", 12))
        await bench.write(control, RUN)
        assert not any(value & (1 << ctx) for value in await pulses), "second run set pulsed"
        await self.stop(ctx)

    async def attempt(self, ctx, expected, label):
        bench = self.bench
        await bench.write(regmap.address("IRQ_CAUSE", ctx), CAUSE_ALL)
        pulses = cocotb.start_soon(bench.pulses("run_set", 12))
        await bench.write(regmap.address("CONTROL_SET", ctx), RUN)
        seen = await pulses
        got = await bench.read(regmap.address("REFUSE_CAUSE", ctx))
        control = await bench.read(regmap.address("CONTROL_SET", ctx))
        cause = await bench.read(regmap.address("IRQ_CAUSE", ctx))
        assert got == expected, f"{label}: REFUSE_CAUSE 0x{got:03x}, expected 0x{expected:03x}"
        pulse_count = sum(1 for value in seen if value & (1 << ctx))
        if expected:
            assert control & RUN == 0, f"{label}: run set although refused"
            assert cause & (1 << CAUSE["RUN_REFUSED"]), f"{label}: no refused cause"
            assert pulse_count == 0, f"{label}: run_set pulsed although refused"
        else:
            assert control & RUN, f"{label}: run not set"
            assert not cause & (1 << CAUSE["RUN_REFUSED"]), f"{label}: refused cause on an accepted run"
            assert pulse_count == 1, f"{label}: {pulse_count} run_set pulses"
        return expected == 0

    async def stop(self, ctx):
        await self.bench.write(regmap.address("CONTROL_CLEAR", ctx), RUN)
        await ClockCycles(cocotb.top.clk, 2)


@pyuvm.test()
class FilterSettings(RegsTest):
    expected_cycles = 40

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        fields = CONTEXT["FILTER"]["fields"]
        width = 1 + 1 + fields["SHIFT"]["width"]
        for ctx, ensemble, velocity, shift in ((1, 1, 0, -3), (5, 0, 1, 15), (7, 1, 1, -16), (0, 0, 0, 0)):
            shift_bits = shift & ((1 << fields["SHIFT"]["width"]) - 1)
            value = ((ensemble << fields["ENSEMBLE"]["lsb"]) | (velocity << fields["VELOCITY"]["lsb"])
                     | (shift_bits << fields["SHIFT"]["lsb"]))
            # bits outside the fields are written as ones and read back as zeros
            await bench.write(regmap.address("FILTER", ctx), value | 0xFFFF_E0FC)
            assert await bench.read(regmap.address("FILTER", ctx)) == value
            packed = (int(dut.filter_cfg.value) >> (width * ctx)) & ((1 << width) - 1)
            expected = (ensemble << (width - 1)) | (velocity << (width - 2)) | shift_bits
            assert packed == expected, f"context {ctx}: filter settings 0x{packed:02x}, expected 0x{expected:02x}"


@pyuvm.test()
class ConfigRefusedWhileActive(RegsTest):
    expected_cycles = 1_320

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        rng = self.random
        ctx = 2
        other = 6
        config = good_config()
        await bench.write_config(ctx, config)
        snapshot = {name: await bench.read(regmap.address(name, ctx))
                    for name, spec in CONTEXT.items() if spec["cfg"]}
        await bench.write(regmap.table_address("ANGLE", ctx, 3, "DCOL"), 0x123456)
        await bench.write(regmap.table_address("WINDOW", ctx, 9, "WEIGHT"), 0xBEEF)

        async def check_refused(label):
            for name in snapshot:
                await bench.write(regmap.address(name, ctx), rng.getrandbits(32), expect=SLVERR)
            await bench.write(regmap.table_address("ANGLE", ctx, 3, "DCOL"), 0x0F0F0F, expect=SLVERR)
            await bench.write(regmap.table_address("WINDOW", ctx, 9, "WEIGHT"), 0x1111, expect=SLVERR)
            for name, value in snapshot.items():
                if name.endswith("CMDPTR"):
                    continue
                got = await bench.read(regmap.address(name, ctx))
                assert got == value, f"{label}: {name} changed to 0x{got:08x}"
            assert await bench.read(regmap.table_address("ANGLE", ctx, 3, "DCOL")) == 0x123456
            assert await bench.read(regmap.table_address("WINDOW", ctx, 9, "WEIGHT")) == 0xBEEF
            # other contexts and non-configuration registers still take writes
            await bench.write(regmap.address("WEIGHT", other), 0x0203)
            assert await bench.read(regmap.address("WEIGHT", other)) == 0x0203
            await bench.write(regmap.address("IRQ_ENABLE", ctx), 0x5A)
            assert await bench.read(regmap.address("IRQ_ENABLE", ctx)) == 0x5A
            await bench.write(regmap.address("IRQ_ENABLE", ctx), 0)

        await bench.write(regmap.address("CONTROL_SET", ctx), RUN)
        assert (await bench.read(regmap.address("CONTROL_SET", ctx))) & RUN
        await check_refused("running")

        for port in range(BUSY_PORTS):
            bench.set_busy(port, ctx, True)
            await bench.write(regmap.address("CONTROL_CLEAR", ctx), RUN)
            control = await bench.read(regmap.address("CONTROL_SET", ctx))
            assert control & RUN == 0 and control & ACTIVE, f"port {port}: 0x{control:08x}"
            await check_refused(f"active by port {port}")
            bench.set_busy(port, ctx, False)
            await ClockCycles(dut.clk, 2)
            control = await bench.read(regmap.address("CONTROL_SET", ctx))
            assert control & ACTIVE == 0
            await bench.write(regmap.address("WEIGHT", ctx), 0x0404)
            assert await bench.read(regmap.address("WEIGHT", ctx)) == 0x0404
            await bench.write(regmap.address("WEIGHT", ctx), snapshot["WEIGHT"])
            if port < BUSY_PORTS - 1:
                await bench.write(regmap.address("CONTROL_SET", ctx), RUN)


@pyuvm.test()
class ContextControl(RegsTest):
    expected_cycles = 260

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        ctx = 3
        set_address = regmap.address("CONTROL_SET", ctx)
        clear_address = regmap.address("CONTROL_CLEAR", ctx)
        cause = regmap.address("IRQ_CAUSE", ctx)
        await bench.write_config(ctx, good_config())

        # command pointer readback: written value, then the DMA's after a run
        await bench.write(regmap.address("RING_CMDPTR", ctx), 0x0001_0003)
        await bench.write(regmap.address("IMAGE_CMDPTR", ctx), 0x0002_0002)
        await bench.write(regmap.address("FILTER_CMDPTR", ctx), 0x0003_0004)
        dut.dma_ring_cmdptr.value = 0x0004_4002 << (32 * ctx)
        dut.dma_image_cmdptr.value = 0x0005_5001 << (32 * ctx)
        dut.dma_filter_cmdptr.value = 0x0006_6008 << (32 * ctx)
        assert await bench.read(regmap.address("RING_CMDPTR", ctx)) == 0x0001_0003
        assert await bench.read(regmap.address("IMAGE_CMDPTR", ctx)) == 0x0002_0002
        assert await bench.read(regmap.address("FILTER_CMDPTR", ctx)) == 0x0003_0004
        assert (int(dut.filter_cmdptr.value) >> (32 * ctx)) & 0xFFFF_FFFF == 0x0003_0004

        # run and wake pulses
        run_pulses = cocotb.start_soon(bench.pulses("run_set", 12))
        wake_pulses = cocotb.start_soon(bench.pulses("wake", 12))
        await bench.write(set_address, RUN | WAKE)
        assert sum(1 for v in await run_pulses if v == 1 << ctx) == 1
        assert sum(1 for v in await wake_pulses if v == 1 << ctx) == 1
        assert int(dut.run.value) == 1 << ctx and int(dut.active.value) == 1 << ctx
        control = await bench.read(set_address)
        assert control == RUN | ACTIVE, f"0x{control:08x}"
        assert await bench.read(clear_address) == control
        wake_pulses = cocotb.start_soon(bench.pulses("wake", 12))
        await bench.write(set_address, WAKE)
        assert sum(1 for v in await wake_pulses if v == 1 << ctx) == 1

        # kill while running, dead clear refused until run clear and active low
        await bench.kill(ctx, EVT_DATA_WRITE)
        assert int(dut.dead.value) == 1 << ctx
        control = await bench.read(set_address)
        assert control == RUN | ACTIVE | DEAD | EVT_DATA_WRITE, f"0x{control:08x}"
        assert (await bench.read(cause)) & (1 << CAUSE["DEAD"])
        await bench.kill(ctx, EVT_WINDOW, port=1)
        assert (await bench.read(set_address)) & 0x1F == EVT_DATA_WRITE, "second kill replaced the event"
        await bench.write(clear_address, DEAD)
        assert (await bench.read(set_address)) & DEAD, "dead cleared while running"
        bench.set_busy(1, ctx, True)
        clear_pulses = cocotb.start_soon(bench.pulses("run_clear", 12))
        await bench.write(clear_address, RUN)
        assert sum(1 for v in await clear_pulses if v == 1 << ctx) == 1
        await bench.write(clear_address, DEAD)
        assert (await bench.read(set_address)) & DEAD, "dead cleared while active"
        await bench.write(cause, CAUSE_ALL)
        bench.set_busy(1, ctx, False)
        await ClockCycles(dut.clk, 3)
        assert (await bench.read(cause)) & (1 << CAUSE["STOPPED"]), "no stopped cause"
        await bench.write(clear_address, DEAD)
        assert await bench.read(set_address) == 0

        # after the run, the command pointers read back from the DMA until written again
        assert await bench.read(regmap.address("RING_CMDPTR", ctx)) == 0x0004_4002
        assert await bench.read(regmap.address("IMAGE_CMDPTR", ctx)) == 0x0005_5001
        assert await bench.read(regmap.address("FILTER_CMDPTR", ctx)) == 0x0006_6008
        await bench.write(regmap.address("RING_CMDPTR", ctx), 0x0007_0001)
        assert await bench.read(regmap.address("RING_CMDPTR", ctx)) == 0x0007_0001
        assert await bench.read(regmap.address("IMAGE_CMDPTR", ctx)) == 0x0005_5001
        assert await bench.read(regmap.address("FILTER_CMDPTR", ctx)) == 0x0006_6008
        await bench.write(regmap.address("FILTER_CMDPTR", ctx), 0x0008_0002)
        assert await bench.read(regmap.address("FILTER_CMDPTR", ctx)) == 0x0008_0002
        assert await bench.read(regmap.address("IMAGE_CMDPTR", ctx)) == 0x0005_5001

        # run clear with nothing running gives no pulse
        clear_pulses = cocotb.start_soon(bench.pulses("run_clear", 12))
        await bench.write(clear_address, RUN)
        assert not any(await clear_pulses)

        # kill against a dead clear in the same cycle: the kill wins
        await bench.kill(ctx, EVT_WINDOW)

        def kill_now(level):
            dut.kill_valid.value = 1 if level else 0
            dut.kill_ctx.value = ctx
            dut.kill_event.value = EVT_DATA_WRITE

        await bench.write(cause, CAUSE_ALL)
        await bench.write_racing(clear_address, DEAD, kill_now)
        control = await bench.read(set_address)
        assert control == DEAD | EVT_DATA_WRITE, f"kill against dead clear: 0x{control:08x}"
        await bench.write(clear_address, DEAD)
        assert await bench.read(set_address) == 0

        # run clear against a kill in the same cycle: both take effect
        await bench.write(set_address, RUN)
        await bench.write_racing(clear_address, RUN, kill_now)
        control = await bench.read(set_address)
        assert control & (RUN | DEAD) == DEAD and control & 0x1F == EVT_DATA_WRITE, f"0x{control:08x}"
        await ClockCycles(dut.clk, 2)
        await bench.write(clear_address, DEAD)
        assert await bench.read(set_address) == 0


@pyuvm.test()
class ActiveFallsOnce(RegsTest):
    expected_cycles = 900
    use_master = False

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        ctx = 5
        bit = 1 << ctx
        await bench.write_config(ctx, good_config())
        failures = []

        # busy from the cycle of the run_clear pulse or later, within the window, for short and long stretches
        cases = [(None, 0)]
        cases += [(delay, length) for delay in range(STOP_HOLD) for length in (1, 2, 6)]
        for delay, length in cases:
            label = "no busy" if delay is None else f"busy {delay} after the pulse for {length}"
            await bench.write(regmap.address("IRQ_CAUSE", ctx), CAUSE_ALL)
            await bench.write(regmap.address("CONTROL_SET", ctx), RUN)

            samples = []
            executed = []

            # sampled mid-cycle, after the busy inputs of the cycle have been driven
            async def watch():
                for _ in range(60):
                    await FallingEdge(dut.clk)
                    await ReadOnly()
                    if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                        executed.append(len(samples) + 1)
                    samples.append((int(dut.run_clear.value) & bit, int(dut.active.value) & bit,
                                    int(dut.stopped_set.value) & bit))

            async def drive():
                while True:
                    await RisingEdge(dut.clk)
                    await ReadOnly()
                    if int(dut.run_clear.value) & bit:
                        break
                if delay is None:
                    return
                if delay:
                    await ClockCycles(dut.clk, delay)
                await Timer(1, unit="ns")
                bench.set_busy(delay % BUSY_PORTS, ctx, True)
                await ClockCycles(dut.clk, length)
                await Timer(1, unit="ns")
                bench.set_busy(delay % BUSY_PORTS, ctx, False)

            watcher = cocotb.start_soon(watch())
            driver = cocotb.start_soon(drive())
            await bench.write(regmap.address("CONTROL_CLEAR", ctx), RUN)
            weight = await bench.raw_write(regmap.address("WEIGHT", ctx), 0x0505)
            await driver
            await watcher

            pulse = next(index for index, sample in enumerate(samples) if sample[0])
            fall = STOP_HOLD if delay is None else max(STOP_HOLD, delay + length + 1)
            got = [1 if sample[1] else 0 for sample in samples[pulse - 1:]]
            want = [1] * (fall + 1) + [0] * (len(got) - fall - 1)
            if got != want:
                failures.append(f"{label}: ACTIVE from the clear {got[:fall + 6]}, expected {want[:fall + 6]}")
            raised = [index - pulse for index, sample in enumerate(samples) if sample[2]]
            if raised != [fall - 1]:
                failures.append(f"{label}: stopped raised at {raised} after the pulse, expected [{fall - 1}]")

            # the WEIGHT write after the clear is checked against ACTIVE in its execute cycle
            execute = executed[-1] - pulse
            expect = SLVERR if execute < fall else OKAY
            if weight != expect:
                failures.append(f"{label}: WEIGHT write executed {execute} after the pulse answered {weight}")
            if (await bench.read(regmap.address("CONTROL_SET", ctx))) & (RUN | ACTIVE):
                failures.append(f"{label}: context still running or active")
            if not (await bench.read(regmap.address("IRQ_CAUSE", ctx))) & (1 << CAUSE["STOPPED"]):
                failures.append(f"{label}: IRQ_CAUSE.STOPPED clear")
            await bench.write(regmap.address("WEIGHT", ctx), 0)

        assert not failures, "\n".join(failures)


@pyuvm.test()
class Interrupts(RegsTest):
    expected_cycles = 470

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        rng = self.random
        causes = [0] * CONTEXTS
        enables = [0] * CONTEXTS

        def status():
            return sum(1 << c for c in range(CONTEXTS) if causes[c] & enables[c])

        for round_number in range(30):
            ctx = rng.randrange(CONTEXTS)
            choice = rng.randrange(3)
            if choice == 0:
                bits = rng.getrandbits(CAUSE_W) & ~((1 << CAUSE["DEAD"]) | (1 << CAUSE["RUN_REFUSED"])
                                              | (1 << CAUSE["STOPPED"]))
                await FallingEdge(dut.clk)
                dut.cause_set.value = bits << (CAUSE_W * ctx)
                await FallingEdge(dut.clk)
                dut.cause_set.value = 0
                causes[ctx] |= bits
            elif choice == 1:
                bits = rng.getrandbits(CAUSE_W)
                await bench.write(regmap.address("IRQ_CAUSE", ctx), bits)
                causes[ctx] &= ~bits
            else:
                bits = rng.getrandbits(CAUSE_W)
                await bench.write(regmap.address("IRQ_ENABLE", ctx), bits)
                enables[ctx] = bits
            await ClockCycles(dut.clk, 2)
            assert await bench.read(regmap.address("IRQ_CAUSE", ctx)) == causes[ctx]
            assert await bench.read(regmap.address("IRQ_STATUS")) == status()
            assert int(dut.irq.value) == (1 if status() else 0), f"round {round_number}"

        # a new cause wins over a clear in the same cycle
        ctx = 4
        await bench.write(regmap.address("IRQ_CAUSE", ctx), CAUSE_ALL)
        await bench.write(regmap.address("IRQ_ENABLE", ctx), CAUSE_ALL)
        await FallingEdge(dut.clk)
        dut.cause_set.value = 0x3 << (CAUSE_W * ctx)
        await FallingEdge(dut.clk)
        dut.cause_set.value = 0

        def raise_bit0(level):
            dut.cause_set.value = (0x1 << (CAUSE_W * ctx)) if level else 0

        await bench.write_racing(regmap.address("IRQ_CAUSE", ctx), 0x3, raise_bit0)
        assert await bench.read(regmap.address("IRQ_CAUSE", ctx)) == 0x1, "new cause lost against a clear"
        assert int(dut.irq.value) == 1
        await bench.write(regmap.address("IRQ_CAUSE", ctx), 0x1)
        await ClockCycles(dut.clk, 2)
        for c in range(CONTEXTS):
            await bench.write(regmap.address("IRQ_CAUSE", c), CAUSE_ALL)
        await ClockCycles(dut.clk, 2)
        assert int(dut.irq.value) == 0


@pyuvm.test()
class Counters(RegsTest):
    expected_cycles = 1_070

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        rng = self.random
        pulses = cocotb.start_soon(bench.pulses("counter_clear_pulse", 12))
        await bench.write(regmap.address("COUNTER_CLEAR"), 1)
        assert sum(await pulses) == 1, "no single counter clear pulse"
        pulses = cocotb.start_soon(bench.pulses("counter_clear_pulse", 12))
        await bench.write(regmap.address("COUNTER_CLEAR"), 0)
        assert sum(await pulses) == 0, "a write of zero cleared the counters"
        expected = [[0] * len(COUNTER_NAMES) for _ in range(CONTEXTS)]
        pixel_index = COUNTER_NAMES.index("PIXEL_FIRINGS")
        bf_busy = svd_busy = 0
        for _ in range(400):
            await FallingEdge(dut.clk)
            value = 0
            for ctx in range(CONTEXTS):
                for index in range(len(COUNTER_NAMES)):
                    if rng.random() < 0.3:
                        value |= 1 << (ctx * len(COUNTER_NAMES) + index)
                        expected[ctx][index] += 1
            dut.count_inc.value = value
            bf = rng.random() < 0.5
            svd = rng.random() < 0.5
            dut.bf_busy_inc.value = int(bf)
            dut.svd_busy_inc.value = int(svd)
            bf_busy += bf
            svd_busy += svd
            if rng.random() < 0.3:
                ctx = rng.randrange(CONTEXTS)
                pixels = rng.choice([64, 256, 32768, rng.randrange(1 << 16)])
                dut.served_valid.value = 1
                dut.served_ctx.value = ctx
                dut.served_pixels.value = pixels
                expected[ctx][pixel_index] += pixels
            else:
                dut.served_valid.value = 0
        await FallingEdge(dut.clk)
        dut.count_inc.value = 0
        dut.bf_busy_inc.value = 0
        dut.svd_busy_inc.value = 0
        dut.served_valid.value = 0
        wait_max = [rng.getrandbits(32) for _ in range(CONTEXTS)]
        dut.group_wait_max.value = sum(value << (32 * ctx) for ctx, value in enumerate(wait_max))
        for ctx in range(CONTEXTS):
            for index, name in enumerate(COUNTER_NAMES):
                got = await bench.read(regmap.address(name, ctx))
                want = expected[ctx][index] & 0xFFFFFFFF
                assert got == want, f"ctx {ctx} {name}: {got} != {want}"
            assert await bench.read(regmap.address("GROUP_WAIT_MAX", ctx)) == wait_max[ctx]
        assert await bench.read(regmap.address("BF_BUSY")) == bf_busy
        assert await bench.read(regmap.address("SVD_BUSY")) == svd_busy

        # clear against increment in the same cycle: the increment is kept
        ctx = 1

        def increment(level):
            dut.count_inc.value = (1 << (ctx * len(COUNTER_NAMES) + 2)) if level else 0
            dut.bf_busy_inc.value = int(level)
            dut.served_valid.value = int(level)
            dut.served_ctx.value = ctx
            dut.served_pixels.value = 256

        await bench.write_racing(regmap.address("COUNTER_CLEAR"), 1, increment)
        cycles_before = await bench.read(regmap.address("CYCLES"))
        assert cycles_before < 20, f"CYCLES {cycles_before} shortly after a clear"
        for index, name in enumerate(COUNTER_NAMES):
            got = await bench.read(regmap.address(name, ctx))
            want = {2: 1, pixel_index: 256}.get(index, 0)
            assert got == want, f"{name} after racing clear: {got}"
        assert await bench.read(regmap.address("BF_BUSY")) == 1
        assert await bench.read(regmap.address("SVD_BUSY")) == 0
        await ClockCycles(dut.clk, 100)
        assert await bench.read(regmap.address("CYCLES")) >= cycles_before + 100

        # Jacobi result
        await FallingEdge(dut.clk)
        dut.jacobi_done_valid.value = 1
        dut.jacobi_done_ctx.value = 6
        dut.jacobi_done_sweeps.value = 11
        dut.jacobi_done_offdiag.value = 0x3A83126F
        await FallingEdge(dut.clk)
        dut.jacobi_done_valid.value = 0
        assert await bench.read(regmap.address("JACOBI_RESULT", 6)) == 11
        assert await bench.read(regmap.address("JACOBI_OFFDIAG", 6)) == 0x3A83126F
        assert await bench.read(regmap.address("JACOBI_RESULT", 5)) == 0


@pyuvm.test()
class TablePort(RegsTest):
    expected_cycles = 4_720

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        rng = self.random
        angles = {}
        windows = {}
        for ctx in range(CONTEXTS):
            for entry in range(16):
                for word in ("ORIGIN", "DCOL", "DROW"):
                    value = rng.getrandbits(24)
                    angles[(ctx, entry, word)] = value
                    await bench.write(regmap.table_address("ANGLE", ctx, entry, word), value)
            for entry in range(64):
                value = rng.getrandbits(16)
                windows[(ctx, entry)] = value
                await bench.write(regmap.table_address("WINDOW", ctx, entry, "WEIGHT"), value)

        errors = []
        checked = [0]
        done = [False]

        async def unit_port():
            previous = None
            while not done[0]:
                await FallingEdge(dut.clk)
                if previous is not None:
                    checked[0] += 1
                    ctx, is_window, index = previous
                    if is_window:
                        got = int(dut.tbl_rd_window.value)
                        if got != windows[(ctx, index)]:
                            errors.append(f"window {ctx}/{index}: {got:#x}")
                    else:
                        word = int(dut.tbl_rd_angle.value)
                        got = (word >> 48, (word >> 24) & 0xFFFFFF, word & 0xFFFFFF)
                        want = tuple(angles[(ctx, index, name)] for name in ("ORIGIN", "DCOL", "DROW"))
                        if got != want:
                            errors.append(f"angle {ctx}/{index}: {got} != {want}")
                # busy bursts with idle gaps, as the generator loads a bank
                if rng.random() < 0.8:
                    ctx = rng.randrange(CONTEXTS)
                    is_window = rng.random() < 0.6
                    index = rng.randrange(64 if is_window else 16)
                    dut.tbl_rd_valid.value = 1
                    dut.tbl_rd_ctx.value = ctx
                    dut.tbl_rd_is_window.value = int(is_window)
                    dut.tbl_rd_index.value = index
                    previous = (ctx, is_window, index)
                else:
                    dut.tbl_rd_valid.value = 0
                    previous = None
            dut.tbl_rd_valid.value = 0

        task = cocotb.start_soon(unit_port())
        for _ in range(120):
            ctx = rng.randrange(CONTEXTS)
            if rng.random() < 0.5:
                entry = rng.randrange(64)
                got = await bench.read(regmap.table_address("WINDOW", ctx, entry, "WEIGHT"))
                assert got == windows[(ctx, entry)]
            else:
                entry = rng.randrange(16)
                word = rng.choice(["ORIGIN", "DCOL", "DROW"])
                got = await bench.read(regmap.table_address("ANGLE", ctx, entry, word))
                assert got == angles[(ctx, entry, word)]
        done[0] = True
        await task
        assert not errors, errors[:5]
        assert checked[0] > 500, f"only {checked[0]} table port reads checked"


@pyuvm.test()
class ResetInTraffic(RegsTest):
    expected_cycles = 380
    use_master = False

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        ctx = 0
        await bench.write_config(ctx, good_config())
        await bench.write(regmap.address("CONTROL_SET", ctx), RUN)
        await bench.write(regmap.address("IRQ_ENABLE", ctx), CAUSE_ALL)
        await bench.write(regmap.address("QUANTUM"), 0x123)
        await FallingEdge(dut.clk)
        dut.cause_set.value = 0x1
        dut.count_inc.value = (1 << (CONTEXTS * len(COUNTER_NAMES))) - 1
        dut.unit_busy.value = sum(1 << (port * CONTEXTS + ctx) for port in range(BUSY_PORTS))

        # a write waiting for its response and a read waiting for its data
        dut.s_axil_bready.value = 0
        dut.s_axil_rready.value = 0
        write = cocotb.start_soon(bench.raw_write(regmap.address("WEIGHT", 1), 0x0707))
        read = cocotb.start_soon(bench.raw_read(regmap.address("CYCLES")))
        await ClockCycles(dut.clk, 6)
        assert int(dut.s_axil_bvalid.value) and int(dut.s_axil_rvalid.value)
        await Timer(3, unit="ns")

        # reset in mid-traffic, asserted between edges
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        write.cancel()
        read.cancel()
        for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
                     "irq", "run", "run_set", "wake"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        bench.idle_inputs()
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 1
        dut.s_axil_arvalid.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)
            await ReadOnly()
            for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid"):
                assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")

        # access presented in the first cycle after reset release
        dut.rst_n.value = 1
        dut.s_axil_awaddr.value = regmap.address("QUANTUM")
        dut.s_axil_wdata.value = 0x456
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_bready.value = 1
        dut.s_axil_araddr.value = regmap.address("ID")
        dut.s_axil_rready.value = 1
        aw_edge = ar_edge = None
        b_resp = r_data = None
        for cycle in range(1, 8):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if aw_edge is None and int(dut.s_axil_awready.value):
                aw_edge = cycle + 1
            if ar_edge is None and int(dut.s_axil_arready.value):
                ar_edge = cycle + 1
            if int(dut.s_axil_bvalid.value) and b_resp is None:
                b_resp = int(dut.s_axil_bresp.value)
            if int(dut.s_axil_rvalid.value) and r_data is None:
                r_data = int(dut.s_axil_rdata.value)
            await FallingEdge(dut.clk)
            if aw_edge is not None and cycle >= aw_edge:
                dut.s_axil_awvalid.value = 0
                dut.s_axil_wvalid.value = 0
            if ar_edge is not None and cycle >= ar_edge:
                dut.s_axil_arvalid.value = 0
        # readies rise at the first edge after release, so the handshake is at the second edge
        assert aw_edge == 2 and ar_edge == 2, f"first-cycle access taken at edge {aw_edge}/{ar_edge}"
        assert b_resp == OKAY and r_data == GLOBAL["ID"]["reset"], f"{b_resp} 0x{r_data:08x}"
        assert await bench.read(regmap.address("QUANTUM")) == 0x456
        await bench.write(regmap.address("QUANTUM"), GLOBAL["QUANTUM"]["reset"])

        # everything else is back at its reset value
        await check_reset_values(bench, [ctx, 1])
        assert int(dut.run.value) == 0 and int(dut.irq.value) == 0


def preempt_config(frames=200, writes=8):
    # a preemptible context whose save area ends exactly at the window limit
    config = good_config()
    config["ENSEMBLE"] = dict(FRAMES=frames, HOP=min(4, frames))
    config["CUTOFF"] = dict(LO=1, HI=min(8, frames))
    config["RING_FRAMES"] = frames + 4
    config["WINDOW_BASE"] = dict(ADDR=0x1000)
    config["WINDOW_LIMIT"] = dict(ADDR=0x2000)
    config["BUS_LIMITS"] = dict(READS=8, WRITES=writes)
    config["SAVE_BASE"] = 0x200000 - save_bytes(frames)
    config["PREEMPT_CFG"] = dict(PREEMPTIBLE=1)
    return config


class PreemptTest(RegsTest):
    async def attempt(self, ctx, config, label):
        bench = self.bench
        expected = expected_refuse(config)
        await bench.write_config(ctx, config)
        await bench.write(regmap.address("IRQ_CAUSE", ctx), CAUSE_ALL)
        await bench.write(regmap.address("CONTROL_SET", ctx), RUN)
        got = await bench.read(regmap.address("REFUSE_CAUSE", ctx))
        control = await bench.read(regmap.address("CONTROL_SET", ctx))
        assert got == expected, f"{label}: REFUSE_CAUSE 0x{got:03x}, expected 0x{expected:03x}"
        assert bool(control & RUN) == (expected == 0), f"{label}: control 0x{control:08x}"
        if control & RUN:
            await bench.write(regmap.address("CONTROL_CLEAR", ctx), RUN)
            await ClockCycles(cocotb.top.clk, 2)
        return expected


@pyuvm.test()
class PreemptRegisters(RegsTest):
    expected_cycles = 550

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        rng = self.random
        fields = GLOBAL["PREEMPT"]["fields"]
        assert await bench.read(regmap.address("PREEMPT")) == 0
        assert int(dut.preempt_enable.value) == 0 and int(dut.preempt_slack.value) == 0

        # PREEMPT fields reach the SVD engine, bits 7:1 read zero
        for _ in range(6):
            enable = rng.getrandbits(1)
            slack = rng.getrandbits(fields["SLACK"]["width"])
            await bench.write(regmap.address("PREEMPT"), (slack << 8) | enable | 0xFE)
            assert await bench.read(regmap.address("PREEMPT")) == (slack << 8) | enable
            assert int(dut.preempt_enable.value) == enable and int(dut.preempt_slack.value) == slack
        await bench.master.write(regmap.address("PREEMPT") + 2, bytes([0x5A]))
        assert int(dut.preempt_slack.value) == (slack & ~0xFF00) | 0x5A00, "PREEMPT byte strobe"

        # SAVE_BASE and PREEMPTIBLE per context
        bases = [rng.getrandbits(32) for _ in range(CONTEXTS)]
        flags = [rng.getrandbits(1) for _ in range(CONTEXTS)]
        for ctx in range(CONTEXTS):
            await bench.write(regmap.address("SAVE_BASE", ctx), bases[ctx])
            await bench.write(regmap.address("PREEMPT_CFG", ctx), flags[ctx] | 0xFFFF_FFFE)
        for ctx in range(CONTEXTS):
            assert await bench.read(regmap.address("SAVE_BASE", ctx)) == bases[ctx]
            assert await bench.read(regmap.address("PREEMPT_CFG", ctx)) == flags[ctx]
            assert (int(dut.save_base.value) >> (32 * ctx)) & 0xFFFF_FFFF == bases[ctx]
            assert (int(dut.preemptible.value) >> ctx) & 1 == flags[ctx]

        # PREEMPT_STATUS follows the SVD engine, is read-only and survives COUNTER_CLEAR
        for _ in range(4):
            level = rng.getrandbits(CONTEXTS)
            dut.suspended.value = level
            await bench.write(regmap.address("COUNTER_CLEAR"), 1)
            for ctx in range(CONTEXTS):
                address = regmap.address("PREEMPT_STATUS", ctx)
                await bench.write(address, 0xFFFF_FFFF)
                assert await bench.read(address) == (level >> ctx) & 1, f"ctx {ctx} PREEMPT_STATUS"
        dut.suspended.value = 0
        for ctx in range(CONTEXTS):
            await bench.write(regmap.address("PREEMPT_CFG", ctx), 0)

        # PREEMPT is global and is written while a context runs
        ctx = 4
        await bench.write_config(ctx, good_config())
        await bench.write(regmap.address("CONTROL_SET", ctx), RUN)
        assert (await bench.read(regmap.address("CONTROL_SET", ctx))) & RUN
        await bench.write(regmap.address("PREEMPT"), 0x0001_2301)
        assert await bench.read(regmap.address("PREEMPT")) == 0x0001_2301
        await bench.write(regmap.address("CONTROL_CLEAR", ctx), RUN)


@pyuvm.test()
class PreemptConfigRefusedWhileActive(RegsTest):
    expected_cycles = 100

    async def body(self):
        bench = self.bench
        ctx = 6
        await bench.write_config(ctx, good_config())
        await bench.write(regmap.address("SAVE_BASE", ctx), 0x0010_0000)
        await bench.write(regmap.address("PREEMPT_CFG", ctx), 0)
        await bench.write(regmap.address("CONTROL_SET", ctx), RUN)
        assert (await bench.read(regmap.address("CONTROL_SET", ctx))) & RUN
        await bench.write(regmap.address("SAVE_BASE", ctx), 0x0012_3400, expect=SLVERR)
        await bench.write(regmap.address("PREEMPT_CFG", ctx), 1, expect=SLVERR)
        assert int(cocotb.top.preemptible.value) == 0

        # still refused while a unit keeps the context active
        bench.set_busy(3, ctx, True)
        await bench.write(regmap.address("CONTROL_CLEAR", ctx), RUN)
        await bench.write(regmap.address("PREEMPT_CFG", ctx), 1, expect=SLVERR)
        await bench.write(regmap.address("SAVE_BASE", ctx), 0x0012_3400, expect=SLVERR)
        assert await bench.read(regmap.address("SAVE_BASE", ctx)) == 0x0010_0000
        assert await bench.read(regmap.address("PREEMPT_CFG", ctx)) == 0
        bench.set_busy(3, ctx, False)
        await ClockCycles(cocotb.top.clk, 2)
        await bench.write(regmap.address("PREEMPT_CFG", ctx), 1)
        await bench.write(regmap.address("SAVE_BASE", ctx), 0x0012_3400)
        assert await bench.read(regmap.address("SAVE_BASE", ctx)) == 0x0012_3400
        assert await bench.read(regmap.address("PREEMPT_CFG", ctx)) == 1
        assert int(cocotb.top.preemptible.value) == 1 << ctx


@pyuvm.test()
class PreemptCounters(RegsTest):
    expected_cycles = 410

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        rng = self.random
        expected = {name: [0] * CONTEXTS for name in PREEMPT_COUNTERS}
        for _ in range(200):
            await FallingEdge(dut.clk)
            for name, port in PREEMPT_COUNTERS.items():
                value = rng.getrandbits(CONTEXTS) if rng.random() < 0.5 else 0
                getattr(dut, port).value = value
                for ctx in range(CONTEXTS):
                    expected[name][ctx] += (value >> ctx) & 1
        await FallingEdge(dut.clk)
        for port in PREEMPT_COUNTERS.values():
            getattr(dut, port).value = 0
        for name in PREEMPT_COUNTERS:
            for ctx in range(CONTEXTS):
                got = await bench.read(regmap.address(name, ctx))
                assert got == expected[name][ctx], f"ctx {ctx} {name}: {got} != {expected[name][ctx]}"
        # the neighbouring counters saw none of the pulses
        assert await bench.read(regmap.address("RECORDS_SKIPPED", 3)) == 0

        # COUNTER_CLEAR, with an increment of context 2 in the cycle of the clear kept
        ctx = 2

        def increment(level):
            for port in PREEMPT_COUNTERS.values():
                getattr(dut, port).value = (1 << ctx) if level else 0

        await bench.write_racing(regmap.address("COUNTER_CLEAR"), 1, increment)
        for name in PREEMPT_COUNTERS:
            for other in range(CONTEXTS):
                got = await bench.read(regmap.address(name, other))
                assert got == (1 if other == ctx else 0), f"ctx {other} {name} after clear: {got}"


@pyuvm.test()
class PreemptEventCodes(RegsTest):
    expected_cycles = 340

    async def body(self):
        bench = self.bench
        for index, (name, code) in enumerate(EVT_PREEMPT.items()):
            ctx = index % CONTEXTS
            set_address = regmap.address("CONTROL_SET", ctx)
            await bench.write_config(ctx, good_config())
            await bench.write(regmap.address("IRQ_CAUSE", ctx), CAUSE_ALL)
            await bench.write(set_address, RUN)
            await bench.kill(ctx, code, port=index % KILL_PORTS)
            control = await bench.read(set_address)
            assert control == RUN | ACTIVE | DEAD | code, f"{name}: control 0x{control:08x}"
            assert (await bench.read(regmap.address("IRQ_CAUSE", ctx))) & (1 << CAUSE["DEAD"]), name
            await bench.write(regmap.address("CONTROL_CLEAR", ctx), RUN)
            await ClockCycles(cocotb.top.clk, 2)
            await bench.write(regmap.address("CONTROL_CLEAR", ctx), DEAD)
            assert await bench.read(set_address) == 0, f"{name}: not cleared"


@pyuvm.test()
class SaveRefuse(PreemptTest):
    expected_cycles = 5_060

    async def body(self):
        rng = self.random
        ctx = 3
        limit = 0x200000

        # each condition alone, and at its edges
        cases = [
            ("exactly inside at the limit", {}),
            ("at the window base", dict(SAVE_BASE=0x100000)),
            ("one chunk too long", dict(SAVE_BASE=limit - save_bytes(200) + 256)),
            ("one chunk below the base", dict(SAVE_BASE=0x100000 - 256)),
            ("at the limit", dict(SAVE_BASE=limit)),
            ("WRITES 2", dict(BUS_LIMITS=dict(READS=8, WRITES=2))),
            ("WRITES 1", dict(BUS_LIMITS=dict(READS=8, WRITES=1))),
            ("WRITES 0", dict(BUS_LIMITS=dict(READS=8, WRITES=0))),
            ("READS 0 is not checked", dict(BUS_LIMITS=dict(READS=0, WRITES=2))),
        ]
        for bit in range(8):
            cases.append((f"SAVE_BASE bit {bit}", dict(SAVE_BASE=0x100000 + (1 << bit))))
        for label, change in cases:
            config = preempt_config()
            config.update(change)
            await self.attempt(ctx, config, label)

        # the expected outcomes of the edges, from the specification alone
        config = preempt_config()
        assert save_bytes(200) == 482_048 and save_bytes(256) == 788_736
        assert expected_refuse(config) == 0
        config["SAVE_BASE"] += 256
        assert expected_refuse(config) == 1 << REFUSE["SAVE"]

        # an end past 2^32 must not wrap into the window
        for frames, base in ((200, 0xFFFF_FF00), (2, 0xFFFF_FF00), (256, 0xFFF8_0000), (200, 0xFFFF_0000)):
            config = preempt_config(frames)
            config["WINDOW_BASE"] = dict(ADDR=0x000000)
            config["WINDOW_LIMIT"] = dict(ADDR=0xFFFFFF)
            config["SAVE_BASE"] = base
            assert expected_refuse(config) == 1 << REFUSE["SAVE"]
            await self.attempt(ctx, config, f"N = {frames} from 0x{base:08x} past 2^32")
        # and the largest save area that fits below the top
        config["SAVE_BASE"] = 0xFFFF_FF00 - save_bytes(200)
        await self.attempt(ctx, config, "N = 200 ending at the top of the window")

        # ensemble sizes: odd N rounds up, the smallest and the build's largest
        for frames in (2, 3, 7, 8, 199, 255, 256):
            config = preempt_config(frames)
            await self.attempt(ctx, config, f"N = {frames} exactly inside")
            config["SAVE_BASE"] += 256
            await self.attempt(ctx, config, f"N = {frames} one chunk too long")

        # the check sees a size change made by the write just before run set
        config = preempt_config(200)
        config["RING_FRAMES"] = 300
        await self.bench.write_config(ctx, config)
        await self.bench.write(regmap.address("ENSEMBLE", ctx), regmap.field_word(CONTEXT["ENSEMBLE"], FRAMES=201,
                                                                                     HOP=4))
        await self.bench.write(regmap.address("CONTROL_SET", ctx), RUN)
        assert save_bytes(201) > save_bytes(200)
        got = await self.bench.read(regmap.address("REFUSE_CAUSE", ctx))
        assert got == 1 << REFUSE["SAVE"], f"N = 201 written just before run set: 0x{got:03x}"

        # random settings against the model, with other checks failing alongside
        for trial in range(40):
            frames = rng.choice([2, 3, 8, 100, 199, 200, 256, 257, rng.randrange(1, 257)])
            config = preempt_config(frames, writes=rng.choice([0, 1, 2, 3, 8, 31]))
            config["WINDOW_BASE"] = dict(ADDR=rng.choice([0x0, 0x1000, rng.getrandbits(24)]))
            config["WINDOW_LIMIT"] = dict(ADDR=rng.choice([0xFFFFFF, 0x2000, rng.getrandbits(24)]))
            window_limit = config["WINDOW_LIMIT"]["ADDR"] << 8
            config["SAVE_BASE"] = rng.choice([
                (window_limit - save_bytes(frames)) & 0xFFFF_FFFF,
                (window_limit - save_bytes(frames) + 256) & 0xFFFF_FFFF,
                config["WINDOW_BASE"]["ADDR"] << 8,
                rng.getrandbits(32),
                rng.getrandbits(24) << 8,
            ])
            if rng.random() < 0.2:
                config["RING_FRAMES"] = frames
            await self.attempt(ctx, config, f"random {trial}")


@pyuvm.test()
class SaveNotCheckedUnlessPreemptible(PreemptTest):
    expected_cycles = 750

    async def body(self):
        ctx = 7
        breakers = [
            ("unaligned", dict(SAVE_BASE=0x100001)),
            ("below the window", dict(SAVE_BASE=0x0)),
            ("past the limit", dict(SAVE_BASE=0x200000)),
            ("past 2^32", dict(SAVE_BASE=0xFFFF_FF00)),
            ("WRITES 1", dict(BUS_LIMITS=dict(READS=8, WRITES=1))),
        ]
        for label, change in breakers:
            config = preempt_config()
            config.update(change)
            assert expected_refuse(config) == 1 << REFUSE["SAVE"], label
            await self.attempt(ctx, config, f"{label}, preemptible")
            config["PREEMPT_CFG"] = dict(PREEMPTIBLE=0)
            assert expected_refuse(config) == 0, label
            await self.attempt(ctx, config, f"{label}, not preemptible")
        # PREEMPT.ENABLE plays no part in the check
        await self.bench.write(regmap.address("PREEMPT"), 1)
        config = preempt_config()
        config["BUS_LIMITS"] = dict(READS=8, WRITES=1)
        config["PREEMPT_CFG"] = dict(PREEMPTIBLE=0)
        await self.attempt(ctx, config, "WRITES 1 with PREEMPT.ENABLE set, not preemptible")


@pyuvm.test()
class SaveFramesBeyondBuild(PreemptTest):
    expected_cycles = 200

    async def body(self):
        # FRAMES is refused for SIZE here, and REFUSE_CAUSE must still show the save area past the limit
        config = preempt_config(511)
        config["WINDOW_BASE"] = dict(ADDR=0x0)
        config["WINDOW_LIMIT"] = dict(ADDR=0x2000)
        config["SAVE_BASE"] = 0
        assert save_bytes(511) == 3_150_080
        assert expected_refuse(config) & (1 << REFUSE["SAVE"])
        await self.attempt(3, config, "N = 511 in a 2 MB window")

import functools

import cocotb
from cocotb.triggers import RisingEdge

# every watchdog stops a test at this multiple of the cycles it was measured to take, and never below the floor
FACTOR = 3
FLOOR = 2_000


def cycle_limit(expected):
    return max(FLOOR, FACTOR * expected)


class Watchdog:
    def __init__(self, clock, expected, name, log=None):
        self.clock = clock
        self.expected = expected
        self.limit = cycle_limit(expected)
        self.name = name
        self.log = log or cocotb.log
        self.cycles = 0
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._count())
        return self

    async def _count(self):
        edge = RisingEdge(self.clock)
        while self.cycles < self.limit:
            await edge
            self.cycles += 1
        raise AssertionError(f"cycle watchdog: {self.name} still running after {self.cycles} cycles, "
                             f"{self.expected} expected")

    def stop(self):
        if self.task is not None and not self.task.done():
            self.task.cancel()
            self.log.info(f"cycle watchdog: {self.name} used {self.cycles} of {self.limit} cycles "
                          f"({self.expected} expected)")


def own_expected(test):
    # the figure of the test class itself: a derived test runs longer or shorter than its parent
    return type(test).__dict__.get("expected_cycles")


def watched(expected):
    """cocotb test function with a cycle watchdog on dut.clk"""
    def wrap(function):
        @functools.wraps(function)
        async def run(dut, *args, **kwargs):
            watchdog = Watchdog(dut.clk, expected, function.__name__).start()
            try:
                return await function(dut, *args, **kwargs)
            finally:
                watchdog.stop()
        return run
    return wrap


class WatchedTest:
    """pyuvm test mixin: a cycle watchdog on the clock of the top level from the test's expected_cycles"""

    def watchdog_expected(self):
        expected = own_expected(self)
        if expected is None:
            raise AssertionError(f"{type(self).__name__} has no expected_cycles for its cycle watchdog")
        return expected

    def start_of_simulation_phase(self):
        super().start_of_simulation_phase()
        expected = self.watchdog_expected()
        self.watchdog = None
        if expected is not None:
            self.watchdog = Watchdog(cocotb.top.clk, expected, type(self).__name__, self.logger).start()

    def report_phase(self):
        super().report_phase()
        if self.watchdog is not None:
            self.watchdog.stop()

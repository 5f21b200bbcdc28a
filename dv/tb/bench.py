"""Cycle loop of the top-level testbench.

Every component drives its inputs at the falling clock edge and samples the ports in the read-only phase that
follows, so what it samples is exactly what the next rising edge will see, combinational readies included.
Edges are numbered from 1; a handshake sampled before edge n is said to happen at edge n.
"""

import os
import random
import time

import cocotb
from cocotb.clock import Clock
from cocotb._gpi_triggers import current_gpi_trigger
from cocotb.handle import LogicArrayObject, LogicObject, PackedObject, _GPISetAction, _schedule_write
from cocotb.triggers import Event, FallingEdge, ReadOnly

CLOCK_PS = 2500
ERROR_LIMIT = 40
_DEPOSIT = _GPISetAction.DEPOSIT
PROGRESS = int(os.environ.get("TB_PROGRESS", "0"))
TRACE = bool(os.environ.get("TB_TRACE"))


class TestFailure(AssertionError):
    pass


# logic signals are read as bit strings straight from the simulator, which skips building a Logic or LogicArray
# every cycle; a string with any digit other than 0 and 1 takes the handle's own value and its conversion. The
# simulator gives the top level's vector ports as packed objects.
_BIT_STRINGS = (LogicObject, LogicArrayObject, PackedObject)
_VECTORS = (LogicArrayObject, PackedObject)


def known_bits(handle):
    """The value of a logic signal whose bits are all 0 or 1, else None."""
    if type(handle) not in _BIT_STRINGS:
        return None
    try:
        return int(handle._handle.get_signal_val_binstr(), 2)
    except ValueError:
        return None


def read(handle):
    if type(handle) in _BIT_STRINGS:
        try:
            return int(handle._handle.get_signal_val_binstr(), 2)
        except ValueError:
            pass
    value = handle.value
    try:
        return int(value)
    except ValueError:
        raise TestFailure(f"{handle._name} is {value}") from None


def read_vector(handle):
    if type(handle) in _BIT_STRINGS:
        try:
            return int(handle._handle.get_signal_val_binstr(), 2)
        except ValueError:
            pass
    value = handle.value
    try:
        return value.to_unsigned()
    except ValueError:
        raise TestFailure(f"{handle._name} is {value}") from None


class Pin:
    """An input port that is written only when its value changes; driven holds the value last written.

    A logic port given a non-negative integer is written as the value setter would write it, through cocotb's own
    queue of deposits for the next read-write phase, with the setter's range check and phase check but without
    its dispatch on the value's type. Any other port or value takes the setter itself."""

    __slots__ = ("handle", "driven", "_write", "_text", "_width", "_high")

    def __init__(self, handle, value=None):
        self.handle = handle
        self.driven = None
        self._write = None
        kind = type(handle)
        if kind is LogicObject:
            self._write = handle._handle.set_signal_val_binstr
            self._text = True
            self._width = 1
            self._high = 1
        elif kind in _VECTORS:
            self._width = len(handle)
            self._high = handle._max_val
            self._text = self._width > 32
            self._write = handle._handle.set_signal_val_binstr if self._text else handle._handle.set_signal_val_int
        if value is not None:
            self.set(value)

    def set(self, value):
        if value == self.driven:
            return
        write = self._write
        if write is None or value.__class__ is not int or not 0 <= value <= self._high:
            self.handle.value = value
        else:
            if current_gpi_trigger().__class__ is ReadOnly:
                raise RuntimeError("Attempting settings a value during the ReadOnly phase.")
            _schedule_write(self.handle, write, _DEPOSIT, f"{value:0{self._width}b}" if self._text else value)
        self.driven = value


class Bench:
    def __init__(self, dut, seed, name="top"):
        self.dut = dut
        self.seed = seed
        self.name = name
        self.rng = random.Random(seed)
        self.log = dut._log
        self.edge = 0
        self.limit = 2_000_000
        self.rst_n = 0
        self.reset_edge = 0
        self.components = []
        self.waiters = []
        self.errors = []
        self.notes = []
        self.on_reset = []
        # rst_n is low from time zero and the clock starts low, so that the first clock edge finds the block in
        # reset even where a random initial state left no falling edge on the internal reset
        self._rst_driven = 0
        self.dut.rst_n.value = 0

    def add(self, component):
        self.components.append(component)
        return component

    # failures

    def fail(self, message):
        """A hard failure: the run stops here."""
        self.log.error(f"edge {self.edge}: {message}")
        raise TestFailure(f"edge {self.edge}: {message}")

    def error(self, message):
        """A soft failure: the run goes on so that more cases are seen, and the test fails at its end."""
        self.errors.append(f"edge {self.edge}: {message}")
        if len(self.errors) <= ERROR_LIMIT:
            self.log.error(f"edge {self.edge}: {message}")
        if len(self.errors) > 10 * ERROR_LIMIT:
            raise TestFailure(f"{len(self.errors)} errors, stopping; first: {self.errors[0]}")

    def check(self, condition, message):
        if not condition:
            self.error(message)

    def finish(self):
        for note in self.notes:
            self.log.info(note)
        if self.errors:
            raise TestFailure(f"{len(self.errors)} errors; first: {self.errors[0]}")

    # running

    def start(self):
        # the clock toggles in the simulator's own callbacks, which saves two Python task switches a cycle
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PS, unit="ps", impl="gpi").start(start_high=False))
        for component in self.components:
            component.drive()
        return cocotb.start_soon(self._run())

    async def _run(self):
        clock = self.dut.clk
        falling = FallingEdge(clock)
        read_only = ReadOnly()
        components = self.components
        drives = samples = ()
        self.started = time.time()
        while True:
            await falling
            if self._rst_driven != self.rst_n:
                self.dut.rst_n.value = self.rst_n
                self._rst_driven = self.rst_n
            # a component added or inserted by a test is picked up at the next phase
            if len(drives) != len(components):
                drives = [component.drive for component in components]
            for drive in drives:
                drive()
            await read_only
            self.edge += 1
            if len(samples) != len(components):
                samples = [component.sample for component in components]
            edge = self.edge
            for sample in samples:
                sample(edge)
            if self.waiters:
                self._wake()
            if PROGRESS and self.edge % PROGRESS == 0:
                self.log.info(f"edge {self.edge}, {time.time() - self.started:.1f} s")
            if self.edge >= self.limit:
                self.fail(f"cycle budget of {self.limit} edges used up (hang)")

    def _wake(self):
        keep = []
        for waiter in self.waiters:
            predicate, event, deadline, what, started = waiter
            if predicate():
                event.set()
            elif self.edge >= deadline:
                self.fail(f"timed out after {deadline - started} edges waiting for {what}")
            else:
                keep.append(waiter)
        self.waiters = keep

    async def until(self, predicate, limit, what):
        if predicate():
            return
        event = Event()
        self.waiters.append([predicate, event, self.edge + limit, what, self.edge])
        await event.wait()

    async def writable(self):
        """Resume where signals and arrays may be written (the test's own code runs in the read-only phase)."""
        await FallingEdge(self.dut.clk)

    async def cycles(self, count):
        target = self.edge + count
        await self.until(lambda: self.edge >= target, count + 1, f"{count} cycles")

    async def reset(self, cycles=4):
        """Assert rst_n for some cycles; components drop what the reset clears."""
        self.rst_n = 0
        for hook in self.on_reset:
            hook()
        await self.cycles(cycles)
        self.rst_n = 1
        self.reset_edge = self.edge + 1


class ResetMonitor:
    """Outputs that the specification holds low while rst_n is low."""

    NAMES = ("s_key_tready", "m_res_tvalid", "s_axil_awready", "s_axil_wready", "s_axil_bvalid",
             "s_axil_arready", "s_axil_rvalid", "m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "irq")

    def __init__(self, bench):
        self.bench = bench
        self.handles = [getattr(bench.dut, name) for name in self.NAMES]

    def drive(self):
        pass

    def sample(self, edge):
        # From a random initial state the internal reset may start low with no falling edge, so registers
        # clear only at the first clock edge of the power-on reset; outputs are checked from the next cycle.
        if edge <= 2:
            return
        if self.bench._rst_driven == 0:
            for handle in self.handles:
                if read(handle):
                    self.bench.error(f"{handle._name} high during reset")


class IrqMonitor:
    def __init__(self, bench):
        self.bench = bench
        self.handle = bench.dut.irq
        self.level = 0
        self.rises = []

    def drive(self):
        pass

    def sample(self, edge):
        level = read(self.handle)
        if level and not self.level:
            self.rises.append(edge)
        self.level = level

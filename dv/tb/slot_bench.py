"""State and checks shared by the unit benches that drive one pipeline slot per cycle (om_dir, om_spt)."""

import random
from collections import Counter

import cocotb.utils
from cocotb.triggers import First, RisingEdge, Timer


class SlotBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.slots = {}
        self.expected = {}
        self.backdoor = []
        self.stats = Counter()
        self.errors = []
        self.scrub = False
        self.last_waiting = 0
        self.probe = None
        self.probed = None

    async def clearing_sweep(self, done, started, limit, clock_ps):
        """Wait for done, at most limit cycles, and log the sweep's length from started (in ps)."""
        await First(RisingEdge(done), Timer(limit * clock_ps, unit="ps"))
        cycles = (cocotb.utils.get_sim_time(unit="ps") - started) // clock_ps
        assert int(done.value) == 1, "sweep did not end"
        self.dut._log.info("clearing sweep took %d cycles", cycles)
        return cycles

    def apply_backdoor(self):
        """Run the RAM writes queued for this cycle, after the ports are driven."""
        for action in self.backdoor:
            action()
        self.backdoor.clear()

    def check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")
            self.dut._log.error("cycle %d: %s", self.cycle, message)
            assert len(self.errors) < 20, "too many mismatches"

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def finish(self):
        self.dut._log.info("stats %s", dict(self.stats))
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

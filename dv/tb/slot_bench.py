"""State and checks shared by the unit benches that drive one pipeline slot per cycle (om_dir, om_spt)."""

import random
from collections import Counter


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

"""The key port's bubble rule at 100% offered load and the scrubber checks of the unit benches that run at it."""


class IntakeGaps:
    """A key every cycle, and one cycle without a key once the run of admitted keys reaches the limit while a
    write or scrub access waits."""

    def __init__(self, bubble):
        self.bubble = bubble
        self.run = 63
        self.decided = set()

    def gap(self, cycle, stage):
        # a bubble decided in cycle c leaves stage s without a lookup in cycle c + 1 + s
        return cycle - 1 - stage in self.decided

    def decide(self, cycle, waiting):
        admitted = cycle - 1 not in self.decided
        run_next = min(self.run + 1, 63) if admitted else 0
        if run_next >= self.bubble and waiting:
            self.decided.add(cycle)
        self.run = run_next


def full_load_policy(gaps, lookup, idle):
    """Slot policy of a unit bench whose stage 1 follows the key port: a lookup in every slot but the gaps."""

    def choose(bench):
        if bench.cycle > 0:
            gaps.decide(bench.cycle - 1, bench.last_waiting)
        if gaps.gap(bench.cycle, 1):
            return idle
        return lookup(bench)

    return choose


class ScrubWatch:
    """One scrubber at full load, fed its request, grant, write, address and pass pulse every cycle.

    Each access is granted within BUBBLE + 1 + stage cycles of its request, a write-back goes only to a planted
    word after its read and within BUBBLE + stage + 5 cycles of it, and a pass is reported 3 cycles after the read
    of the last word and within the specified bound of its first read."""

    def __init__(self, name, stage, count, planted, bubble, interval):
        self.name = name
        self.stage = stage
        self.count = count
        self.planted = planted
        self.bubble = bubble
        self.per_pass = (interval + bubble + stage + 4) * (count + 4 * len(planted))
        self.pending = None
        self.read_at = {}
        self.repaired = set()
        self.starts = []
        self.last_read = None
        self.pulses = 0
        self.longest = 0
        self.refused = 0

    def observe(self, number, request, grant, write, address, pass_pulse):
        if request and self.pending is None:
            self.pending = number
        if not request:
            self.pending = None
        if request and not grant:
            self.refused += 1
        if grant:
            wait = number - self.pending
            self.longest = max(self.longest, wait)
            assert wait <= self.bubble + 1 + self.stage, f"{self.name} scrub access waited {wait} cycles"
            self.pending = None
            if write:
                assert address in self.planted and address in self.read_at, f"{self.name} write-back of {address}"
                delay = number - self.read_at[address]
                assert delay <= self.bubble + self.stage + 5, \
                    f"{self.name} {address}: write-back {delay} cycles after its read"
                self.repaired.add(address)
            else:
                if address in self.planted and address not in self.repaired:
                    self.read_at[address] = number
                if address == 0:
                    self.starts.append(number)
                if address == self.count - 1:
                    self.last_read = number
        if pass_pulse:
            self.pulses += 1
            assert self.last_read == number - 3, f"{self.name} pass reported without its last read"
            duration = number - self.starts.pop(0)
            assert duration <= self.per_pass, f"{self.name} pass took {duration} cycles, bound {self.per_pass}"

    def check_done(self):
        """Some access found its RAM busy, and every planted word was written back."""
        assert self.refused > 0, f"{self.name}: no scrub access ever found its RAM busy"
        assert self.repaired == set(self.planted), f"{self.name}: repaired {self.repaired}"


class AgedScrubWatch:
    """One scrubber beside an update stream, fed its request, grant, write and address every cycle: each access
    is granted within bound cycles of its request. Given the planted words, a write-back goes only to a planted
    word after its read and within bound + 4 cycles of it, and done is set once the word at address last is read."""

    def __init__(self, name, bound, planted=None, last=None):
        self.name = name
        self.bound = bound
        self.planted = planted
        self.last = last
        self.pending = None
        self.longest = 0
        self.read_at = {}
        self.repaired = set()
        self.accesses = 0
        self.done = False

    def observe(self, number, request, grant, write, address):
        """Follow one cycle; True when an access was granted in it."""
        if request and self.pending is None:
            self.pending = number
        if not request:
            self.pending = None
        if not grant:
            assert self.pending is None or number - self.pending < self.bound, \
                f"{self.name} scrub access still waiting after {number - self.pending} cycles, bound {self.bound}"
            return False
        wait = number - self.pending
        self.longest = max(self.longest, wait)
        assert wait <= self.bound, f"{self.name} scrub access waited {wait} cycles, bound {self.bound}"
        self.pending = None
        if self.planted is None:
            return True
        self.accesses += 1
        if write:
            assert address in self.planted and address in self.read_at, f"{self.name} write-back of {address}"
            delay = number - self.read_at[address]
            assert delay <= self.bound + 4, f"{self.name} {address}: write-back {delay} cycles after its read"
            self.repaired.add(address)
        elif address in self.planted and address not in self.repaired:
            self.read_at[address] = number
        self.done = self.done or (not write and address == self.last)
        return True

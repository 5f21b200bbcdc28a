"""Key arrivals of a forwarding pipe for the uRPF rate tests, and the key port seen slot by slot: the wait of each
key, and the runs of lookup slots between the cycles without one."""

from collections import Counter

from .bench import read


def mean_of(counts):
    total = sum(counts.values())
    return sum(value * count for value, count in counts.items()) / total if total else 0.0


class Arrivals:
    """Keys that arrive in count of every window cycles, at places drawn afresh in each window, and queue in order
    for the key port. The key driver offers the head of the queue in every cycle, second slots included."""

    def __init__(self, top, make, count=3, window=8):
        self.bench = top.bench
        self.rng = top.rng
        self.keys = top.keys
        self.make = make
        self.count = count
        self.window = window
        self.active = False
        self.cycle = 0
        self.places = set()
        self.arrived = {}
        self.total = 0
        self.deepest = 0
        # an arrival is offered in its own cycle when the queue is empty, so this drives before the key driver
        components = self.bench.components
        components.insert(components.index(top.keys), self)

    def start(self):
        self.active = True
        self.cycle = 0

    def stop(self):
        self.active = False

    def drive(self):
        if not self.active:
            return
        place = self.cycle % self.window
        if place == 0:
            self.places = set(self.rng.sample(range(self.window), self.count))
        if place in self.places:
            lookup = self.make()
            self.arrived[id(lookup)] = self.bench.edge + 1
            self.keys.queue.append(lookup)
            self.total += 1
        self.cycle += 1
        self.deepest = max(self.deepest, len(self.keys.queue) + (self.keys.current is not None))

    def sample(self, edge):
        pass


class PortWatch:
    """The key port edge by edge, from after the key driver's own sample.

    Each transferred key gets its wait, the edges from the first at which it was offered to the one at which it
    transferred, and with an arrival process its delay from its arrival. Every lookup slot is one of K (a key
    without uRPF), F (the destination half of a key with uRPF) or S (its source half, in the second slot), and the
    runs of consecutive slots are kept with the way each ended: by a cycle with tvalid high and tready low
    ("stall", with the result slots then reserved) or by a cycle without a key offered ("idle")."""

    def __init__(self, top, arrivals=None):
        self.bench = top.bench
        self.keys = top.keys
        self.sink = top.sink
        self.arrivals = arrivals
        self.tready = top.bench.dut.s_key_tready
        top.keys.listeners.append(self._accepted)
        top.bench.add(self)
        top.bench.on_reset.append(self._reset)
        self.measuring = True
        self.accepted = []
        self.clear()
        self._reset()

    def clear(self):
        self.waits = Counter()
        self.delays = Counter()
        self.runs = []
        self.second_waits = 0
        self.stalls = 0
        self.longest_stall = 0

    def _reset(self):
        self.run = []
        self.now = None
        self.pair_edge = None
        self.offer_key = None
        self.offer_edge = None
        self.reserved = 0
        self.stall = 0

    def _accepted(self, lookup):
        self.now = lookup
        if len(self.accepted) > 4096:
            del self.accepted[:2048]
        self.accepted.append((lookup.edge, lookup))
        first = self.offer_edge if self.offer_key is lookup else lookup.edge
        self.offer_key = None
        arrival = self.arrivals.arrived.pop(id(lookup), None) if self.arrivals is not None else None
        if self.measuring:
            self.waits[lookup.edge - first] += 1
            if arrival is not None:
                self.delays[lookup.edge - arrival] += 1

    def key_at(self, edge):
        """The key transferred at edge, if any of the recent ones."""
        for accepted, lookup in reversed(self.accepted):
            if accepted == edge:
                return lookup
            if accepted < edge:
                return None
        return None

    def drive(self):
        pass

    def sample(self, edge):
        if self.bench._rst_driven == 0:
            self._reset()
            return
        keys = self.keys
        valid = keys.valid
        ready = read(self.tready)
        second = self.pair_edge is not None and edge == self.pair_edge + 1
        lookup = self.now
        kind = "S" if second else None
        if lookup is not None and not second:
            kind = "F" if lookup.source is not None else "K"
        current = keys.current
        if valid and current is not None and current is not self.offer_key:
            self.offer_key = current
            self.offer_edge = edge

        stalled = valid and not ready and not second
        if second and valid and not ready and self.measuring:
            self.second_waits += 1
        if kind is not None:
            self.run.append(kind)
        elif self.run:
            self.runs.append((edge, "".join(self.run), "stall" if stalled else "idle", self.reserved))
            self.run = []
        if stalled:
            self.stall += 1
            if self.measuring:
                self.stalls += 1
                self.longest_stall = max(self.longest_stall, self.stall)
        else:
            self.stall = 0

        self.pair_edge = edge if lookup is not None and lookup.source is not None else None
        self.now = None
        self.reserved = len(self.sink.pending)

    def wait_figures(self):
        """(keys, mean wait, longest wait, share of keys that waited)."""
        total = sum(self.waits.values())
        waited = total - self.waits.get(0, 0)
        return total, mean_of(self.waits), max(self.waits, default=0), waited / total if total else 0.0

    def delay_figures(self):
        total = sum(self.delays.values())
        return total, mean_of(self.delays), max(self.delays, default=0)

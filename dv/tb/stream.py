"""Key driver and result sink of the lookup streams, with the latency check."""

import random
from collections import deque

from model.omodel import urpf

from . import defs
from .bench import Pin, read, read_vector

CREDITS = defs.OM_RESULT_CREDITS


class Lookup:
    """A key; with source set (an address of the key's family) it asks for a uRPF check of that source.
    expect and source_expect, when given, are the allowed answers of each half, or ANY, in place of the brute
    force: (status, length, index) tuples, or for the destination also (status, length, index, resolved, group)
    tuples, a three-field answer standing for one with resolved and group 0. flow_hash is the key's 16-bit flow
    hash; the key driver draws one at random when it is None and keeps it here."""

    __slots__ = ("vrf", "family", "address", "tag", "edge", "low", "high", "expect", "source", "allow_default",
                 "source_expect", "flow_hash")

    def __init__(self, vrf, family, address, expect=None, source=None, allow_default=False, source_expect=None,
                 flow_hash=None):
        self.vrf = vrf
        self.family = family
        self.address = address
        self.expect = expect
        self.source = source
        self.allow_default = bool(allow_default)
        self.source_expect = source_expect
        self.flow_hash = flow_hash
        self.tag = 0
        self.edge = 0
        self.low = 0
        self.high = 0

    @property
    def urpf(self):
        return self.source is not None

    def describe(self):
        family = "ipv6" if self.family else "ipv4"
        digits = 8 if self.family == 0 else 32
        text = f"vrf {self.vrf} {family} {self.address:0{digits}x} tag {self.tag:04x}"
        if self.source is not None:
            text += f" source {self.source:0{digits}x}{' allow default' if self.allow_default else ''}"
        if self.flow_hash is not None:
            text += f" hash {self.flow_hash:04x}"
        return text


class KeyDriver:
    """Offers keys with random gaps and holds each one until it transfers."""

    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng
        dut = bench.dut
        self.tvalid = Pin(dut.s_key_tvalid, 0)
        self.tready = dut.s_key_tready
        self.tdata = Pin(dut.s_key_tdata, 0)
        # flow hashes have a generator of their own, so that drawing them changes no other random choice of a test
        self.hash_rng = random.Random(bench.seed ^ 0x5EED_F10E)
        self.queue = deque()
        self.source = None
        self.rate = 1.0
        self.pause_chance = 0.0
        self.pause = (1, 20)
        self.current = None
        self.valid = 0
        self.hold_off = 0
        self.next_tag = 0
        self.sent = 0
        self.listeners = []
        self.ready_low_with_valid = 0
        self.ready = 0
        self.run_length = 0
        self.runs = []
        # a pipe that offers no key in a pair's second slot
        self.skip_second_slot = False
        self.pair_edge = None
        self.pairs = 0
        self.second_slot_waits = 0
        bench.on_reset.append(self.reset)

    def reset(self):
        self.current = None
        self.pair_edge = None

    def offer(self, lookups):
        self.queue.extend(lookups)

    def idle(self):
        return self.current is None and not self.queue

    def _next(self):
        if self.queue:
            return self.queue.popleft()
        if self.source is not None:
            return self.source()
        return None

    def in_second_slot(self, edge):
        return self.pair_edge is not None and edge == self.pair_edge + 1

    def drive(self):
        if self.current is None:
            lookup = None
            if self.skip_second_slot and self.in_second_slot(self.bench.edge + 1):
                pass
            elif self.hold_off:
                self.hold_off -= 1
            elif self.rate >= 1.0 or self.rng.random() < self.rate:
                lookup = self._next()
            if lookup is not None:
                self.current = lookup
                lookup.tag = self.next_tag
                self.next_tag = (self.next_tag + 1) & 0xFFFF
                self.tdata.set(self.encode(lookup))
        valid = 1 if self.current is not None else 0
        if valid != self.valid:
            self.tvalid.set(valid)
            self.valid = valid

    def encode(self, lookup):
        """Ignored bits are random: 127:32 of an IPv4 address, 159, and for a key without uRPF 158 and 287:160.
        The flow hash goes to bits 303:288."""
        rng = self.rng
        if lookup.flow_hash is None:
            lookup.flow_hash = self.hash_rng.getrandbits(defs.OM_FLOW_HASH_BITS)
        address = lookup.address
        if lookup.family == 0:
            address |= rng.getrandbits(96) << 32
        data = (address | (lookup.tag << 128) | (lookup.vrf << 144) | (lookup.family << 156)
                | (rng.getrandbits(1) << 159) | (lookup.flow_hash << defs.OM_KEY_HASH_LSB))
        if lookup.source is None:
            return data | (rng.getrandbits(1) << urpf.ALLOW_DEFAULT_BIT) | (rng.getrandbits(128) << urpf.SOURCE_LSB)
        source = urpf.source_field(lookup.family, lookup.source)
        if lookup.family == 0:
            source |= rng.getrandbits(96) << (urpf.SOURCE_LSB + 32)
        return data | urpf.request_bits(lookup.allow_default) | source

    def sample(self, edge):
        ready = read(self.tready)
        self.ready = ready
        if self.in_second_slot(edge):
            # the source half takes this slot whatever tready shows; IntakeMonitor checks that tready is low
            if not (self.valid and ready):
                self.run_length += 1
                if self.valid:
                    self.ready_low_with_valid += 1
                    self.second_slot_waits += 1
                return
        if not self.valid:
            if self.run_length:
                self.runs.append(self.run_length)
                self.run_length = 0
            return
        if not ready:
            self.ready_low_with_valid += 1
            if self.run_length:
                self.runs.append(self.run_length)
                self.run_length = 0
            return
        self.run_length += 1
        lookup = self.current
        lookup.edge = edge
        self.current = None
        self.sent += 1
        if lookup.source is not None:
            self.pair_edge = edge
            self.pairs += 1
        for listener in self.listeners:
            listener(lookup)
        if self.pause_chance and self.rng.random() < self.pause_chance:
            self.hold_off = self.rng.randint(*self.pause)


class ResultSink:
    """Takes results with random backpressure and checks each against its key's transfer edge.

    A result must transfer at the first edge, at or after the latency (read from GEOMETRY by the environment)
    past its key and after the result before it, at which tready is high.
    """

    def __init__(self, bench, on_result):
        self.bench = bench
        self.rng = bench.rng
        dut = bench.dut
        self.tvalid = dut.m_res_tvalid
        self.tready = Pin(dut.m_res_tready, 0)
        self.tdata = dut.m_res_tdata
        self.on_result = on_result
        self.pending = deque()
        self.ready = 0
        self.ready_chance = 1.0
        self.stall_chance = 0.0
        self.stall = (1, 40)
        self.stall_left = 0
        self.hold = False
        self.last_edge = 0
        self.last_valid = 0
        self.last_data = None
        self.received = 0
        self.dropped = 0
        self.max_outstanding = 0
        self.latency = None
        bench.on_reset.append(self.reset)

    def reset(self):
        self.dropped += len(self.pending)
        self.pending.clear()
        self.last_valid = 0
        self.last_edge = 0

    def key_sent(self, lookup):
        if self.latency is None:
            self.bench.fail(f"key {lookup.describe()} transferred before the latency was read from GEOMETRY")
        self.pending.append(lookup)
        if len(self.pending) > self.max_outstanding:
            self.max_outstanding = len(self.pending)
        if len(self.pending) > CREDITS:
            self.bench.fail(f"{len(self.pending)} keys admitted without a result, more than {CREDITS} slots")

    def drive(self):
        if self.hold:
            ready = 0
        elif self.stall_left:
            self.stall_left -= 1
            ready = 0
        elif self.stall_chance and self.rng.random() < self.stall_chance:
            self.stall_left = self.rng.randint(*self.stall) - 1
            ready = 0
        else:
            ready = 1 if self.ready_chance >= 1.0 or self.rng.random() < self.ready_chance else 0
        if ready != self.ready:
            self.tready.set(ready)
            self.ready = ready

    def sample(self, edge):
        bench = self.bench
        valid = read(self.tvalid)
        data = read_vector(self.tdata) if valid else None
        if self.last_valid:
            if not valid:
                bench.fail("m_res_tvalid dropped before the transfer")
            if data != self.last_data:
                bench.fail(f"m_res_tdata changed from {self.last_data:024x} to {data:024x} while stalled")
        transfer = valid and self.ready
        self.last_valid = valid and not self.ready
        self.last_data = data
        if bench._rst_driven == 0:
            return

        head = self.pending[0] if self.pending else None
        if head is not None:
            due = max(head.edge + self.latency, self.last_edge + 1)
            if transfer and edge < due:
                bench.fail(f"result for key {head.describe()} (edge {head.edge}) at edge {edge}, before edge {due}")
            if self.ready and not transfer and edge >= due:
                bench.fail(f"no result for key {head.describe()} sent at edge {head.edge} by edge {edge} "
                           f"with tready high (due at edge {due})")
        elif transfer:
            bench.fail(f"result {data:024x} without a key")
        if not transfer:
            return
        self.pending.popleft()
        self.last_edge = edge
        self.received += 1
        self.on_result(head, data, edge)


class IntakeMonitor:
    """Sorts the cycles in which a key waits with tready low: in a pair's second slot, for a result slot (all 64
    reserved) or otherwise. tready must be low in every second slot.

    It samples ahead of the key driver and the sink, so the slots it counts are those reserved before the edge.
    """

    def __init__(self, bench, keys, sink):
        self.bench = bench
        self.keys = keys
        self.sink = sink
        self.tready = bench.dut.s_key_tready
        self.expect_open = False
        self.credit = 0
        self.other = 0
        self.second = 0
        self.stretch = 0
        self.stretches = []
        self.other_edges = []

    def clear(self):
        self.credit = self.other = self.second = 0
        self.stretch = 0
        self.stretches = []
        self.other_edges = []

    def drive(self):
        pass

    def sample(self, edge):
        bench = self.bench
        if bench._rst_driven == 0:
            return
        ready = read(self.tready)
        reserved = len(self.sink.pending)
        if ready and reserved >= CREDITS:
            bench.fail(f"s_key_tready high with all {CREDITS} result slots reserved")
        if self.keys.in_second_slot(edge):
            if ready:
                bench.error(f"s_key_tready high in the second slot of the pair accepted at edge {edge - 1}")
            if self.stretch:
                self.stretches.append(self.stretch)
                self.stretch = 0
            if self.keys.valid:
                self.second += 1
            return
        if not self.keys.valid:
            ready = 1
        if ready or reserved >= CREDITS:
            if self.stretch:
                self.stretches.append(self.stretch)
                self.stretch = 0
            if not ready:
                self.credit += 1
            return
        self.other += 1
        self.stretch += 1
        if len(self.other_edges) < 1000:
            self.other_edges.append(edge)
        if self.expect_open:
            bench.error(f"s_key_tready low with a key waiting, {reserved} result slots reserved and no write "
                        "waiting")

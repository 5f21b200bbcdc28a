"""Host memory: an AXI4 slave over a sparse memory of 32-byte beats, with protocol checks of the master."""

from collections import deque

from . import defs
from .bench import TRACE, Pin, read, read_vector

BEAT_BYTES = 32
OKAY = 0
SLVERR = 2
DECERR = 3
BURST_INCR = 1
SIZE_BEAT = 5
BURST_BEATS_MAX = defs.OM_FETCH_BURST_MAX
READ_BURSTS_MAX = defs.OM_FETCH_BURSTS_MAX
PAGE = 4096
FULL_STROBE = (1 << BEAT_BYTES) - 1


def merge(old, data, strobe):
    if strobe == FULL_STROBE:
        return data
    for byte in range(BEAT_BYTES):
        if strobe >> byte & 1:
            mask = 0xFF << (8 * byte)
            old = (old & ~mask) | (data & mask)
    return old


class HostMemory:
    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng
        dut = bench.dut
        self.arvalid = dut.m_axi_arvalid
        self.arready = Pin(dut.m_axi_arready, 0)
        self.arid = dut.m_axi_arid
        self.araddr = dut.m_axi_araddr
        self.arlen = dut.m_axi_arlen
        self.arsize = dut.m_axi_arsize
        self.arburst = dut.m_axi_arburst
        self.rvalid = Pin(dut.m_axi_rvalid, 0)
        self.rready = dut.m_axi_rready
        self.rid = Pin(dut.m_axi_rid, 0)
        self.rdata = Pin(dut.m_axi_rdata, 0)
        self.rresp = Pin(dut.m_axi_rresp, 0)
        self.rlast = Pin(dut.m_axi_rlast, 0)
        self.awvalid = dut.m_axi_awvalid
        self.awready = Pin(dut.m_axi_awready, 0)
        self.awid = dut.m_axi_awid
        self.awaddr = dut.m_axi_awaddr
        self.awlen = dut.m_axi_awlen
        self.awsize = dut.m_axi_awsize
        self.awburst = dut.m_axi_awburst
        self.wvalid = dut.m_axi_wvalid
        self.wready = Pin(dut.m_axi_wready, 0)
        self.wdata = dut.m_axi_wdata
        self.wstrb = dut.m_axi_wstrb
        self.wlast = dut.m_axi_wlast
        self.bvalid = Pin(dut.m_axi_bvalid, 0)
        self.bready = dut.m_axi_bready
        self.bid = Pin(dut.m_axi_bid, 0)
        self.bresp = Pin(dut.m_axi_bresp, 0)

        self.data = {}
        self.read_errors = {}
        self.write_errors = {}
        self.read_latency = (1, 40)
        self.write_latency = (1, 20)
        self.arready_chance = 0.8
        self.rvalid_chance = 0.9
        self.awready_chance = 0.8
        self.wready_chance = 0.8
        self.read_region = None
        self.write_region = None
        self.reads_forbidden = None
        self.read_hooks = []
        self.write_hooks = []

        self.bursts = deque()
        self.last_ready = 0
        self.r_beat = None
        self.writes = deque()
        self.write_beats = deque()
        self.responses = deque()
        self.b_shown = None
        self.pending_ar = None
        self.pending_aw = None
        self.pending_w = None
        self.reads_accepted = 0
        self.beats_read = 0
        self.writes_done = 0
        self.max_bursts = 0
        self.over_limit = 0
        self.first_read = None
        bench.on_reset.append(self.reset)

    def reset(self):
        self.first_read = None
        self.bursts.clear()
        self.writes.clear()
        self.write_beats.clear()
        self.responses.clear()
        self.r_beat = None
        self.b_shown = None
        self.pending_ar = self.pending_aw = self.pending_w = None

    def outstanding(self):
        """Read bursts and write responses not yet finished."""
        return len(self.bursts) + len(self.writes) + len(self.responses) + (1 if self.b_shown else 0)

    # software side

    def write_beat(self, address, value):
        self.data[address] = value

    # pins

    def drive(self):
        rng = self.rng
        bench = self.bench
        up = bench.rst_n == 1
        self.arready.set(1 if up and rng.random() < self.arready_chance else 0)
        self.awready.set(1 if up and rng.random() < self.awready_chance else 0)
        self.wready.set(1 if up and rng.random() < self.wready_chance else 0)

        if self.r_beat is None and self.bursts and up:
            burst = self.bursts[0]
            if bench.edge + 1 >= burst[3] and rng.random() < self.rvalid_chance:
                address = burst[0] + BEAT_BYTES * burst[2]
                self.r_beat = address
                self.rdata.set(self.data.get(address, 0))
                self.rresp.set(self.read_errors.get(address, OKAY))
                self.rlast.set(1 if burst[2] == burst[1] - 1 else 0)
        self.rvalid.set(1 if self.r_beat is not None else 0)

        if self.b_shown is None and self.responses and up and bench.edge + 1 >= self.responses[0][0]:
            self.b_shown = self.responses.popleft()
            self.bresp.set(self.b_shown[1])
        self.bvalid.set(1 if self.b_shown is not None else 0)

    def sample(self, edge):
        bench = self.bench
        if bench._rst_driven == 0:
            return

        # read data, ahead of new bursts so that a burst ending at the edge makes room
        if self.r_beat is not None and read(self.rready):
            address = self.r_beat
            self.r_beat = None
            burst = self.bursts[0]
            burst[2] += 1
            if burst[2] == burst[1]:
                self.bursts.popleft()
            self.beats_read += 1
            response = self.read_errors.get(address, OKAY)
            for hook in self.read_hooks:
                hook(address, edge, response)

        # read address
        if read(self.arvalid):
            request = (read(self.arid), read_vector(self.araddr), read(self.arlen), read(self.arsize),
                       read(self.arburst))
            if self.pending_ar is not None and request != self.pending_ar:
                bench.fail(f"read address changed while waiting for arready: {self.pending_ar} to {request}")
            if self.arready.driven:
                self.pending_ar = None
                self._accept_read(request, edge)
            else:
                self.pending_ar = request
        elif self.pending_ar is not None:
            bench.fail("m_axi_arvalid dropped before arready")

        # write address and data
        if read(self.awvalid):
            request = (read(self.awid), read_vector(self.awaddr), read(self.awlen), read(self.awsize),
                       read(self.awburst))
            if self.pending_aw is not None and request != self.pending_aw:
                bench.fail(f"write address changed while waiting for awready: {self.pending_aw} to {request}")
            if self.awready.driven:
                self.pending_aw = None
                self._accept_write(request, edge)
            else:
                self.pending_aw = request
        elif self.pending_aw is not None:
            bench.fail("m_axi_awvalid dropped before awready")
        if read(self.wvalid):
            beat = (read_vector(self.wdata), read_vector(self.wstrb), read(self.wlast))
            if self.pending_w is not None and beat != self.pending_w:
                bench.fail("write data changed while waiting for wready")
            if self.wready.driven:
                self.pending_w = None
                self.write_beats.append(beat)
            else:
                self.pending_w = beat
        elif self.pending_w is not None:
            bench.fail("m_axi_wvalid dropped before wready")
        self._land_writes(edge)

        # write response
        if self.b_shown is not None and read(self.bready):
            self.b_shown = None

    def _accept_read(self, request, edge):
        ident, address, length, size, burst = request
        bench = self.bench
        beats = length + 1
        problems = []
        if self.reads_forbidden:
            problems.append(f"issued while {self.reads_forbidden}")
        if ident != 0:
            problems.append(f"ARID {ident}")
        if size != SIZE_BEAT:
            problems.append(f"ARSIZE {size}")
        if burst != BURST_INCR:
            problems.append(f"ARBURST {burst}")
        if beats > BURST_BEATS_MAX:
            problems.append(f"{beats} beats")
        if address % BEAT_BYTES:
            problems.append("unaligned")
        if address % PAGE + beats * BEAT_BYTES > PAGE:
            problems.append("crosses 4 KiB")
        if self.read_region is not None:
            problem = self.read_region(address, beats)
            if problem:
                problems.append(problem)
        if problems:
            bench.fail(f"read burst at {address:#x} of {beats} beats: " + ", ".join(problems))
        if TRACE:
            bench.log.info(f"edge {edge}: read burst {address:#x} {beats} beats")
        if self.first_read is None:
            self.first_read = edge
        latency = self.rng.randint(*self.read_latency)
        ready = max(edge + latency, self.last_ready)
        self.last_ready = ready
        self.bursts.append([address, beats, 0, ready, edge])
        self.reads_accepted += 1
        self.max_bursts = max(self.max_bursts, len(self.bursts))
        if len(self.bursts) > READ_BURSTS_MAX:
            self.over_limit += 1
            if self.over_limit == 1:
                bench.error(f"{len(self.bursts)} read bursts in flight, more than {READ_BURSTS_MAX}")

    def _accept_write(self, request, edge):
        ident, address, length, size, burst = request
        bench = self.bench
        beats = length + 1
        problems = []
        if ident != 0:
            problems.append(f"AWID {ident}")
        if size != SIZE_BEAT:
            problems.append(f"AWSIZE {size}")
        if burst != BURST_INCR:
            problems.append(f"AWBURST {burst}")
        if address % BEAT_BYTES:
            problems.append("unaligned")
        if address % PAGE + beats * BEAT_BYTES > PAGE:
            problems.append("crosses 4 KiB")
        if self.write_region is not None:
            problem = self.write_region(address, beats, edge)
            if problem:
                problems.append(problem)
        if problems:
            bench.fail(f"write burst at {address:#x} of {beats} beats: " + ", ".join(problems))
        self.writes.append([address, beats, 0])

    def _land_writes(self, edge):
        while self.writes and self.write_beats:
            burst = self.writes[0]
            data, strobe, last = self.write_beats.popleft()
            address = burst[0] + BEAT_BYTES * burst[2]
            burst[2] += 1
            if last != (burst[2] == burst[1]):
                self.bench.fail(f"WLAST {last} on beat {burst[2]} of a {burst[1]}-beat write")
            self.data[address] = merge(self.data.get(address, 0), data, strobe)
            if TRACE:
                self.bench.log.info(f"edge {edge}: write {address:#x} {data:#066x} strobe {strobe:#x}")
            for hook in self.write_hooks:
                hook(address, self.data[address], strobe, edge)
            if burst[2] == burst[1]:
                self.writes.popleft()
                self.writes_done += 1
                response = OKAY
                for beat in range(burst[1]):
                    response = max(response, self.write_errors.get(burst[0] + BEAT_BYTES * beat, OKAY))
                self.responses.append((edge + self.rng.randint(*self.write_latency), response))

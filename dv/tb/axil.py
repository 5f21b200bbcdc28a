"""AXI4-Lite master for the register port, one read and one write in flight."""

from collections import deque

from cocotb.triggers import Event

from .bench import TRACE, Pin, read, read_vector

OKAY = 0
SLVERR = 2


class Access:
    __slots__ = ("write", "address", "data", "strobe", "expect", "response", "done", "event", "edge", "started",
                 "accepted")

    def __init__(self, write, address, data=0, strobe=0xF, expect=OKAY):
        self.write = write
        self.address = address
        self.data = data
        self.strobe = strobe
        self.expect = expect
        self.response = None
        self.done = False
        self.event = Event()
        self.edge = 0
        self.started = 0
        self.accepted = None


class AxiLiteMaster:
    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng
        dut = bench.dut
        self.awvalid = Pin(dut.s_axil_awvalid, 0)
        self.awready = dut.s_axil_awready
        self.awaddr = Pin(dut.s_axil_awaddr, 0)
        self.awprot = Pin(dut.s_axil_awprot, 0)
        self.wvalid = Pin(dut.s_axil_wvalid, 0)
        self.wready = dut.s_axil_wready
        self.wdata = Pin(dut.s_axil_wdata, 0)
        self.wstrb = Pin(dut.s_axil_wstrb, 0)
        self.bvalid = dut.s_axil_bvalid
        self.bready = Pin(dut.s_axil_bready, 0)
        self.bresp = dut.s_axil_bresp
        self.arvalid = Pin(dut.s_axil_arvalid, 0)
        self.arready = dut.s_axil_arready
        self.araddr = Pin(dut.s_axil_araddr, 0)
        self.arprot = Pin(dut.s_axil_arprot, 0)
        self.rvalid = dut.s_axil_rvalid
        self.rready = Pin(dut.s_axil_rready, 0)
        self.rdata = dut.s_axil_rdata
        self.rresp = dut.s_axil_rresp
        self.writes = deque()
        self.reads = deque()
        self.write_access = None
        self.read_access = None
        self.aw_wait = self.w_wait = 0
        self.aw_done = self.w_done = self.ar_done = False
        self.ready_chance = 1.0
        self.skew = 2
        self.last_b = None
        self.last_r = None
        # called with (access, edge) at the edge that takes the later of a write's address and data
        self.write_listeners = []
        bench.on_reset.append(self.reset)

    def reset(self):
        for access in (self.write_access, self.read_access):
            if access is not None:
                access.response = None
                access.done = True
                access.event.set()
        self.write_access = self.read_access = None
        self.last_b = self.last_r = None

    # requests

    def start_write(self, address, data, strobe=0xF, expect=OKAY):
        access = Access(True, address, data, strobe, expect)
        self.writes.append(access)
        return access

    def start_read(self, address, expect=OKAY):
        access = Access(False, address, expect=expect)
        self.reads.append(access)
        return access

    async def write(self, address, data, strobe=0xF, expect=OKAY):
        access = self.start_write(address, data, strobe, expect)
        await access.event.wait()
        return access.response

    async def read(self, address, expect=OKAY):
        access = self.start_read(address, expect)
        await access.event.wait()
        return access.data

    # pins

    def drive(self):
        bench = self.bench
        rng = self.rng
        if bench.rst_n and self.write_access is None and self.writes:
            access = self.write_access = self.writes.popleft()
            access.started = bench.edge + 1
            self.aw_done = self.w_done = False
            self.aw_wait = rng.randint(0, self.skew) if rng.random() < 0.3 else 0
            self.w_wait = rng.randint(0, self.skew) if rng.random() < 0.3 else 0
            self.awaddr.set(access.address)
            self.wdata.set(access.data)
            self.wstrb.set(access.strobe)
        if bench.rst_n and self.read_access is None and self.reads:
            access = self.read_access = self.reads.popleft()
            access.started = bench.edge + 1
            self.ar_done = False
            self.araddr.set(access.address)

        access = self.write_access
        aw = w = 0
        if access is not None:
            if not self.aw_done:
                if self.aw_wait:
                    self.aw_wait -= 1
                else:
                    aw = 1
            if not self.w_done:
                if self.w_wait:
                    self.w_wait -= 1
                else:
                    w = 1
        self.awvalid.set(aw)
        self.wvalid.set(w)
        self.arvalid.set(1 if self.read_access is not None and not self.ar_done else 0)
        ready_b = 1 if self.ready_chance >= 1.0 or rng.random() < self.ready_chance else 0
        ready_r = 1 if self.ready_chance >= 1.0 or rng.random() < self.ready_chance else 0
        self.bready.set(ready_b)
        self.rready.set(ready_r)

    def sample(self, edge):
        bench = self.bench
        if bench._rst_driven == 0:
            return
        access = self.write_access
        if self.awvalid.driven and read(self.awready):
            self.aw_done = True
        if self.wvalid.driven and read(self.wready):
            self.w_done = True
        if access is not None and access.accepted is None and self.aw_done and self.w_done:
            access.accepted = edge
            for listener in self.write_listeners:
                listener(access, edge)
        bvalid = read(self.bvalid)
        if self.last_b is not None:
            if not bvalid or read(self.bresp) != self.last_b:
                bench.fail("s_axil_bvalid or bresp changed before the response was taken")
        self.last_b = None
        if bvalid:
            if access is None or not (self.aw_done and self.w_done):
                bench.fail("s_axil_bvalid without a write whose address and data were both taken")
            response = read(self.bresp)
            if self.bready.driven:
                self._complete(access, response, edge)
                self.write_access = None
            else:
                self.last_b = response

        access = self.read_access
        if access is not None and self.arvalid.driven and read(self.arready):
            self.ar_done = True
        rvalid = read(self.rvalid)
        if self.last_r is not None:
            if not rvalid or (read_vector(self.rdata), read(self.rresp)) != self.last_r:
                bench.fail("s_axil_rvalid, rdata or rresp changed before the read data was taken")
        self.last_r = None
        if rvalid:
            if access is None or not self.ar_done:
                bench.fail("s_axil_rvalid without a read whose address was taken")
            data = read_vector(self.rdata)
            response = read(self.rresp)
            if self.rready.driven:
                access.data = data
                self._complete(access, response, edge)
                self.read_access = None
            else:
                self.last_r = (data, response)

    def _complete(self, access, response, edge):
        if TRACE:
            kind = f"write {access.data:#x}" if access.write else f"read {access.data:#x}"
            self.bench.log.info(f"edge {edge}: register {access.address:#05x} {kind} resp {response} "
                                f"(started edge {access.started})")
        access.response = response
        access.edge = edge
        access.done = True
        if response != access.expect:
            kind = "write" if access.write else "read"
            self.bench.error(f"register {kind} at {access.address:#05x} answered {response}, expected {access.expect}")
        access.event.set()
